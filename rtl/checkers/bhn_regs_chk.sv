// ============================================================================
// bhn_regs_chk.sv : APB, error log, injection and interrupt assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_regs_chk #(
    parameter SELS     = 27,
    parameter COUNTERS = 11
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_apb_psel,
    input logic                   s_apb_penable,
    input logic                   s_apb_pwrite,
    input logic [           11:0] s_apb_paddr,
    input logic [           31:0] s_apb_pwdata,
    input logic [            3:0] s_apb_pstrb,
    input logic                   s_apb_pready,
    input logic                   s_apb_pslverr,
    input logic [       SELS-1:0] sel_reg,
    input logic [           31:0] s_apb_prdata,
    input logic                   err_clear_reg,
    input logic                   cnt_clear_reg,
    input logic [32*COUNTERS-1:0] counter_value,
    input logic                   err_in_valid_reg,
    input logic                   err_in_multi_reg,
    input logic                   err_in_lost_reg,
    input logic                   lost_pending_reg,
    input logic                   log_valid_reg,
    input logic                   log_overflow_reg,
    input logic [            3:0] log_code_reg,
    input logic [`BHN_NODE_W-1:0] log_node_reg,
    input logic [            2:0] log_chan_reg,
    input logic [`BHN_ADDR_W-1:0] log_addr_reg,
    input logic [            3:0] irq_status_reg,
    input logic [            3:0] irq_enable_reg,
    input logic                   irq,
    input logic                   write_arm,
    input logic                   arm_now,
    input logic                   inj_done,
    input logic                   inj_armed_reg,
    input logic                   inj_done_reg,
    input logic                   ecc_corrected,
    input logic                   ecc_uncorrected,
    input logic                   ecc_hard_error,
    input logic                   ce_info_valid_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // APB requester rules
  // ==========================================================================
  a_enable_needs_select :
  assert property (s_apb_penable |-> s_apb_psel);

  a_setup_then_access :
  assert property (s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_access_after_setup :
  assert property (s_apb_psel && s_apb_penable |-> $past(
      s_apb_psel && !(s_apb_penable && s_apb_pready)
  ));

  a_access_held :
  assert property (
      s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable && $stable(
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb}
  ));

  a_setup_stable :
  assert property (s_apb_psel && !s_apb_penable |=> $stable(
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb}
  ));

  // ==========================================================================
  // Completer
  // ==========================================================================
  a_zero_wait :
  assert property ($past(rst_n) |-> s_apb_pready);

  a_id_mapped :
  assert property (
      s_apb_psel && s_apb_penable && s_apb_pready && s_apb_paddr == 12'h000 |-> !s_apb_pslverr);

  a_hole_unmapped :
  assert property (
      s_apb_psel && s_apb_penable && s_apb_pready && s_apb_paddr == 12'hFFC |-> s_apb_pslverr);

  a_select_onehot :
  assert property ($onehot0(sel_reg));

  a_error_reads_zero :
  assert property (
      s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr |-> s_apb_prdata == 32'd0);

  a_counters_cleared :
  assert property (cnt_clear_reg |=> counter_value == '0);

  // ==========================================================================
  // Error log holds the first error
  // ==========================================================================
  a_log_held :
  assert property (log_valid_reg && !err_clear_reg |=> log_valid_reg && $stable(
      {log_code_reg, log_node_reg, log_chan_reg, log_addr_reg}
  ));

  // ==========================================================================
  // No event is lost silently
  // ==========================================================================
  a_log_overflow :
  assert property (
      log_valid_reg && !err_clear_reg && (err_in_valid_reg || err_in_lost_reg) |=>
      log_overflow_reg);

  a_log_takes_event :
  assert property ((!log_valid_reg || err_clear_reg) && err_in_valid_reg |=> log_valid_reg);

  a_same_cycle_overflow :
  assert property (err_in_valid_reg && (err_in_multi_reg || err_in_lost_reg) |=> log_overflow_reg);

  a_pending_overflow :
  assert property (lost_pending_reg && err_in_valid_reg |=> log_overflow_reg);

  a_pending_log_empty :
  assert property (lost_pending_reg |-> !log_valid_reg);

  a_overflow_needs_valid :
  assert property (log_overflow_reg |-> log_valid_reg);

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  a_irq_level :
  assert property (1 |=> irq == $past(|(irq_status_reg & irq_enable_reg)));

  a_error_sets_irq_status :
  assert property (err_in_valid_reg || err_in_lost_reg |=> irq_status_reg[0]);

  a_uncorrected_sets_fatal :
  assert property (ecc_uncorrected |=> irq_status_reg[3]);

  // ==========================================================================
  // Directory errors
  // ==========================================================================
  a_directory_error_logged :
  assert property (ecc_uncorrected || ecc_hard_error |=> err_in_valid_reg);

  a_corrected_info :
  assert property (ecc_corrected |=> ce_info_valid_reg);

  a_info_stays_valid :
  assert property (ce_info_valid_reg |=> ce_info_valid_reg);

  // ==========================================================================
  // Error injection
  // ==========================================================================
  a_arm_clears_done :
  assert property (arm_now |=> inj_armed_reg && !inj_done_reg);

  a_applied_disarms :
  assert property (inj_armed_reg && inj_done && !write_arm |=> !inj_armed_reg && inj_done_reg);

  a_armed_until_applied :
  assert property (inj_armed_reg && !inj_done && !write_arm |=> inj_armed_reg);

  a_done_needs_flip :
  assert property (!inj_done_reg ##1 inj_done_reg |-> $past(inj_done && inj_armed_reg));

  c_injection_applied :
  cover property (inj_armed_reg && inj_done);

endmodule

bind bhn_regs bhn_regs_chk #(
    .SELS    (SELS),
    .COUNTERS(COUNTERS)
) u_bhn_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_apb_psel       (s_apb_psel),
    .s_apb_penable    (s_apb_penable),
    .s_apb_pwrite     (s_apb_pwrite),
    .s_apb_paddr      (s_apb_paddr),
    .s_apb_pwdata     (s_apb_pwdata),
    .s_apb_pstrb      (s_apb_pstrb),
    .s_apb_pready     (s_apb_pready),
    .s_apb_pslverr    (s_apb_pslverr),
    .sel_reg          (sel_reg),
    .s_apb_prdata     (s_apb_prdata),
    .err_clear_reg    (err_clear_reg),
    .cnt_clear_reg    (cnt_clear_reg),
    .counter_value    (counter_value),
    .err_in_valid_reg (err_in_valid_reg),
    .err_in_multi_reg (err_in_multi_reg),
    .err_in_lost_reg  (err_in_lost_reg),
    .lost_pending_reg (lost_pending_reg),
    .log_valid_reg    (log_valid_reg),
    .log_overflow_reg (log_overflow_reg),
    .log_code_reg     (log_code_reg),
    .log_node_reg     (log_node_reg),
    .log_chan_reg     (log_chan_reg),
    .log_addr_reg     (log_addr_reg),
    .irq_status_reg   (irq_status_reg),
    .irq_enable_reg   (irq_enable_reg),
    .irq              (irq),
    .write_arm        (write_arm),
    .arm_now          (arm_now),
    .inj_done         (inj_done),
    .inj_armed_reg    (inj_armed_reg),
    .inj_done_reg     (inj_done_reg),
    .ecc_corrected    (ecc_corrected),
    .ecc_uncorrected  (ecc_uncorrected),
    .ecc_hard_error   (ecc_hard_error),
    .ce_info_valid_reg(ce_info_valid_reg)
);
