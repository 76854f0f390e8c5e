// ============================================================================
// bhn_tx_table.v : transaction records of all cores
// ============================================================================
`include "bhn_defs.vh"

module bhn_tx_table #(
    parameter NUM_CORES = 64
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    // TxBegin, Commit, core Abort
    input  wire                                                 txc_valid,
    output wire                                                 txc_ready,
    input  wire [                            `BHN_REQ_OP_W-1:0] txc_op,
    input  wire [                                NUM_CORES-1:0] txc_src_hot,
    input  wire [                               `BHN_TAG_W-1:0] txc_tag,
    input  wire [                                `BHN_TS_W-1:0] txc_ts,
    // AbortAck
    input  wire                                                 aack_valid,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] aack_src,
    // slice abort requests
    input  wire                                                 abr_valid,
    input  wire [                                NUM_CORES-1:0] abr_cores,
    input  wire [                              2*NUM_CORES-1:0] abr_epochs,
    input  wire [                                NUM_CORES-1:0] abort_pending,
    // scrub passes
    input  wire                                                 scrub_pass_end,
    input  wire                                                 scrub_parity,
    // answers
    input  wire [                                NUM_CORES-1:0] ans_take,
    output wire [                                NUM_CORES-1:0] ans_valid,
    output wire [                     `BHN_TAG_W*NUM_CORES-1:0] ans_tag,
    output wire [                  `BHN_STATUS_W*NUM_CORES-1:0] ans_status,
    // maps
    output wire [                              4*NUM_CORES-1:0] live_map,
    output wire [                              4*NUM_CORES-1:0] dead_map,
    output wire [                      `BHN_TS_W*NUM_CORES-1:0] start_ts,
    output wire                                                 tx_held,
    // events
    output wire [                                NUM_CORES-1:0] slice_abort,
    output wire [                                NUM_CORES-1:0] abort_match,
    output wire [                              2*NUM_CORES-1:0] slice_abort_epochs,
    output wire                                                 core_abort,
    output wire                                                 tx_state_err,
    output wire                                                 unexp_ack
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;

  // ==========================================================================
  // Request decode
  // ==========================================================================
  wire req_begin = (txc_op == `BHN_OP_TX_BEGIN);
  wire req_commit = (txc_op == `BHN_OP_COMMIT);
  wire req_abort = !req_begin && !req_commit;

  // ==========================================================================
  // Records
  // ==========================================================================
  wire [NUM_CORES-1:0] busy;
  // Read by the engine checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_CORES-1:0] held;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_CORES-1:0] hold_next;
  wire [NUM_CORES-1:0] abort_open;
  wire [NUM_CORES-1:0] active;
  wire [NUM_CORES-1:0] err_vec;
  wire [NUM_CORES-1:0] unexp_vec;

  genvar c;
  generate
    for (c = 0; c < NUM_CORES; c = c + 1) begin : g_core
      localparam [CORE_W-1:0] INDEX = c;
      wire txc_hit = txc_valid && !busy[c] && txc_src_hot[c];
      wire aack_hit = aack_valid && (aack_src == INDEX);

      bhn_tx_record u_record (
          .clk              (clk),
          .rst_n            (rst_n),
          .req_valid        (txc_hit),
          .req_begin        (req_begin),
          .req_commit       (req_commit),
          .req_tag          (txc_tag),
          .req_ts           (txc_ts),
          .ack_valid        (aack_hit),
          .abr_valid        (abr_valid && abr_cores[c]),
          .abr_epoch        (abr_epochs[2*c+:2]),
          .abort_pending    (abort_pending[c]),
          .scrub_pass_end   (scrub_pass_end),
          .scrub_parity     (scrub_parity),
          .ans_take         (ans_take[c]),
          .ans_valid        (ans_valid[c]),
          .ans_tag          (ans_tag[`BHN_TAG_W*c+:`BHN_TAG_W]),
          .ans_status       (ans_status[`BHN_STATUS_W*c+:`BHN_STATUS_W]),
          .busy             (busy[c]),
          .live             (live_map[4*c+:4]),
          .dead             (dead_map[4*c+:4]),
          .start_ts         (start_ts[`BHN_TS_W*c+:`BHN_TS_W]),
          .held             (held[c]),
          .hold_next        (hold_next[c]),
          .slice_abort      (slice_abort[c]),
          .abort_open       (abort_open[c]),
          .slice_abort_epoch(slice_abort_epochs[2*c+:2]),
          .active           (active[c]),
          .tx_state_err     (err_vec[c]),
          .unexp_ack        (unexp_vec[c])
      );

      // The request valid is left to the abort engine, which applies it last.
      assign abort_match[c] = abr_cores[c] && abort_open[c] &&
          (abr_epochs[2*c+:2] == slice_abort_epochs[2*c+:2]);
    end
  endgenerate

  // ==========================================================================
  // Summaries
  // ==========================================================================
  // The hold summary is registered from the next states of the records, so
  // it equals the OR of their hold flags and the scrubber's urgency select
  // starts from a register.
  reg held_any_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_any_reg <= 1'b0;
    end else begin
      held_any_reg <= |hold_next;
    end
  end

  assign tx_held = held_any_reg;

  // The ready and the core Abort are AND-OR terms of the one-hot source and
  // record flags, because the abort engine selects its next grant by the
  // core Abort. A record ends its epoch on a core Abort when it is active
  // and has no answer waiting.
  assign txc_ready    = !(|(txc_src_hot & busy));
  assign core_abort   = txc_valid && req_abort && |(txc_src_hot & active & ~busy);

  // Only the core named by txc or aack can raise these in a cycle
  assign tx_state_err = |err_vec;
  assign unexp_ack    = |unexp_vec;

endmodule
