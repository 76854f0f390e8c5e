// ============================================================================
// bhn_tx_engine_chk.sv : Abort flit, latency and handshake assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_tx_engine_chk #(
    parameter NUM_CORES = 64,
    parameter SETS      = 2048
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 txc_valid,
    input logic [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] txc_src,
    input logic [                                NUM_CORES-1:0] txc_src_hot,
    input logic                                                 rsp_txe_valid,
    input logic                                                 rsp_txe_ready,
    input logic [                               `BHN_RSP_W-1:0] rsp_txe_flit,
    input logic                                                 snp_abt_valid,
    input logic                                                 snp_abt_ready,
    input logic [                               `BHN_SNP_W-1:0] snp_abt_flit,
    input logic [                              4*NUM_CORES-1:0] live_map,
    input logic [                              4*NUM_CORES-1:0] dead_map,
    input logic [                                NUM_CORES-1:0] slice_abort,
    input logic [                             `BHN_CAUSE_W-1:0] abr_cause,
    input logic [                                NUM_CORES-1:0] abort_pending,
    input logic [                                NUM_CORES-1:0] held,
    input logic                                                 aack_valid,
    input logic [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] aack_src,
    input logic [                    $clog2(NUM_CORES + 1)-1:0] cnt_abort_other
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [`BHN_TGT_W-1:0] tgt_all;
  logic [ NUM_CORES-1:0] abort_tgt;
  logic [           1:0] abort_epoch;
  logic                  abort_sent;

  assign tgt_all     = snp_abt_flit[`BHN_SNP_TGT];
  assign abort_tgt   = tgt_all[NUM_CORES-1:0];
  assign abort_epoch = snp_abt_flit[`BHN_SNP_EPOCH];
  assign abort_sent  = snp_abt_valid && snp_abt_ready;

  property held_until_taken(valid, ready, payload);
    valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  // The records take the one-hot source and the error log the number.
  a_txc_src_hot :
  assert property (txc_valid |-> (txc_src_hot == (NUM_CORES'(1) << txc_src)));

  a_rsp_hold :
  assert property (held_until_taken(rsp_txe_valid, rsp_txe_ready, rsp_txe_flit));

  a_abort_hold :
  assert property (held_until_taken(snp_abt_valid, snp_abt_ready, snp_abt_flit));

  a_abort_flit_form :
  assert property (
      snp_abt_valid |-> (snp_abt_flit[`BHN_SNP_OP] == `BHN_SNP_ABORT) && (abort_tgt != '0));

  generate
    if (NUM_CORES < `BHN_TGT_W) begin : g_tgt_range
      a_abort_tgt_range :
      assert property (snp_abt_valid |-> (tgt_all[`BHN_TGT_W-1:NUM_CORES] == '0));
    end
  endgenerate

  // ==========================================================================
  // Abort latency
  // ==========================================================================
  // With no Abort waiting, the flit of a slice abort is valid two cycles later.
  a_abort_latency :
  assert property ((slice_abort != '0) && (abort_pending == '0) |-> ##2 snp_abt_valid);

  // ==========================================================================
  // Abort causes
  // ==========================================================================
  // Any other cause would leave as CONFLICT.
  localparam [`BHN_CAUSE_W-1:0] CAUSE_CONFLICT = `BHN_CAUSE_CONFLICT;
  localparam [`BHN_CAUSE_W-1:0] CAUSE_CAPACITY = `BHN_CAUSE_CAPACITY;
  localparam [`BHN_CAUSE_W-1:0] CAUSE_ATOMIC = `BHN_CAUSE_ATOMIC;
  localparam [`BHN_CAUSE_W-1:0] CAUSE_DMA = `BHN_CAUSE_DMA;

  a_slice_cause_encoded :
  assert property (
      (slice_abort != '0) |-> abr_cause inside {CAUSE_CONFLICT, CAUSE_CAPACITY, CAUSE_ATOMIC,
                                                CAUSE_DMA});

  a_abort_flit_cause :
  assert property (
      snp_abt_valid |-> snp_abt_flit[`BHN_SNP_CAUSE] inside {CAUSE_CONFLICT, CAUSE_CAPACITY,
                                                            CAUSE_ATOMIC, CAUSE_DMA});

  a_live_excludes_dead :
  assert property ((live_map & dead_map) == '0);

  a_count_range :
  assert property (int'(cnt_abort_other) <= NUM_CORES);

  // ==========================================================================
  // One Abort per core and epoch
  // ==========================================================================
  // An epoch may be aborted again only after it has been live once more.
  genvar c;
  generate
    for (c = 0; c < NUM_CORES; c = c + 1) begin : g_core
      logic [3:0] sent_reg;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          sent_reg <= 4'd0;
        end else begin
          for (int e = 0; e < 4; e++) begin
            if (live_map[4*c+e]) begin
              sent_reg[e] <= 1'b0;
            end else if (abort_sent && abort_tgt[c] && (abort_epoch == e[1:0])) begin
              sent_reg[e] <= 1'b1;
            end
          end
        end
      end

      a_abort_once :
      assert property (abort_sent && abort_tgt[c] |-> !sent_reg[abort_epoch]);

      a_abort_of_dead_epoch :
      assert property (snp_abt_valid && abort_tgt[c] |-> dead_map[4*c+int'(abort_epoch)]);
    end
  endgenerate

  // ==========================================================================
  // Held TxBegin
  // ==========================================================================
  // The wait counts cycles in which the core has no Abort waiting to leave
  // and owes no AbortAck. Its bound is proved at 2 sets only.
  localparam integer HOLD_BOUND = 58;

  generate
    for (c = 0; c < NUM_CORES; c = c + 1) begin : g_hold
      logic       ack_owed;
      logic [5:0] hold_wait;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ack_owed <= 1'b0;
        end else if (abort_sent && abort_tgt[c]) begin
          ack_owed <= 1'b1;
        end else if (aack_valid && (int'(aack_src) == c)) begin
          ack_owed <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || !held[c]) begin
          hold_wait <= '0;
        end else if (!abort_pending[c] && !ack_owed && (int'(hold_wait) < HOLD_BOUND)) begin
          hold_wait <= hold_wait + 1'b1;
        end
      end

      c_hold_counted :
      cover property (hold_wait != '0);

      if (SETS == 2) begin : g_proved
        a_hold_wait :
        assert property (int'(hold_wait) < HOLD_BOUND)
        else $error("TxBegin of core %0d held past the proved bound", c);
      end
    end
  endgenerate

  c_multicast :
  cover property (abort_sent && ($countones(abort_tgt) > 1));

endmodule

bind bhn_tx_engine bhn_tx_engine_chk #(
    .NUM_CORES(NUM_CORES),
    .SETS     (SETS)
) u_bhn_tx_engine_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .txc_valid      (txc_valid),
    .txc_src        (txc_src),
    .txc_src_hot    (txc_src_hot),
    .rsp_txe_valid  (rsp_txe_valid),
    .rsp_txe_ready  (rsp_txe_ready),
    .rsp_txe_flit   (rsp_txe_flit),
    .snp_abt_valid  (snp_abt_valid),
    .snp_abt_ready  (snp_abt_ready),
    .snp_abt_flit   (snp_abt_flit),
    .live_map       (live_map),
    .dead_map       (dead_map),
    .slice_abort    (slice_abort),
    .abr_cause      (abr_cause),
    .abort_pending  (abort_pending),
    .held           (u_table.held),
    .aack_valid     (aack_valid_reg),
    .aack_src       (aack_src_reg),
    .cnt_abort_other(cnt_abort_other)
);
