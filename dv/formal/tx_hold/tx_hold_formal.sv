// ============================================================================
// tx_hold_formal.sv : scrubber release of a held TxBegin, as a counter
// ============================================================================
`include "bhn_defs.vh"

module tx_hold_formal #(
    parameter SETS       = 2,
    parameter HOLD_BOUND = 58
) (
    input wire                  clk,
    input wire                  rst_n,
    // core requests and aborts
    input wire                  req_valid,
    input wire                  req_begin,
    input wire                  req_commit,
    input wire [`BHN_TAG_W-1:0] req_tag,
    input wire [ `BHN_TS_W-1:0] req_ts,
    input wire                  abr_valid,
    input wire [           1:0] abr_epoch,
    input wire                  abort_pending,
    input wire                  ans_take,
    // rest of the slice
    input wire                  other_held,
    input wire [           5:0] scrub_period,
    input wire [      SETS-1:0] spec_set_map,
    input wire                  scr_ready
);

  // The wait stays below HOLD_BOUND, which gives the 57-cycle bound at two
  // sets of Bayburt-HN Microarchitecture, section 11.6.
  localparam COUNT_W = $clog2(HOLD_BOUND + 1);

  wire held;
  wire scr_valid;
  wire scr_urgent;
  wire scrub_pass_end;
  wire scrub_parity;

  // A taken visit leaves D3 three cycles later, and none is cancelled,
  // because a cancel needs an error in the row.
  reg  [2:0] visit_stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      visit_stage <= 3'd0;
    end else begin
      visit_stage <= {visit_stage[1:0], scr_valid && scr_ready};
    end
  end

  bhn_tx_record u_record (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req_valid),
      .req_begin        (req_begin),
      .req_commit       (req_commit),
      .req_tag          (req_tag),
      .req_ts           (req_ts),
      .ack_valid        (!abort_pending),
      .abr_valid        (abr_valid),
      .abr_epoch        (abr_epoch),
      .abort_pending    (abort_pending),
      .scrub_pass_end   (scrub_pass_end),
      .scrub_parity     (scrub_parity),
      .ans_take         (ans_take),
      .ans_valid        (),
      .ans_tag          (),
      .ans_status       (),
      .busy             (),
      .live             (),
      .dead             (),
      .start_ts         (),
      .held             (held),
      .hold_next        (),
      .slice_abort      (),
      .abort_open       (),
      .slice_abort_epoch(),
      .active           (),
      .tx_state_err     (),
      .unexp_ack        ()
  );

  bhn_scrubber #(
      .SETS(SETS)
  ) u_scrubber (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_active   (1'b0),
      .scrub_period_next  (scrub_period),
      .tx_held       (held || other_held),
      .spec_set_map  (spec_set_map),
      .scr_valid     (scr_valid),
      .scr_urgent    (scr_urgent),
      .scr_set       (),
      .scr_ready     (scr_ready),
      .scr_done_valid (visit_stage[2]),
      .scr_done_cancel(1'b0),
      .scrub_pass_end(scrub_pass_end),
      .scrub_parity  (scrub_parity)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset comes first and initialization is over. The core answers an
  // Abort as soon as it has left the slice, so AbortAck is offered in every
  // cycle without a pending Abort. The pipeline takes an urgent visit by its
  // fourth urgent cycle, which the set interlock allows.
  reg       started = 1'b0;
  reg [1:0] urgent_wait;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n || !scr_urgent || scr_ready) begin
      urgent_wait <= 2'd0;
    end else if (urgent_wait != 2'd3) begin
      urgent_wait <= urgent_wait + 1'b1;
    end
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    if (started && rst_n && scr_urgent && (urgent_wait == 2'd3)) assume (scr_ready);
  end

  // ==========================================================================
  // Wait of a held TxBegin
  // ==========================================================================
  // Cycles in which an Abort of the core still waits to leave are not
  // counted, because the release also waits for its AbortAck.
  reg [COUNT_W-1:0] hold_wait;

  always @(posedge clk) begin
    if (!rst_n || !held) begin
      hold_wait <= {COUNT_W{1'b0}};
    end else if (!abort_pending && (hold_wait != HOLD_BOUND)) begin
      hold_wait <= hold_wait + 1'b1;
    end
  end

  always @(*) begin
    if (started && rst_n) assert (hold_wait < HOLD_BOUND);
  end

endmodule
