// ============================================================================
// bhn_tracker_send_chk.sv : operand steering wait assertions
// ============================================================================
module bhn_tracker_send_chk (
    input logic clk,
    input logic rst_n,
    input logic opnd_any,
    input logic opnd_fire,
    input logic opnd_turn_reg,
    input logic wbl_any,
    input logic wbl_fire,
    input logic wbl_req_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Operand steering
  // ==========================================================================
  a_opnd_bound :
  assert property (opnd_any && !opnd_fire |=> opnd_fire)
  else $error("operand steer waited more than one cycle");

  a_opnd_turn_used :
  assert property (opnd_turn_reg |-> opnd_fire && !wbl_fire);

  a_wbl_yields :
  assert property (opnd_turn_reg |-> !wbl_req_valid);

  a_wbl_held :
  assert property (wbl_any && !wbl_fire |=> wbl_any);

endmodule

bind bhn_tracker_send bhn_tracker_send_chk u_tracker_send_chk (.*);
