// ============================================================================
// bhn_patrol.v : patrol scrub visits of every directory set
// ============================================================================
module bhn_patrol #(
    parameter SETS  = 2048,
    parameter SET_W = (SETS > 1) ? $clog2(SETS) : 1
) (
    input wire clk,
    input wire rst_n,
    input wire init_active,

    // Period from the registers
    input wire [15:0] patrol_period,

    // Visit offer to the pipeline
    output wire             pat_valid,
    output wire             pat_urgent,
    output wire [SET_W-1:0] pat_set,
    input  wire             pat_ready,
    input  wire             pat_done_valid,
    input  wire             pat_done_cancel
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================
  localparam ELAPSED_W = 17;
  localparam [ELAPSED_W-1:0] ELAPSED_MAX = {ELAPSED_W{1'b1}};
  localparam [15:0] PERIOD_MIN = 16'd64;
  localparam [31:0] LAST_SET_WORD = SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_WORD[SET_W-1:0];

  // ==========================================================================
  // Period
  // ==========================================================================
  // Short periods count as 64, so patrol takes at most one slot in 64.
  wire active = (patrol_period != 16'd0) && !init_active;
  wire [15:0] period = (patrol_period < PERIOD_MIN) ? PERIOD_MIN : patrol_period;
  wire [ELAPSED_W-1:0] offer_at = {1'b0, period};
  wire [ELAPSED_W-1:0] urgent_at = {period, 1'b0};

  // ==========================================================================
  // Visit state
  // ==========================================================================
  // The elapsed count restarts when a visit is taken, with the taking cycle
  // counted, so visits are at least one period apart, a cancelled one
  // included.
  reg [ELAPSED_W-1:0] elapsed_reg;
  reg due_reg;
  reg urgent_reg;
  reg flight_reg;
  reg [SET_W-1:0] set_reg;

  wire take = pat_valid && pat_ready;
  wire [ELAPSED_W-1:0] elapsed_step = (elapsed_reg == ELAPSED_MAX) ? elapsed_reg :
      elapsed_reg + {{(ELAPSED_W - 1) {1'b0}}, 1'b1};
  wire visit_passed = pat_done_valid && !pat_done_cancel;

  always @(posedge clk) begin
    if (!rst_n) begin
      elapsed_reg <= {ELAPSED_W{1'b0}};
      due_reg     <= 1'b0;
      urgent_reg  <= 1'b0;
      flight_reg  <= 1'b0;
      set_reg     <= {SET_W{1'b0}};
    end else begin
      if (!active) begin
        elapsed_reg <= {ELAPSED_W{1'b0}};
        due_reg     <= 1'b0;
        urgent_reg  <= 1'b0;
      end else if (take) begin
        elapsed_reg <= {{(ELAPSED_W - 1) {1'b0}}, 1'b1};
        due_reg     <= 1'b0;
        urgent_reg  <= 1'b0;
      end else begin
        elapsed_reg <= elapsed_step;
        due_reg     <= (elapsed_step >= offer_at);
        urgent_reg  <= (elapsed_step >= urgent_at);
      end

      if (take) begin
        flight_reg <= 1'b1;
      end else if (pat_done_valid) begin
        flight_reg <= 1'b0;
      end

      if (visit_passed) begin
        set_reg <= (set_reg == LAST_SET) ? {SET_W{1'b0}} : set_reg + {{(SET_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign pat_valid  = due_reg && !flight_reg;
  assign pat_urgent = urgent_reg && !flight_reg;
  assign pat_set    = set_reg;

endmodule
