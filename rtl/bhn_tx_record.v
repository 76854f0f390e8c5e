// ============================================================================
// bhn_tx_record.v : transaction record of one core
// ============================================================================
`include "bhn_defs.vh"

module bhn_tx_record (
    input  wire                     clk,
    input  wire                     rst_n,
    // TxBegin, Commit, or core Abort (neither flag)
    input  wire                     req_valid,
    input  wire                     req_begin,
    input  wire                     req_commit,
    input  wire [   `BHN_TAG_W-1:0] req_tag,
    input  wire [    `BHN_TS_W-1:0] req_ts,
    // AbortAck from this core
    input  wire                     ack_valid,
    // slice abort request naming this core
    input  wire                     abr_valid,
    input  wire [              1:0] abr_epoch,
    // last slice Abort not yet sent
    input  wire                     abort_pending,
    // scrub passes
    input  wire                     scrub_pass_end,
    input  wire                     scrub_parity,
    // answer taken by the response arbiter
    input  wire                     ans_take,
    output wire                     ans_valid,
    output wire [   `BHN_TAG_W-1:0] ans_tag,
    output wire [`BHN_STATUS_W-1:0] ans_status,
    output wire                     busy,
    // state seen by the pipeline
    output wire [              3:0] live,
    output wire [              3:0] dead,
    output wire [    `BHN_TS_W-1:0] start_ts,
    output wire                     held,
    output wire                     hold_next,
    // state read by the table, ACTIVE or COMMITTING and ACTIVE alone
    output wire                     abort_open,
    output wire                     active,
    // events of this cycle
    output wire                     slice_abort,
    output wire [              1:0] slice_abort_epoch,
    output wire                     tx_state_err,
    output wire                     unexp_ack
);

  // ==========================================================================
  // States and constants
  // ==========================================================================
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_ACTIVE = 3'd1;
  localparam [STATE_W-1:0] ST_COMMITTING = 3'd2;
  localparam [STATE_W-1:0] ST_ABORTING = 3'd3;
  localparam [STATE_W-1:0] ST_HELD = 3'd4;

  // A Commit taken in cycle t stays open to aborts presented in t, t+1 and
  // t+2, because lookups in D1 to D3 at t leave D3 by then.
  localparam WINDOW_W = 2;
  localparam [WINDOW_W-1:0] WINDOW_AFTER = 2'd2;
  localparam [WINDOW_W-1:0] WINDOW_LAST = 2'd1;

  // An ended epoch is charged to the pass in progress four cycles later,
  // once every lookup that saw it live has written its set mark.
  localparam CHARGE_W = 2;
  localparam [CHARGE_W-1:0] CHARGE_DELAY = 2'd3;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg     [      STATE_W-1:0] state_reg;
  reg     [      STATE_W-1:0] state_next;
  reg     [              1:0] epoch_reg;
  reg     [              1:0] epoch_next;
  reg     [    `BHN_TS_W-1:0] ts_reg;
  reg     [    `BHN_TS_W-1:0] ts_next;
  reg                         owed_reg;
  reg                         owed_next;
  reg     [     WINDOW_W-1:0] window_reg;
  reg     [     WINDOW_W-1:0] window_next;

  // answer offered to the arbiter
  reg                         ans_valid_reg;
  reg                         ans_valid_next;

  // immediate answer
  reg                         imm_valid_reg;
  reg                         imm_valid_next;
  reg     [   `BHN_TAG_W-1:0] imm_tag_reg;
  reg     [`BHN_STATUS_W-1:0] imm_status_reg;
  reg     [`BHN_STATUS_W-1:0] imm_status_next;

  // deferred answer of a held TxBegin or a Commit in its window
  reg                         def_valid_reg;
  reg                         def_valid_next;
  reg                         def_ready_reg;
  reg                         def_ready_next;
  reg                         def_ready_set;
  reg     [   `BHN_TAG_W-1:0] def_tag_reg;
  reg     [`BHN_STATUS_W-1:0] def_status_reg;
  reg     [`BHN_STATUS_W-1:0] def_status_next;
  reg                         def_load;

  // outcome and scrub state of each epoch
  reg     [              3:0] aborted_reg;
  reg     [              3:0] aborted_next;
  reg     [              3:0] dirty_reg;
  reg     [              3:0] dirty_next;
  reg     [              3:0] charged_reg;
  reg     [              3:0] charged_next;
  reg     [              3:0] parity_reg;
  reg     [              3:0] parity_next;
  reg     [     CHARGE_W-1:0] charge_reg        [0:3];
  reg     [     CHARGE_W-1:0] charge_next       [0:3];

  reg     [              3:0] live_reg;
  reg     [              3:0] dead_reg;
  reg                         held_reg;

  // ==========================================================================
  // Transitions
  // ==========================================================================
  // Events of one cycle apply in the order AbortAck, request, slice abort,
  // then the end of the Commit window or the release of a held TxBegin.
  reg     [      STATE_W-1:0] after_ack;
  reg     [      STATE_W-1:0] after_req;
  reg                         ack_taken;
  reg                         imm_set;
  reg                         err_set;
  reg                         abort_hit;
  reg                         core_end;
  reg                         commit_end;
  reg                         epoch_end;
  reg                         epoch_end_aborted;
  wire                        epoch_clean;
  wire                        was_live;
  wire                        offer_imm;
  wire                        offer_def;

  integer                     e;

  assign epoch_clean = !dirty_reg[epoch_reg];
  assign was_live    = (state_reg == ST_ACTIVE) || (state_reg == ST_COMMITTING);

  always @(*) begin
    // AbortAck
    ack_taken = ack_valid && owed_reg && !abort_pending;
    after_ack = state_reg;
    owed_next = owed_reg;
    if (ack_taken) begin
      owed_next = 1'b0;
      if (state_reg == ST_ABORTING) begin
        after_ack = ST_IDLE;
      end
    end

    // TxBegin, Commit, core Abort
    after_req       = after_ack;
    ts_next         = ts_reg;
    window_next     = window_reg;
    imm_set         = 1'b0;
    imm_status_next = `BHN_ST_OK;
    err_set         = 1'b0;
    def_load        = 1'b0;
    core_end        = 1'b0;
    if (req_valid) begin
      case (after_ack)
        ST_IDLE: begin
          if (req_begin) begin
            ts_next = req_ts;
            if (epoch_clean) begin
              after_req = ST_ACTIVE;
              imm_set   = 1'b1;
            end else begin
              after_req = ST_HELD;
              def_load  = 1'b1;
            end
          end else begin
            imm_set         = 1'b1;
            imm_status_next = req_commit ? `BHN_ST_FAIL : `BHN_ST_OK;
          end
        end
        ST_ACTIVE: begin
          if (req_begin) begin
            imm_set         = 1'b1;
            imm_status_next = `BHN_ST_ERR;
            err_set         = 1'b1;
          end else if (req_commit) begin
            after_req   = ST_COMMITTING;
            window_next = WINDOW_AFTER;
            def_load    = 1'b1;
          end else begin
            after_req = ST_IDLE;
            imm_set   = 1'b1;
            core_end  = 1'b1;
          end
        end
        ST_ABORTING: begin
          if (req_begin) begin
            ts_next   = req_ts;
            after_req = ST_HELD;
            def_load  = 1'b1;
          end else begin
            imm_set         = 1'b1;
            imm_status_next = req_commit ? `BHN_ST_FAIL : `BHN_ST_OK;
          end
        end
        default: begin
          imm_set         = 1'b1;
          imm_status_next = `BHN_ST_ERR;
          err_set         = 1'b1;
        end
      endcase
    end

    // Slice abort, only of the epoch that was live at the lookup. Of the
    // requests only a core Abort ends a live record first.
    abort_hit       = abr_valid && was_live && (abr_epoch == epoch_reg) && !core_end;

    // Commit window and held TxBegin
    commit_end      = 1'b0;
    state_next      = after_req;
    def_ready_set   = 1'b0;
    def_status_next = def_status_reg;
    if (abort_hit) begin
      state_next = ST_ABORTING;
      owed_next  = 1'b1;
      if (after_req == ST_COMMITTING) begin
        def_ready_set   = 1'b1;
        def_status_next = `BHN_ST_FAIL;
      end
    end else if (state_reg == ST_COMMITTING) begin
      if (window_reg == WINDOW_LAST) begin
        state_next      = ST_IDLE;
        commit_end      = 1'b1;
        def_ready_set   = 1'b1;
        def_status_next = `BHN_ST_OK;
      end else begin
        window_next = window_reg - 1'b1;
      end
    end else if ((state_reg == ST_HELD) && !owed_reg && epoch_clean) begin
      state_next      = ST_ACTIVE;
      def_ready_set   = 1'b1;
      def_status_next = `BHN_ST_OK;
    end

    epoch_end         = abort_hit || core_end || commit_end;
    epoch_end_aborted = abort_hit || core_end;
    epoch_next        = epoch_end ? epoch_reg + 1'b1 : epoch_reg;
  end

  // ==========================================================================
  // Answers
  // ==========================================================================
  // The immediate answer goes first. A deferred answer waits in its own
  // register until its status is known, so an error answer to a stray
  // request never blocks it.
  reg  stay_valid;
  reg  taken_valid;
  wire def_offered;

  assign def_offered = def_valid_reg && def_ready_reg;
  assign offer_imm   = imm_valid_reg;
  assign offer_def   = !imm_valid_reg && def_offered;
  assign ans_valid   = ans_valid_reg;
  assign ans_tag     = offer_imm ? imm_tag_reg : def_tag_reg;
  assign ans_status  = offer_imm ? imm_status_reg : def_status_reg;
  assign busy        = offer_imm || def_offered;

  always @(*) begin
    imm_valid_next = imm_set || (imm_valid_reg && !(ans_take && offer_imm));
    def_valid_next = def_load || (def_valid_reg && !(ans_take && offer_def));
    def_ready_next = def_ready_set || (def_ready_reg && !(ans_take && offer_def) && !def_load);

    // The arbiter reads the offer from a register of its own, not through
    // the answer select. Its next value is found for both outcomes of the
    // take, which arrives last and only picks one.
    stay_valid = imm_set || imm_valid_reg ||
        ((def_load || def_valid_reg) && (def_ready_set || (def_ready_reg && !def_load)));
    taken_valid = imm_set || ((def_load || (def_valid_reg && !offer_def)) &&
                              (def_ready_set || (def_ready_reg && !offer_def && !def_load)));
    ans_valid_next = ans_take ? taken_valid : stay_valid;
  end

  // ==========================================================================
  // Epoch outcomes and cleanliness
  // ==========================================================================
  // A dirty epoch counts down to its charge, then takes the pass parity. It
  // is clean at the end of the pass after the one it was charged to.
  always @(*) begin
    aborted_next = aborted_reg;
    dirty_next   = dirty_reg;
    charged_next = charged_reg;
    parity_next  = parity_reg;
    for (e = 0; e < 4; e = e + 1) begin
      charge_next[e] = charge_reg[e];
      if (dirty_reg[e] && !charged_reg[e]) begin
        if (charge_reg[e] == {CHARGE_W{1'b0}}) begin
          charged_next[e] = 1'b1;
          parity_next[e]  = scrub_parity;
        end else begin
          charge_next[e] = charge_reg[e] - 1'b1;
        end
      end
      if (scrub_pass_end && dirty_reg[e] && charged_reg[e] && (parity_reg[e] != scrub_parity)) begin
        dirty_next[e] = 1'b0;
      end
    end
    if (epoch_end) begin
      aborted_next[epoch_reg] = epoch_end_aborted;
      dirty_next[epoch_reg]   = 1'b1;
      charged_next[epoch_reg] = 1'b0;
      charge_next[epoch_reg]  = CHARGE_DELAY;
    end
  end

  // ==========================================================================
  // State registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      epoch_reg      <= 2'd0;
      ts_reg         <= {`BHN_TS_W{1'b0}};
      owed_reg       <= 1'b0;
      window_reg     <= {WINDOW_W{1'b0}};
      ans_valid_reg  <= 1'b0;
      imm_valid_reg  <= 1'b0;
      def_valid_reg  <= 1'b0;
      def_ready_reg  <= 1'b0;
      def_status_reg <= `BHN_ST_OK;
      aborted_reg    <= 4'd0;
      dirty_reg      <= 4'd0;
      charged_reg    <= 4'd0;
      parity_reg     <= 4'd0;
      for (e = 0; e < 4; e = e + 1) begin
        charge_reg[e] <= {CHARGE_W{1'b0}};
      end
      live_reg <= 4'd0;
      dead_reg <= 4'd0;
      held_reg <= 1'b0;
    end else begin
      state_reg      <= state_next;
      epoch_reg      <= epoch_next;
      ts_reg         <= ts_next;
      owed_reg       <= owed_next;
      window_reg     <= window_next;
      ans_valid_reg  <= ans_valid_next;
      imm_valid_reg  <= imm_valid_next;
      def_valid_reg  <= def_valid_next;
      def_ready_reg  <= def_ready_next;
      def_status_reg <= def_status_next;
      aborted_reg    <= aborted_next;
      dirty_reg      <= dirty_next;
      charged_reg    <= charged_next;
      parity_reg     <= parity_next;
      for (e = 0; e < 4; e = e + 1) begin
        charge_reg[e] <= charge_next[e];
        live_reg[e] <= (state_next == ST_ACTIVE) && (epoch_next == e[1:0]);
        dead_reg[e] <= aborted_next[e] &&
            !(((state_next == ST_ACTIVE) || (state_next == ST_COMMITTING)) &&
              (epoch_next == e[1:0]));
      end
      held_reg <= (state_next == ST_HELD);
    end
  end

  // Answer payloads carry no control
  always @(posedge clk) begin
    if (imm_set) begin
      imm_tag_reg    <= req_tag;
      imm_status_reg <= imm_status_next;
    end
    if (def_load) begin
      def_tag_reg <= req_tag;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign live              = live_reg;
  assign dead              = dead_reg;
  assign start_ts          = ts_reg;
  assign held              = held_reg;
  assign hold_next         = (state_next == ST_HELD);
  assign slice_abort       = abort_hit;
  assign abort_open        = was_live;
  assign slice_abort_epoch = epoch_reg;
  assign active            = (state_reg == ST_ACTIVE);
  assign tx_state_err      = err_set;
  assign unexp_ack         = ack_valid && !ack_taken;

endmodule
