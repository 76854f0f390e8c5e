// ============================================================================
// bhn_age_matrix.v : oldest-first select by allocation order
// ============================================================================
module bhn_age_matrix #(
    parameter N     = 4,
    parameter PORTS = 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] alloc,
    input  wire [PORTS*N-1:0] req,
    output reg  [PORTS*N-1:0] grant
);

  // older_reg[i*N+j] is set when entry i was allocated before entry j
  reg [N*N-1:0] older_reg;
  reg [N*N-1:0] older_next;

  integer i;
  integer j;
  integer k;

  // ==========================================================================
  // New entry becomes the youngest
  // ==========================================================================
  always @(*) begin
    older_next = older_reg;
    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        if (alloc[j] && (i != j)) begin
          older_next[i*N+j] = 1'b1;
        end
        if (alloc[i]) begin
          older_next[i*N+j] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= {(N * N) {1'b0}};
    end else begin
      older_reg <= older_next;
    end
  end

  // ==========================================================================
  // Oldest requester of each port
  // ==========================================================================
  always @(*) begin
    for (k = 0; k < PORTS; k = k + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        grant[k*N+i] = req[k*N+i];
        for (j = 0; j < N; j = j + 1) begin
          if (req[k*N+j] && older_reg[j*N+i]) begin
            grant[k*N+i] = 1'b0;
          end
        end
      end
    end
  end

endmodule
