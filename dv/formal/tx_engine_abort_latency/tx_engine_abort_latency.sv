// ============================================================================
// tx_engine_abort_latency.sv : slice Abort reaches SNP within the limit
// ============================================================================
`include "bhn_defs.vh"

module tx_engine_abort_latency #(
    parameter NUM_CORES   = 4,
    parameter SETS        = 2,
    parameter WAYS        = 2,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 4,
    parameter RQ_ENTRIES  = 2,
    parameter EVB_ENTRIES = 2,
    parameter WBB_LINES   = 2,
    parameter WOT_ENTRIES = 2,
    parameter ACK_ENTRIES = 2,
    parameter EVQ_ENTRIES = 2,
    parameter DIR_BANKS   = 1,
    parameter DMA_ENTRIES = 2
) (
    input wire clk,

    // free inputs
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

  // Limit from the deciding lookup's D0, and its D0 to D3 distance
  localparam LIMIT = 12;
  localparam D0_TO_D3 = 3;
  localparam AGE_W = 5;
  localparam CREDIT_W = 6;

  // ==========================================================================
  // Reset for two cycles at the start
  // ==========================================================================
  reg [1:0] reset_cycles = 2'd0;

  always @(posedge clk) begin
    if (reset_cycles != 2'd3) reset_cycles <= reset_cycles + 2'd1;
  end

  always @(*) begin
    assume (rst_n == (reset_cycles >= 2'd2));
  end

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
  // Mesh credits, at most 31 held by the slice on each channel
  // ==========================================================================
  reg [CREDIT_W-1:0] snp_given;
  reg [CREDIT_W-1:0] rsp_given;
  reg [CREDIT_W-1:0] dat_given;

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_given <= {CREDIT_W{1'b0}};
      rsp_given <= {CREDIT_W{1'b0}};
      dat_given <= {CREDIT_W{1'b0}};
    end else begin
      snp_given <= snp_given + m_snp_credit - m_snp_valid;
      rsp_given <= rsp_given + m_rsp_credit - m_rsp_valid;
      dat_given <= dat_given + m_dat_credit - m_dat_valid;
    end
  end

  always @(*) begin
    if (!rst_n || snp_given >= 31) assume (!m_snp_credit);
    if (!rst_n || rsp_given >= 31) assume (!m_rsp_credit);
    if (!rst_n || dat_given >= 31) assume (!m_dat_credit);
  end

  // ==========================================================================
  // Sources into egress hold a flit until it is taken
  // ==========================================================================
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
  // One record per core, started where a lookup's request takes effect. A
  // later request for the same epoch leaves the record alone. Credit
  // starvation or another Abort sent first waives the limit for the record.
  wire [NUM_CORES-1:0] decided = u_tx_engine.slice_abort;
  wire [2*NUM_CORES-1:0] decided_epochs = u_tx_engine.slice_abort_epochs;

  wire snp_abort = m_snp_valid && (m_snp_flit[`BHN_SNP_OP] == `BHN_SNP_ABORT);
  wire [NUM_CORES-1:0] snp_abort_tgt = m_snp_flit[3+:NUM_CORES];
  wire [1:0] snp_abort_epoch = m_snp_flit[`BHN_SNP_EPOCH];
  wire [CREDIT_W-1:0] snp_spare = snp_given - m_snp_valid;

  reg [NUM_CORES-1:0] wait_valid;
  reg [NUM_CORES-1:0] wait_clean;
  reg [1:0] wait_epoch[0:NUM_CORES-1];
  reg [AGE_W-1:0] wait_age[0:NUM_CORES-1];

  integer core;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid <= {NUM_CORES{1'b0}};
      wait_clean <= {NUM_CORES{1'b0}};
    end else begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (decided[core] && !(wait_valid[core] && (wait_epoch[core] == decided_epochs[2*core+:2]))) begin
          wait_valid[core] <= 1'b1;
          wait_clean[core] <= (snp_spare != 0);
          wait_epoch[core] <= decided_epochs[2*core+:2];
          wait_age[core]   <= D0_TO_D3 + 1;
        end else if (wait_valid[core]) begin
          if (snp_abort && snp_abort_tgt[core] && (snp_abort_epoch == wait_epoch[core])) begin
            wait_valid[core] <= 1'b0;
          end
          if ((snp_spare == 0) || (snp_abort && !snp_abort_tgt[core])) begin
            wait_clean[core] <= 1'b0;
          end
          if (wait_age[core] != {AGE_W{1'b1}}) wait_age[core] <= wait_age[core] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // A clean record is answered by cycle LIMIT after D0
  // ==========================================================================
  reg [NUM_CORES-1:0] late;
  reg [NUM_CORES-1:0] young;

  always @(*) begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      late[core]  = wait_valid[core] && wait_clean[core] && (wait_age[core] > LIMIT);
      young[core] = wait_valid[core] && (wait_age[core] <= D0_TO_D3);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_abort_latency : assert (late == {NUM_CORES{1'b0}});
      a_age_from_d3 : assert (young == {NUM_CORES{1'b0}});
      a_snp_credits : assert (u_egress.snp_credits_reg + m_snp_valid == snp_given);
    end
  end

endmodule
