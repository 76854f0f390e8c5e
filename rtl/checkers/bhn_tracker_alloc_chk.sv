// ============================================================================
// bhn_tracker_alloc_chk.sv : credit grant progress assertions
// ============================================================================
module bhn_tracker_alloc_chk #(
    parameter RETRY_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic gq_head_valid,
    input logic unreserved_free,
    input logic gf_full,
    input logic grant_fire,
    input logic ans_pop,
    input logic accept
);

  localparam int WAIT_W = $clog2(RETRY_DEPTH + 2);

  // ==========================================================================
  // Grant decided behind queued answers
  // ==========================================================================
  // A grant can be decided when the grant queue has a head, a place is free
  // and unreserved, and the grant output has room. It then waits only for
  // the answers already queued, because no request is taken meanwhile, so
  // at most RETRY_DEPTH answers leave ahead of it.
  logic              grant_ready;
  logic [WAIT_W-1:0] answers_ahead;

  assign grant_ready = gq_head_valid && unreserved_free && !gf_full;

  always_ff @(posedge clk) begin
    if (!rst_n || !grant_ready || grant_fire) begin
      answers_ahead <= '0;
    end else if (ans_pop && (answers_ahead <= WAIT_W'(RETRY_DEPTH))) begin
      answers_ahead <= answers_ahead + 1'b1;
    end
  end

  a_grant_behind_answers :
  assert property (@(posedge clk) disable iff (!rst_n) int'(answers_ahead) <= RETRY_DEPTH)
  else $error("grant could be decided but more than %0d answers left ahead of it", RETRY_DEPTH);

  a_req_held_for_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_ready && !grant_fire |=> !accept)
  else $error("request taken while a grant waited for the answer queue");

endmodule

bind bhn_tracker_alloc bhn_tracker_alloc_chk #(.RETRY_DEPTH(RETRY_DEPTH)) u_tracker_alloc_chk (.*);
