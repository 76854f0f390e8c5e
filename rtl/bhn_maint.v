// ============================================================================
// bhn_maint.v : directory and PLRU initialization sequencer
// ============================================================================
module bhn_maint #(
    parameter INIT_ROWS = 256
) (
    input  wire        clk,
    input  wire        rst_n,
    output wire        init_active,
    output wire [15:0] init_row,
    output wire        init_done
);

  localparam [31:0] LAST_ROW_WORD = INIT_ROWS - 1;
  localparam [15:0] LAST_ROW = LAST_ROW_WORD[15:0];

  // ==========================================================================
  // Row sweep
  // ==========================================================================
  reg        init_active_reg;
  reg [15:0] init_row_reg;
  reg        init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_row_reg    <= 16'd0;
      init_done_reg   <= 1'b0;
    end else begin
      if (init_active_reg) begin
        init_row_reg <= init_row_reg + 16'd1;
        if (init_row_reg == LAST_ROW) begin
          init_active_reg <= 1'b0;
        end
      end
      init_done_reg <= !init_active_reg;
    end
  end

  assign init_active = init_active_reg;
  assign init_row    = init_row_reg;
  assign init_done   = init_done_reg;

endmodule
