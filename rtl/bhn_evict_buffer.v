// ============================================================================
// bhn_evict_buffer.v : directory victims awaiting invalidation
// ============================================================================
`include "bhn_defs.vh"

module bhn_evict_buffer #(
    parameter NUM_CORES   = 64,
    parameter EVB_ENTRIES = 8,
    parameter WBB_LINES   = 16
) (
    input wire clk,
    input wire rst_n,

    // Insertion from the pipeline
    input  wire                             evb_ins_valid,
    input  wire [          `BHN_LINE_W-1:0] evb_ins_line,
    input  wire [            NUM_CORES-1:0] evb_ins_tgt,
    input  wire                             evb_ins_owner_e,
    input  wire [  $clog2(NUM_CORES+1)-1:0] evb_ins_count,
    output wire [$clog2(EVB_ENTRIES+1)-1:0] evb_free_count,

    // Entry state for the tracker
    output wire [            EVB_ENTRIES-1:0] evb_valid,
    output wire [EVB_ENTRIES*`BHN_LINE_W-1:0] evb_line,
    output wire                               evb_new_valid,
    output wire [    $clog2(EVB_ENTRIES)-1:0] evb_new_id,
    output wire [            `BHN_LINE_W-1:0] evb_new_line,
    output wire                               evb_end_valid,
    output wire [    $clog2(EVB_ENTRIES)-1:0] evb_end_id,

    // WB line reservation and steering
    output wire                         evb_wbl_req_valid,
    input  wire                         evb_wbl_req_ready,
    output wire [      `BHN_LINE_W-1:0] evb_wbl_req_line,
    input  wire [$clog2(WBB_LINES)-1:0] evb_wbl_idx,
    output wire                         evb_wbl_rel_valid,
    output wire [$clog2(WBB_LINES)-1:0] evb_wbl_rel_idx,
    output wire                         evb_steer_valid,
    output wire [       `BHN_TAG_W-1:0] evb_steer_tag,
    output wire [$clog2(WBB_LINES)-1:0] evb_steer_wbl,

    // Invalidation snoops
    output wire                           evs_valid,
    input  wire                           evs_ready,
    output wire [$clog2(EVB_ENTRIES)-1:0] evs_id,
    output wire [          NUM_CORES-1:0] evs_tgt,
    output wire [        `BHN_LINE_W-1:0] evs_line,
    output wire [$clog2(NUM_CORES+1)-1:0] evs_count,
    output wire                           evs_dirty_ok,
    input  wire                           evs_done_valid,
    input  wire [$clog2(EVB_ENTRIES)-1:0] evs_done_id,
    input  wire                           evs_done_dirty
);

  localparam EVB_W = $clog2(EVB_ENTRIES);
  localparam CNT_W = $clog2(EVB_ENTRIES + 1);
  localparam WBB_W = $clog2(WBB_LINES);
  localparam LINE_W = `BHN_LINE_W;
  localparam TAG_W = `BHN_TAG_W;
  localparam [31:0] EVB_WORD = EVB_ENTRIES;
  localparam [CNT_W-1:0] CNT_ALL = EVB_WORD[CNT_W-1:0];

  // Eviction steering tags start at 128, above every tracker tag
  localparam [TAG_W-1:0] EVB_TAG_BASE = 8'd128;

  // ==========================================================================
  // Entry states
  // ==========================================================================
  localparam [2:0] ST_FREE = 3'd0;
  localparam [2:0] ST_WBL = 3'd1;
  localparam [2:0] ST_SNOOP = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_RELEASE = 3'd4;
  localparam [2:0] ST_END = 3'd5;

  reg     [                    2:0] state_reg   [0:EVB_ENTRIES-1];
  reg     [             LINE_W-1:0] line_reg    [0:EVB_ENTRIES-1];
  reg     [          NUM_CORES-1:0] tgt_reg     [0:EVB_ENTRIES-1];
  reg     [$clog2(NUM_CORES+1)-1:0] count_reg   [0:EVB_ENTRIES-1];
  reg     [              WBB_W-1:0] wbl_reg     [0:EVB_ENTRIES-1];
  reg     [        EVB_ENTRIES-1:0] has_wbl_reg;

  // ==========================================================================
  // Per-state picks
  // ==========================================================================
  reg     [        EVB_ENTRIES-1:0] free_vec;
  reg     [              EVB_W-1:0] free_idx;
  reg                               wbl_any;
  reg     [              EVB_W-1:0] wbl_idx;
  reg                               snoop_any;
  reg     [              EVB_W-1:0] snoop_idx;
  reg                               rel_any;
  reg     [              EVB_W-1:0] rel_idx;
  reg                               end_any;
  reg     [              EVB_W-1:0] end_idx;
  integer                           i;

  always @(*) begin
    free_idx  = {EVB_W{1'b0}};
    wbl_any   = 1'b0;
    wbl_idx   = {EVB_W{1'b0}};
    snoop_any = 1'b0;
    snoop_idx = {EVB_W{1'b0}};
    rel_any   = 1'b0;
    rel_idx   = {EVB_W{1'b0}};
    end_any   = 1'b0;
    end_idx   = {EVB_W{1'b0}};
    for (i = EVB_ENTRIES - 1; i >= 0; i = i - 1) begin
      free_vec[i] = (state_reg[i] == ST_FREE);
      if (state_reg[i] == ST_FREE) begin
        free_idx = i[EVB_W-1:0];
      end
      if (state_reg[i] == ST_WBL) begin
        wbl_any = 1'b1;
        wbl_idx = i[EVB_W-1:0];
      end
      if (state_reg[i] == ST_SNOOP) begin
        snoop_any = 1'b1;
        snoop_idx = i[EVB_W-1:0];
      end
      if (state_reg[i] == ST_RELEASE) begin
        rel_any = 1'b1;
        rel_idx = i[EVB_W-1:0];
      end
      if (state_reg[i] == ST_END) begin
        end_any = 1'b1;
        end_idx = i[EVB_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Requests out
  // ==========================================================================
  wire wbl_take = wbl_any && evb_wbl_req_ready;
  wire snoop_take = snoop_any && evs_ready;

  assign evb_wbl_req_valid = wbl_any;
  assign evb_wbl_req_line  = line_reg[wbl_idx];
  assign evs_valid         = snoop_any;
  assign evs_id            = snoop_idx;
  assign evs_tgt           = tgt_reg[snoop_idx];
  assign evs_line          = line_reg[snoop_idx];
  assign evs_count         = count_reg[snoop_idx];
  assign evs_dirty_ok      = has_wbl_reg[snoop_idx];

  // ==========================================================================
  // State update
  // ==========================================================================
  // A victim with no holders ends at once. An owner in E may hold the line
  // dirty, so a WB line is reserved and steered before its snoop goes out.
  reg              steer_valid_reg;
  reg  [EVB_W-1:0] steer_id_reg;
  reg  [WBB_W-1:0] steer_wbl_reg;
  reg              rel_valid_reg;
  reg  [WBB_W-1:0] rel_wbl_reg;
  reg              end_valid_reg;
  reg  [EVB_W-1:0] end_id_reg;
  reg  [CNT_W-1:0] free_count_reg;
  wire             ins_none = ~|evb_ins_tgt;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
        state_reg[i] <= ST_FREE;
      end
      has_wbl_reg     <= {EVB_ENTRIES{1'b0}};
      steer_valid_reg <= 1'b0;
      rel_valid_reg   <= 1'b0;
      end_valid_reg   <= 1'b0;
      free_count_reg  <= CNT_ALL;
    end else begin
      steer_valid_reg <= wbl_take;
      rel_valid_reg <= rel_any;
      end_valid_reg <= end_any;
      free_count_reg  <= free_count_reg - {{(CNT_W - 1) {1'b0}}, evb_ins_valid} +
          {{(CNT_W - 1) {1'b0}}, end_any};

      if (evb_ins_valid) begin
        has_wbl_reg[free_idx] <= 1'b0;
        if (ins_none) begin
          state_reg[free_idx] <= ST_END;
        end else if (evb_ins_owner_e) begin
          state_reg[free_idx] <= ST_WBL;
        end else begin
          state_reg[free_idx] <= ST_SNOOP;
        end
      end

      if (wbl_take) begin
        state_reg[wbl_idx]   <= ST_SNOOP;
        has_wbl_reg[wbl_idx] <= 1'b1;
      end

      if (snoop_take) begin
        state_reg[snoop_idx] <= ST_WAIT;
      end

      if (evs_done_valid) begin
        if (has_wbl_reg[evs_done_id] && !evs_done_dirty) begin
          state_reg[evs_done_id] <= ST_RELEASE;
        end else begin
          state_reg[evs_done_id] <= ST_END;
        end
      end

      if (rel_any) begin
        state_reg[rel_idx]   <= ST_END;
        has_wbl_reg[rel_idx] <= 1'b0;
      end

      if (end_any) begin
        state_reg[end_idx] <= ST_FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (evb_ins_valid) begin
      line_reg[free_idx]  <= evb_ins_line;
      tgt_reg[free_idx]   <= evb_ins_tgt;
      count_reg[free_idx] <= evb_ins_count;
    end
    if (wbl_take) begin
      wbl_reg[wbl_idx] <= evb_wbl_idx;
      steer_id_reg     <= wbl_idx;
      steer_wbl_reg    <= evb_wbl_idx;
    end
    if (rel_any) begin
      rel_wbl_reg <= wbl_reg[rel_idx];
    end
    if (end_any) begin
      end_id_reg <= end_idx;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  genvar g;
  generate
    for (g = 0; g < EVB_ENTRIES; g = g + 1) begin : g_export
      assign evb_valid[g]               = !free_vec[g];
      assign evb_line[g*LINE_W+:LINE_W] = line_reg[g];
    end
  endgenerate

  assign evb_free_count    = free_count_reg;
  assign evb_new_valid     = evb_ins_valid;
  assign evb_new_id        = free_idx;
  assign evb_new_line      = evb_ins_line;
  assign evb_end_valid     = end_valid_reg;
  assign evb_end_id        = end_id_reg;
  assign evb_wbl_rel_valid = rel_valid_reg;
  assign evb_wbl_rel_idx   = rel_wbl_reg;
  assign evb_steer_valid   = steer_valid_reg;
  assign evb_steer_tag     = EVB_TAG_BASE | {{(TAG_W - EVB_W) {1'b0}}, steer_id_reg};
  assign evb_steer_wbl     = steer_wbl_reg;

endmodule
