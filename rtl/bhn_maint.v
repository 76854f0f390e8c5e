// ============================================================================
// bhn_maint.v : array initialization, flush and patrol sequencers
// ============================================================================
module bhn_maint #(
    parameter INIT_ROWS   = 256,
    parameter SETS        = 2048,
    parameter WAYS        = 16,
    parameter EVB_ENTRIES = 8,
    parameter SET_W       = $clog2(SETS),
    parameter WAY_W       = $clog2(WAYS),
    parameter EVB_W       = (EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1
) (
    input wire clk,
    input wire rst_n,

    // Array initialization
    output wire        init_active,
    output wire [15:0] init_row,
    output wire        init_done,

    // Flush control from the registers
    input  wire        flush_start,
    input  wire [10:0] flush_set,
    input  wire [ 3:0] flush_way,
    output wire        flush_busy,
    output wire        flush_done,

    // Flush lookup in the directory pipeline
    output wire             fl_valid,
    input  wire             fl_ready,
    output wire [SET_W-1:0] fl_set,
    output wire [WAY_W-1:0] fl_way,
    input  wire             fl_done_valid,
    input  wire             fl_done_retry,
    input  wire             fl_done_evict,

    // Eviction buffer entries
    input wire             evb_new_valid,
    input wire [EVB_W-1:0] evb_new_id,
    input wire             evb_end_valid,
    input wire [EVB_W-1:0] evb_end_id,

    // Patrol visits
    input  wire [     15:0] patrol_period,
    output wire             pat_valid,
    output wire             pat_urgent,
    output wire [SET_W-1:0] pat_set,
    input  wire             pat_ready,
    input  wire             pat_done_valid,
    input  wire             pat_done_cancel
);

  localparam [31:0] LAST_ROW_WORD = INIT_ROWS - 1;
  localparam [15:0] LAST_ROW = LAST_ROW_WORD[15:0];

  // ==========================================================================
  // Row sweep
  // ==========================================================================
  reg        init_active_reg;
  reg [15:0] init_row_reg;
  reg        init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg <= 1'b1;
      init_row_reg    <= 16'd0;
      init_done_reg   <= 1'b0;
    end else begin
      if (init_active_reg) begin
        init_row_reg <= init_row_reg + 16'd1;
        if (init_row_reg == LAST_ROW) begin
          init_active_reg <= 1'b0;
        end
      end
      init_done_reg <= !init_active_reg;
    end
  end

  assign init_active = init_active_reg;
  assign init_row    = init_row_reg;
  assign init_done   = init_done_reg;

  // ==========================================================================
  // Flush sequencer
  // ==========================================================================
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_OFFER = 3'd1;
  localparam [ST_W-1:0] ST_LOOKUP = 3'd2;
  localparam [ST_W-1:0] ST_BACKOFF = 3'd3;
  localparam [ST_W-1:0] ST_NEW = 3'd4;
  localparam [ST_W-1:0] ST_END = 3'd5;

  // A retried lookup waits this many cycles, so a way held by a request
  // does not take every pipeline slot while it waits.
  localparam BACKOFF_W = 4;
  localparam [BACKOFF_W-1:0] BACKOFF_LAST = {BACKOFF_W{1'b1}};

  reg  [     ST_W-1:0] state_reg;
  reg  [    SET_W-1:0] set_reg;
  reg  [    WAY_W-1:0] way_reg;
  reg  [    EVB_W-1:0] entry_reg;
  reg  [BACKOFF_W-1:0] backoff_reg;
  reg                  done_reg;

  wire                 entry_end = evb_end_valid && (evb_end_id == entry_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      backoff_reg <= {BACKOFF_W{1'b0}};
      done_reg    <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (flush_start) begin
            state_reg <= ST_OFFER;
          end
        end
        ST_OFFER: begin
          if (fl_ready) begin
            state_reg <= ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          if (fl_done_valid) begin
            if (fl_done_retry) begin
              state_reg   <= ST_BACKOFF;
              backoff_reg <= {BACKOFF_W{1'b0}};
            end else if (fl_done_evict) begin
              state_reg <= evb_new_valid ? ST_END : ST_NEW;
            end else begin
              state_reg <= ST_IDLE;
              done_reg  <= 1'b1;
            end
          end
        end
        ST_BACKOFF: begin
          backoff_reg <= backoff_reg + {{(BACKOFF_W - 1) {1'b0}}, 1'b1};
          if (backoff_reg == BACKOFF_LAST) begin
            state_reg <= ST_OFFER;
          end
        end
        ST_NEW: begin
          if (evb_new_valid) begin
            state_reg <= ST_END;
          end
        end
        ST_END: begin
          if (entry_end) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // The entry is matched from the cycle after its insertion, because an end
  // reported in the insertion cycle belongs to the entry's previous use.
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && flush_start) begin
      set_reg <= flush_set[SET_W-1:0];
      way_reg <= flush_way[WAY_W-1:0];
    end
    if (evb_new_valid && ((state_reg == ST_LOOKUP && fl_done_valid && !fl_done_retry &&
                           fl_done_evict) || state_reg == ST_NEW)) begin
      entry_reg <= evb_new_id;
    end
  end

  // Set and way bits above the build's widths are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] unused_flush_set = flush_set;
  wire [ 3:0] unused_flush_way = flush_way;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flush_busy = (state_reg != ST_IDLE);
  assign flush_done = done_reg;
  assign fl_valid   = (state_reg == ST_OFFER);
  assign fl_set     = set_reg;
  assign fl_way     = way_reg;

  // ==========================================================================
  // Patrol
  // ==========================================================================
  bhn_patrol #(
      .SETS (SETS),
      .SET_W(SET_W)
  ) u_patrol (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active_reg),
      .patrol_period  (patrol_period),
      .pat_valid      (pat_valid),
      .pat_urgent     (pat_urgent),
      .pat_set        (pat_set),
      .pat_ready      (pat_ready),
      .pat_done_valid (pat_done_valid),
      .pat_done_cancel(pat_done_cancel)
  );

endmodule
