// ============================================================================
// tx_engine_abort_latency.sv : slice Abort reaches SNP within the limit
// ============================================================================
`include "bhn_defs.vh"

module tx_engine_abort_latency #(
    `include "bhn_proof_params.vh"
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         txc_valid,
    input wire [    `BHN_REQ_OP_W-1:0] txc_op,
    input wire [$clog2(NUM_CORES)-1:0] txc_src,
    input wire [       `BHN_TAG_W-1:0] txc_tag,
    input wire [      `BHN_ADDR_W-1:0] txc_addr,
    input wire                         aack_valid,
    input wire [$clog2(NUM_CORES)-1:0] aack_src,
    input wire                         abr_valid,
    input wire [        NUM_CORES-1:0] abr_cores,
    input wire [      2*NUM_CORES-1:0] abr_epochs,
    input wire [     `BHN_CAUSE_W-1:0] abr_cause,
    input wire [        NUM_CORES-1:0] abr_false,
    input wire                         scrub_pass_end,
    input wire                         scrub_parity,
    input wire                         m_snp_credit,
    input wire                         m_rsp_credit,
    input wire                         m_dat_credit,
    input wire                         rsp_trk_valid,
    input wire                         rsp_evq_valid,
    input wire                         rsp_err_valid,
    input wire                         snp_snp_valid,
    input wire [       `BHN_SNP_W-1:0] snp_snp_flit,
    input wire                         dat_xfr_valid
);

  localparam CREDIT_W   = 6;
  localparam MESH_LIMIT = 31;

  // ==========================================================================
  // Reset for two cycles at the start
  // ==========================================================================
  bhn_reset_env u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle()
  );

  // ==========================================================================
  // Abort engine and egress
  // ==========================================================================
  wire                   rsp_txe_valid;
  wire                   rsp_txe_ready;
  wire [ `BHN_RSP_W-1:0] rsp_txe_flit;
  wire                   snp_abt_valid;
  wire                   snp_abt_ready;
  wire [ `BHN_SNP_W-1:0] snp_abt_flit;
  wire [4*NUM_CORES-1:0] live_map;
  wire                   rsp_trk_ready;
  wire                   rsp_evq_ready;
  wire                   rsp_err_ready;
  wire                   snp_snp_ready;
  wire                   dat_xfr_ready;
  wire                   m_snp_valid;
  wire [ `BHN_SNP_W-1:0] m_snp_flit;
  wire                   m_rsp_valid;
  wire                   m_dat_valid;

  // Ingress registers the source in both forms
  wire [NUM_CORES-1:0] txc_src_hot = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << txc_src;

  bhn_tx_engine #(
      .NUM_CORES(NUM_CORES),
      .SETS     (SETS)
  ) u_tx_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .txc_valid         (txc_valid),
      .txc_ready         (),
      .txc_op            (txc_op),
      .txc_src           (txc_src),
      .txc_src_hot       (txc_src_hot),
      .txc_tag           (txc_tag),
      .txc_addr          (txc_addr),
      .aack_valid        (aack_valid),
      .aack_src          (aack_src),
      .rsp_txe_valid     (rsp_txe_valid),
      .rsp_txe_ready     (rsp_txe_ready),
      .rsp_txe_flit      (rsp_txe_flit),
      .snp_abt_valid     (snp_abt_valid),
      .snp_abt_ready     (snp_abt_ready),
      .snp_abt_flit      (snp_abt_flit),
      .live_map          (live_map),
      .dead_map          (),
      .start_ts          (),
      .abr_valid         (abr_valid),
      .abr_cores         (abr_cores),
      .abr_epochs        (abr_epochs),
      .abr_cause         (abr_cause),
      .abr_false         (abr_false),
      .scrub_pass_end    (scrub_pass_end),
      .scrub_parity      (scrub_parity),
      .tx_held           (),
      .cnt_abort_conflict(),
      .cnt_abort_capacity(),
      .cnt_abort_other   (),
      .cnt_false_conflict(),
      .err_valid         (),
      .err_code          (),
      .err_node          (),
      .err_chan          (),
      .err_addr          ()
  );

  bhn_egress u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (m_snp_flit),
      .m_snp_credit (m_snp_credit),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (),
      .m_rsp_credit (m_rsp_credit),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (),
      .m_dat_credit (m_dat_credit),
      .rsp_trk_valid(rsp_trk_valid),
      .rsp_trk_ready(rsp_trk_ready),
      .rsp_trk_flit ({`BHN_RSP_W{1'b0}}),
      .rsp_evq_valid(rsp_evq_valid),
      .rsp_evq_ready(rsp_evq_ready),
      .rsp_evq_flit ({`BHN_RSP_W{1'b0}}),
      .rsp_err_valid(rsp_err_valid),
      .rsp_err_ready(rsp_err_ready),
      .rsp_err_flit ({`BHN_RSP_W{1'b0}}),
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
      .dat_xfr_flit ({`BHN_DAT_W{1'b0}})
  );

  // ==========================================================================
  // Mesh credits
  // ==========================================================================
  // The mesh never gives more than 31 credits on one channel (Bayburt-HN
  // Interface Specification, section 5.1).
  wire [CREDIT_W-1:0] snp_given;

  bhn_tx_credit_env #(
      .LIMIT  (MESH_LIMIT),
      .COUNT_W(CREDIT_W)
  ) u_snp_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_snp_credit),
      .valid (m_snp_valid),
      .given (snp_given)
  );

  bhn_tx_credit_env #(
      .LIMIT  (MESH_LIMIT),
      .COUNT_W(CREDIT_W)
  ) u_rsp_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_rsp_credit),
      .valid (m_rsp_valid),
      .given ()
  );

  bhn_tx_credit_env #(
      .LIMIT  (MESH_LIMIT),
      .COUNT_W(CREDIT_W)
  ) u_dat_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_dat_credit),
      .valid (m_dat_valid),
      .given ()
  );

  // ==========================================================================
  // Snoop source into egress
  // ==========================================================================
  // The snoop unit holds a flit until egress takes it and never sends Abort.
  reg                  snp_snp_hold;
  reg [`BHN_SNP_W-1:0] snp_snp_last;

  always @(posedge clk) begin
    snp_snp_hold <= rst_n && snp_snp_valid && !snp_snp_ready;
    snp_snp_last <= snp_snp_flit;
  end

  always @(*) begin
    if (snp_snp_hold) assume (snp_snp_valid && (snp_snp_flit == snp_snp_last));
    if (snp_snp_valid) assume (snp_snp_flit[`BHN_SNP_OP] != `BHN_SNP_ABORT);
  end

  // ==========================================================================
  // Aborts decided and not yet on SNP
  // ==========================================================================
  wire [ CREDIT_W-1:0] snp_spare = snp_given - m_snp_valid;
  wire [NUM_CORES-1:0] late;
  wire [NUM_CORES-1:0] young;

  bhn_abort_wait #(
      .NUM_CORES(NUM_CORES)
  ) u_abort_wait (
      .clk           (clk),
      .rst_n         (rst_n),
      .decided       (u_tx_engine.slice_abort),
      .decided_epochs(u_tx_engine.slice_abort_epochs),
      .m_snp_valid   (m_snp_valid),
      .m_snp_flit    (m_snp_flit),
      .snp_starved   (snp_spare == {CREDIT_W{1'b0}}),
      .late          (late),
      .young         (young)
  );

  // ==========================================================================
  // A clean record is answered within the limit
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      a_abort_latency : assert (late == {NUM_CORES{1'b0}});
      a_age_from_d3 : assert (young == {NUM_CORES{1'b0}});
      a_snp_credits : assert (u_egress.snp_credits_reg + m_snp_valid == snp_given);
    end
  end

endmodule
