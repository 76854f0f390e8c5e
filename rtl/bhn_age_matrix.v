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

  // older[i*N+j] is set when entry i was allocated before entry j
  reg [N*N-1:0] older_reg;
  reg [N*N-1:0] older;
  reg [N-1:0] pending_reg;

  integer i;
  integer j;
  integer k;

  // ==========================================================================
  // New entry becomes the youngest
  // ==========================================================================
  // The allocation is registered and applied to the matrix a cycle late. The
  // order read by the grants is the matrix with the pending allocation
  // applied, which is the order the allocation set in the cycle before.
  always @(*) begin
    older = older_reg;
    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        if (pending_reg[j] && (i != j)) begin
          older[i*N+j] = 1'b1;
        end
        if (pending_reg[i]) begin
          older[i*N+j] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {N{1'b0}};
      older_reg   <= {(N * N) {1'b0}};
    end else begin
      pending_reg <= alloc;
      older_reg   <= older;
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
          if (req[k*N+j] && older[j*N+i]) begin
            grant[k*N+i] = 1'b0;
          end
        end
      end
    end
  end

endmodule
