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
  localparam COUNT_W = $clog2(NUM_CORES + 1);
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

  reg     [            2:0] state_reg   [0:EVB_ENTRIES-1];
  reg     [     LINE_W-1:0] line_reg    [0:EVB_ENTRIES-1];
  reg     [  NUM_CORES-1:0] tgt_reg     [0:EVB_ENTRIES-1];
  reg     [    COUNT_W-1:0] count_reg   [0:EVB_ENTRIES-1];
  reg     [      WBB_W-1:0] wbl_reg     [0:EVB_ENTRIES-1];
  reg     [EVB_ENTRIES-1:0] has_wbl_reg;

  // ==========================================================================
  // Per-state picks
  // ==========================================================================
  reg     [EVB_ENTRIES-1:0] free_vec;
  reg     [      EVB_W-1:0] free_idx;
  reg                       wbl_any;
  reg     [      EVB_W-1:0] wbl_idx;
  reg                       rel_any;
  reg     [      EVB_W-1:0] rel_idx;
  reg                       end_any;
  reg     [      EVB_W-1:0] end_idx;
  integer                   i;

  always @(*) begin
    free_idx = {EVB_W{1'b0}};
    wbl_any  = 1'b0;
    wbl_idx  = {EVB_W{1'b0}};
    rel_any  = 1'b0;
    rel_idx  = {EVB_W{1'b0}};
    end_any  = 1'b0;
    end_idx  = {EVB_W{1'b0}};
    for (i = EVB_ENTRIES - 1; i >= 0; i = i - 1) begin
      free_vec[i] = (state_reg[i] == ST_FREE);
      if (state_reg[i] == ST_FREE) begin
        free_idx = i[EVB_W-1:0];
      end
      if (state_reg[i] == ST_WBL) begin
        wbl_any = 1'b1;
        wbl_idx = i[EVB_W-1:0];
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

  // The same picks one-hot, for the next state. Each entry checks that no
  // lower entry is in its state. Like free_idx, the free pick falls back to
  // entry 0 when no entry is free.
  reg [EVB_ENTRIES-1:0] snoop_vec;
  reg [EVB_ENTRIES-1:0] wbl_vec;
  reg [EVB_ENTRIES-1:0] rel_vec;
  reg [EVB_ENTRIES-1:0] end_vec;
  reg [EVB_ENTRIES-1:0] below;
  reg [EVB_ENTRIES-1:0] free_first;
  reg [EVB_ENTRIES-1:0] wbl_first;
  reg [EVB_ENTRIES-1:0] rel_first;
  reg [EVB_ENTRIES-1:0] end_first;

  always @(*) begin
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      snoop_vec[i] = (state_reg[i] == ST_SNOOP);
      wbl_vec[i]   = (state_reg[i] == ST_WBL);
      rel_vec[i]   = (state_reg[i] == ST_RELEASE);
      end_vec[i]   = (state_reg[i] == ST_END);
    end
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      below         = ~({EVB_ENTRIES{1'b1}} << i);
      free_first[i] = free_vec[i] && ~|(free_vec & below);
      wbl_first[i]  = wbl_vec[i] && ~|(wbl_vec & below);
      rel_first[i]  = rel_vec[i] && ~|(rel_vec & below);
      end_first[i]  = end_vec[i] && ~|(end_vec & below);
    end
    free_first[0] = free_first[0] || ~|free_vec;
  end

  // ==========================================================================
  // Snoop head
  // ==========================================================================
  // The lowest entry in ST_SNOOP and its fields are registered from the next
  // state, so the launch in the snoop unit starts from registers.
  reg                  head_valid_reg;
  reg  [    EVB_W-1:0] head_id_reg;
  reg  [NUM_CORES-1:0] head_tgt_reg;
  reg  [   LINE_W-1:0] head_line_reg;
  reg  [  COUNT_W-1:0] head_count_reg;
  reg                  head_dirty_ok_reg;

  wire                 wbl_take = wbl_any && evb_wbl_req_ready;
  wire                 snoop_take = head_valid_reg && evs_ready;

  assign evb_wbl_req_valid = wbl_any;
  assign evb_wbl_req_line  = line_reg[wbl_idx];
  assign evs_valid         = head_valid_reg;
  assign evs_id            = head_id_reg;
  assign evs_tgt           = head_tgt_reg;
  assign evs_line          = head_line_reg;
  assign evs_count         = head_count_reg;
  assign evs_dirty_ok      = head_dirty_ok_reg;

  // ==========================================================================
  // Next state
  // ==========================================================================
  // A victim with no holders ends at once. An owner in E may hold the line
  // dirty, so a WB line is reserved and steered before its snoop goes out.
  // Later events of the cycle win over earlier ones on the same entry. The
  // WB line grant comes late from the memory port, so the next state and the
  // next snoop head are formed both without and with it, and the grant
  // selects one. A launch moves its entry only out of ST_SNOOP, so the entry
  // states never depend on the head register.
  reg  [            2:0] state_keep               [0:EVB_ENTRIES-1];
  reg  [            2:0] state_grant              [0:EVB_ENTRIES-1];
  reg  [EVB_ENTRIES-1:0] has_wbl_keep;
  reg  [EVB_ENTRIES-1:0] has_wbl_grant;
  reg  [EVB_ENTRIES-1:0] ins_hit;
  reg  [            2:0] state_ins;
  reg                    has_wbl_ins;
  wire                   ins_none = ~|evb_ins_tgt;

  always @(*) begin
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      ins_hit[i]  = evb_ins_valid && free_first[i];
      state_ins   = state_reg[i];
      has_wbl_ins = has_wbl_reg[i];
      if (ins_hit[i]) begin
        has_wbl_ins = 1'b0;
        if (ins_none) begin
          state_ins = ST_END;
        end else if (evb_ins_owner_e) begin
          state_ins = ST_WBL;
        end else begin
          state_ins = ST_SNOOP;
        end
      end

      state_keep[i]    = state_ins;
      has_wbl_keep[i]  = has_wbl_ins;
      state_grant[i]   = state_ins;
      has_wbl_grant[i] = has_wbl_ins;
      if (wbl_first[i]) begin
        state_grant[i]   = ST_SNOOP;
        has_wbl_grant[i] = 1'b1;
      end

      if (snoop_take && (head_id_reg == i[EVB_W-1:0]) && (state_reg[i] == ST_SNOOP)) begin
        state_keep[i]  = ST_WAIT;
        state_grant[i] = ST_WAIT;
      end
      if (evs_done_valid && (evs_done_id == i[EVB_W-1:0])) begin
        if (has_wbl_reg[i] && !evs_done_dirty) begin
          state_keep[i]  = ST_RELEASE;
          state_grant[i] = ST_RELEASE;
        end else begin
          state_keep[i]  = ST_END;
          state_grant[i] = ST_END;
        end
      end
      if (rel_first[i]) begin
        state_keep[i]    = ST_END;
        state_grant[i]   = ST_END;
        has_wbl_keep[i]  = 1'b0;
        has_wbl_grant[i] = 1'b0;
      end
      if (end_first[i]) begin
        state_keep[i]  = ST_FREE;
        state_grant[i] = ST_FREE;
      end
    end
  end

  // Next snoop head, none while in reset. The insertion entry is kept apart
  // from the others, because whether it snoops waits on the OR over the
  // victim's targets. The others give a pick and fields from registers, and
  // the insertion outcome only selects between them and the new fields.
  wire                   ins_snoop = !ins_none && !evb_ins_owner_e;
  reg  [EVB_ENTRIES-1:0] late_move;
  reg  [EVB_ENTRIES-1:0] keep_vec;
  reg  [EVB_ENTRIES-1:0] grant_vec;
  reg                    keep_stay;
  reg                    grant_stay;
  reg                    ins_open;
  reg                    grant_wbl_ins;
  reg                    keep_ins_snoop;
  reg                    grant_ins_snoop;

  always @(*) begin
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      late_move[i] = (snoop_take && (head_id_reg == i[EVB_W-1:0]) && (state_reg[i] == ST_SNOOP)) ||
          (evs_done_valid && (evs_done_id == i[EVB_W-1:0])) || rel_first[i] || end_first[i];
      keep_vec[i] = rst_n && !free_first[i] && snoop_vec[i] && !late_move[i];
      grant_vec[i] = rst_n && !free_first[i] && (snoop_vec[i] || wbl_first[i]) && !late_move[i];
    end
    keep_stay = |(free_first & ~late_move & snoop_vec);
    grant_stay = |(free_first & ~late_move & (snoop_vec | wbl_first));
    ins_open = |(free_first & ~late_move);
    grant_wbl_ins = |(free_first & ~late_move & wbl_first);
    keep_ins_snoop = rst_n && (evb_ins_valid ? (ins_snoop && ins_open) : keep_stay);
    grant_ins_snoop = rst_n && (evb_ins_valid ? ((ins_snoop && ins_open) || grant_wbl_ins) :
        grant_stay);
  end

  // Lowest of the other snooping entries, entry 0 when none
  reg                   snoop_any;
  reg [      EVB_W-1:0] snoop_idx;
  reg                   grant_snoop_any;
  reg [      EVB_W-1:0] grant_snoop_idx;
  reg [EVB_ENTRIES-1:0] head_below;
  reg [EVB_ENTRIES-1:0] keep_pick;
  reg [EVB_ENTRIES-1:0] grant_pick;
  reg                   keep_ins_low;
  reg                   grant_ins_low;

  always @(*) begin
    snoop_any       = 1'b0;
    snoop_idx       = {EVB_W{1'b0}};
    grant_snoop_any = 1'b0;
    grant_snoop_idx = {EVB_W{1'b0}};
    for (i = EVB_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (keep_vec[i]) begin
        snoop_any = 1'b1;
        snoop_idx = i[EVB_W-1:0];
      end
      if (grant_vec[i]) begin
        grant_snoop_any = 1'b1;
        grant_snoop_idx = i[EVB_W-1:0];
      end
    end

    keep_ins_low  = 1'b0;
    grant_ins_low = 1'b0;
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      head_below    = ~({EVB_ENTRIES{1'b1}} << i);
      keep_pick[i]  = keep_vec[i] && ~|(keep_vec & head_below);
      grant_pick[i] = grant_vec[i] && ~|(grant_vec & head_below);
      keep_ins_low  = keep_ins_low || (free_first[i] && ~|(keep_vec & head_below));
      grant_ins_low = grant_ins_low || (free_first[i] && ~|(grant_vec & head_below));
    end
    keep_pick[0]  = keep_pick[0] || !snoop_any;
    grant_pick[0] = grant_pick[0] || !grant_snoop_any;
  end

  // Fields of the other pick, gathered by AND-OR, and of the insertion
  // entry, which are the new fields while an insertion is taken
  reg [NUM_CORES-1:0] keep_tgt;
  reg [NUM_CORES-1:0] grant_tgt;
  reg [   LINE_W-1:0] keep_line;
  reg [   LINE_W-1:0] grant_line;
  reg [  COUNT_W-1:0] keep_count;
  reg [  COUNT_W-1:0] grant_count;
  reg [NUM_CORES-1:0] ins_tgt;
  reg [   LINE_W-1:0] ins_line;
  reg [  COUNT_W-1:0] ins_count;

  always @(*) begin
    keep_tgt    = {NUM_CORES{1'b0}};
    grant_tgt   = {NUM_CORES{1'b0}};
    keep_line   = {LINE_W{1'b0}};
    grant_line  = {LINE_W{1'b0}};
    keep_count  = {COUNT_W{1'b0}};
    grant_count = {COUNT_W{1'b0}};
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      keep_tgt    = keep_tgt | ({NUM_CORES{keep_pick[i]}} & tgt_reg[i]);
      grant_tgt   = grant_tgt | ({NUM_CORES{grant_pick[i]}} & tgt_reg[i]);
      keep_line   = keep_line | ({LINE_W{keep_pick[i]}} & line_reg[i]);
      grant_line  = grant_line | ({LINE_W{grant_pick[i]}} & line_reg[i]);
      keep_count  = keep_count | ({COUNT_W{keep_pick[i]}} & count_reg[i]);
      grant_count = grant_count | ({COUNT_W{grant_pick[i]}} & count_reg[i]);
    end
    if (evb_ins_valid) begin
      ins_tgt   = evb_ins_tgt;
      ins_line  = evb_ins_line;
      ins_count = evb_ins_count;
    end else begin
      ins_tgt   = tgt_reg[free_idx];
      ins_line  = line_reg[free_idx];
      ins_count = count_reg[free_idx];
    end
  end

  // The insertion entry is the head when it snoops below every other pick,
  // and also when no entry snoops and it is entry 0.
  wire keep_ins_head = keep_ins_snoop ? keep_ins_low : (!snoop_any && free_first[0]);
  wire grant_ins_head = grant_ins_snoop ? grant_ins_low : (!grant_snoop_any && free_first[0]);
  wire ins_head = evb_wbl_req_ready ? grant_ins_head : keep_ins_head;

  // ==========================================================================
  // State update
  // ==========================================================================
  reg steer_valid_reg;
  reg [EVB_W-1:0] steer_id_reg;
  reg [WBB_W-1:0] steer_wbl_reg;
  reg rel_valid_reg;
  reg [WBB_W-1:0] rel_wbl_reg;
  reg end_valid_reg;
  reg [EVB_W-1:0] end_id_reg;
  reg [CNT_W-1:0] free_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
        state_reg[i] <= ST_FREE;
      end
      has_wbl_reg       <= {EVB_ENTRIES{1'b0}};
      head_valid_reg    <= 1'b0;
      head_id_reg       <= {EVB_W{1'b0}};
      head_dirty_ok_reg <= 1'b0;
      steer_valid_reg   <= 1'b0;
      rel_valid_reg     <= 1'b0;
      end_valid_reg     <= 1'b0;
      free_count_reg    <= CNT_ALL;
    end else begin
      if (evb_wbl_req_ready) begin
        for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
          state_reg[i] <= state_grant[i];
        end
        has_wbl_reg       <= has_wbl_grant;
        head_valid_reg    <= grant_snoop_any || grant_ins_snoop;
        head_id_reg       <= grant_ins_head ? free_idx : grant_snoop_idx;
        head_dirty_ok_reg <= |((grant_ins_head ? free_first : grant_pick) & has_wbl_grant);
      end else begin
        for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
          state_reg[i] <= state_keep[i];
        end
        has_wbl_reg       <= has_wbl_keep;
        head_valid_reg    <= snoop_any || keep_ins_snoop;
        head_id_reg       <= keep_ins_head ? free_idx : snoop_idx;
        head_dirty_ok_reg <= |((keep_ins_head ? free_first : keep_pick) & has_wbl_keep);
      end
      steer_valid_reg <= wbl_take;
      rel_valid_reg <= rel_any;
      end_valid_reg <= end_any;
      free_count_reg  <= free_count_reg - {{(CNT_W - 1) {1'b0}}, evb_ins_valid} +
          {{(CNT_W - 1) {1'b0}}, end_any};
    end
  end

  always @(posedge clk) begin
    if (evb_ins_valid) begin
      line_reg[free_idx]  <= evb_ins_line;
      tgt_reg[free_idx]   <= evb_ins_tgt;
      count_reg[free_idx] <= evb_ins_count;
    end
    if (ins_head) begin
      head_tgt_reg   <= ins_tgt;
      head_line_reg  <= ins_line;
      head_count_reg <= ins_count;
    end else if (evb_wbl_req_ready) begin
      head_tgt_reg   <= grant_tgt;
      head_line_reg  <= grant_line;
      head_count_reg <= grant_count;
    end else begin
      head_tgt_reg   <= keep_tgt;
      head_line_reg  <= keep_line;
      head_count_reg <= keep_count;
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
