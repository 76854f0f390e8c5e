// ============================================================================
// bhn_xfer_lineop_chk.sv : line operation wait bound assertions
// ============================================================================
module bhn_xfer_lineop_chk #(
    parameter LOST_LIMIT = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       take,
    input logic       results_out,
    input logic [1:0] pend_reg,
    input logic       hold,
    input logic       hold_reg,
    input logic       lost_full,
    input logic       wbw_busy,
    input logic       write_now,
    input logic       commit_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Results need three cycles without inbound DAT. The bound adds the lost
  // cycles, one cycle for the first hold to take effect and one for a commit
  // that is blocked once more after its hold.
  localparam RESULT_BOUND = LOST_LIMIT + 5;
  localparam HOLDS_PER_OP = 2;

  // ==========================================================================
  // Result wait
  // ==========================================================================
  a_result_bound :
  assert property ($rose(results_out) |-> ##[1:RESULT_BOUND] !results_out)
  else $error("line operation results outstanding for more than %0d cycles", RESULT_BOUND);

  // ==========================================================================
  // Holds of inbound DAT
  // ==========================================================================
  int holds;

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      holds <= 0;
    end else if (hold) begin
      holds <= holds + 1;
    end
  end

  a_hold_after_limit :
  assert property (hold |-> lost_full && results_out);

  a_hold_frees_write :
  assert property (hold_reg && pend_reg != 2'b00 |-> !wbw_busy && write_now);

  a_hold_frees_commit :
  assert property (hold_reg |=> !commit_busy);

  a_holds_per_op :
  assert property (hold |-> holds < HOLDS_PER_OP)
  else $error("inbound DAT held more than %0d cycles for one line operation", HOLDS_PER_OP);

endmodule

bind bhn_xfer_lineop bhn_xfer_lineop_chk #(.LOST_LIMIT(LOST_LIMIT)) u_xfer_lineop_chk (.*);
