// ============================================================================
// bhn_egress_chk.sv : egress credit, priority and handshake assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_egress_chk #(
    parameter SNP_CREDIT_MAX = 31,
    parameter RSP_CREDIT_MAX = 31,
    parameter DAT_CREDIT_MAX = 31
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  m_snp_valid,
    input logic [`BHN_SNP_W-1:0] m_snp_flit,
    input logic                  m_snp_credit,
    input logic                  m_rsp_valid,
    input logic                  m_rsp_credit,
    input logic                  m_dat_valid,
    input logic                  m_dat_credit,
    input logic                  rsp_trk_valid,
    input logic                  rsp_trk_ready,
    input logic [`BHN_RSP_W-1:0] rsp_trk_flit,
    input logic                  rsp_evq_valid,
    input logic                  rsp_evq_ready,
    input logic [`BHN_RSP_W-1:0] rsp_evq_flit,
    input logic                  rsp_err_valid,
    input logic                  rsp_err_ready,
    input logic [`BHN_RSP_W-1:0] rsp_err_flit,
    input logic                  rsp_txe_valid,
    input logic                  rsp_txe_ready,
    input logic [`BHN_RSP_W-1:0] rsp_txe_flit,
    input logic                  snp_snp_valid,
    input logic                  snp_snp_ready,
    input logic [`BHN_SNP_W-1:0] snp_snp_flit,
    input logic                  snp_abt_valid,
    input logic                  snp_abt_ready,
    input logic [`BHN_SNP_W-1:0] snp_abt_flit,
    input logic                  dat_xfr_valid,
    input logic                  dat_xfr_ready,
    input logic [`BHN_DAT_W-1:0] dat_xfr_flit
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held_until_taken(valid, ready, payload);
    valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // Flits taken from the sources
  logic [1:0] snp_taken;
  logic [3:0] rsp_taken;

  assign snp_taken = {snp_abt_valid && snp_abt_ready, snp_snp_valid && snp_snp_ready};
  assign rsp_taken = {
    rsp_txe_valid && rsp_txe_ready,
    rsp_err_valid && rsp_err_ready,
    rsp_evq_valid && rsp_evq_ready,
    rsp_trk_valid && rsp_trk_ready
  };

  // ==========================================================================
  // Credits held by the slice
  // ==========================================================================
  int snp_credits;
  int rsp_credits;
  int dat_credits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_credits <= 0;
      rsp_credits <= 0;
      dat_credits <= 0;
    end else begin
      snp_credits <= snp_credits + int'(m_snp_credit) - $countones(snp_taken);
      rsp_credits <= rsp_credits + int'(m_rsp_credit) - $countones(rsp_taken);
      dat_credits <= dat_credits + int'(m_dat_credit) - int'(dat_xfr_valid && dat_xfr_ready);
    end
  end

  a_snp_credit_range :
  assert property (snp_credits >= 0 && snp_credits <= SNP_CREDIT_MAX);

  a_rsp_credit_range :
  assert property (rsp_credits >= 0 && rsp_credits <= RSP_CREDIT_MAX);

  a_dat_credit_range :
  assert property (dat_credits >= 0 && dat_credits <= DAT_CREDIT_MAX);

  // ==========================================================================
  // Credits at the mesh port
  // ==========================================================================
  // A credit given and not yet spent by a flit on the port is held either by
  // the counter or by the flit in the output register.
  int snp_port_held;
  int rsp_port_held;
  int dat_port_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_port_held <= 0;
      rsp_port_held <= 0;
      dat_port_held <= 0;
    end else begin
      snp_port_held <= snp_port_held + int'(m_snp_credit) - int'(m_snp_valid);
      rsp_port_held <= rsp_port_held + int'(m_rsp_credit) - int'(m_rsp_valid);
      dat_port_held <= dat_port_held + int'(m_dat_credit) - int'(m_dat_valid);
    end
  end

  a_snp_port_spent :
  assert property (m_snp_valid |-> snp_port_held > 0);

  a_rsp_port_spent :
  assert property (m_rsp_valid |-> rsp_port_held > 0);

  a_dat_port_spent :
  assert property (m_dat_valid |-> dat_port_held > 0);

  a_snp_port_conserved :
  assert property (snp_credits + int'(m_snp_valid) == snp_port_held);

  a_rsp_port_conserved :
  assert property (rsp_credits + int'(m_rsp_valid) == rsp_port_held);

  a_dat_port_conserved :
  assert property (dat_credits + int'(m_dat_valid) == dat_port_held);

  // ==========================================================================
  // One flit per channel, registered
  // ==========================================================================
  a_snp_one_taken :
  assert property (snp_taken != 2'b11);

  a_rsp_one_taken :
  assert property ($onehot0({rsp_trk_ready, rsp_evq_ready, rsp_err_ready, rsp_txe_ready}));

  a_snp_sent :
  assert property (snp_taken != 2'b00 |=> m_snp_valid);

  a_rsp_sent :
  assert property (rsp_taken != 4'b0000 |=> m_rsp_valid);

  a_dat_sent :
  assert property (dat_xfr_valid && dat_xfr_ready |=> m_dat_valid);

  // ==========================================================================
  // RSP round robin
  // ==========================================================================
  logic [3:0] rsp_waiting;
  int         rsp_passed_over[4];

  assign rsp_waiting = {rsp_txe_valid, rsp_err_valid, rsp_evq_valid, rsp_trk_valid};

  always_ff @(posedge clk) begin
    for (int source = 0; source < 4; source++) begin
      if (!rst_n || !rsp_waiting[source] || rsp_taken[source]) begin
        rsp_passed_over[source] <= 0;
      end else if (rsp_taken != 4'b0000) begin
        rsp_passed_over[source] <= rsp_passed_over[source] + 1;
      end
    end
  end

  a_rsp_fair :
  assert property (
      rsp_passed_over[0] <= 3 && rsp_passed_over[1] <= 3 && rsp_passed_over[2] <= 3 &&
      rsp_passed_over[3] <= 3);

  // ==========================================================================
  // Abort ahead of snoops
  // ==========================================================================
  a_abort_first :
  assert property (snp_snp_ready |-> !snp_abt_valid);

  a_abort_taken_with_credit :
  assert property (snp_abt_valid && snp_credits > 0 |-> snp_abt_ready);

  a_abort_sent_as_abort :
  assert property (snp_abt_valid && snp_abt_ready |=> m_snp_valid && m_snp_flit == $past(
      snp_abt_flit
  ));

  // ==========================================================================
  // Sources hold a flit until it is taken
  // ==========================================================================
  a_rsp_trk_hold :
  assert property (held_until_taken(rsp_trk_valid, rsp_trk_ready, rsp_trk_flit));

  a_rsp_evq_hold :
  assert property (held_until_taken(rsp_evq_valid, rsp_evq_ready, rsp_evq_flit));

  a_rsp_err_hold :
  assert property (held_until_taken(rsp_err_valid, rsp_err_ready, rsp_err_flit));

  a_rsp_txe_hold :
  assert property (held_until_taken(rsp_txe_valid, rsp_txe_ready, rsp_txe_flit));

  a_snp_snp_hold :
  assert property (held_until_taken(snp_snp_valid, snp_snp_ready, snp_snp_flit));

  a_snp_abt_hold :
  assert property (held_until_taken(snp_abt_valid, snp_abt_ready, snp_abt_flit));

  a_dat_xfr_hold :
  assert property (held_until_taken(dat_xfr_valid, dat_xfr_ready, dat_xfr_flit));

endmodule

bind bhn_egress bhn_egress_chk #(
    .SNP_CREDIT_MAX(SNP_CREDIT_MAX),
    .RSP_CREDIT_MAX(RSP_CREDIT_MAX),
    .DAT_CREDIT_MAX(DAT_CREDIT_MAX)
) u_bhn_egress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_snp_valid  (m_snp_valid),
    .m_snp_flit   (m_snp_flit),
    .m_snp_credit (m_snp_credit),
    .m_rsp_valid  (m_rsp_valid),
    .m_rsp_credit (m_rsp_credit),
    .m_dat_valid  (m_dat_valid),
    .m_dat_credit (m_dat_credit),
    .rsp_trk_valid(rsp_trk_valid),
    .rsp_trk_ready(rsp_trk_ready),
    .rsp_trk_flit (rsp_trk_flit),
    .rsp_evq_valid(rsp_evq_valid),
    .rsp_evq_ready(rsp_evq_ready),
    .rsp_evq_flit (rsp_evq_flit),
    .rsp_err_valid(rsp_err_valid),
    .rsp_err_ready(rsp_err_ready),
    .rsp_err_flit (rsp_err_flit),
    .rsp_txe_valid(rsp_txe_valid),
    .rsp_txe_ready(rsp_txe_ready),
    .rsp_txe_flit (rsp_txe_flit),
    .snp_snp_valid(snp_snp_valid),
    .snp_snp_ready(snp_snp_ready),
    .snp_snp_flit (snp_snp_flit),
    .snp_abt_valid(snp_abt_valid),
    .snp_abt_ready(snp_abt_ready),
    .snp_abt_flit (snp_abt_flit),
    .dat_xfr_valid(dat_xfr_valid),
    .dat_xfr_ready(dat_xfr_ready),
    .dat_xfr_flit (dat_xfr_flit)
);
