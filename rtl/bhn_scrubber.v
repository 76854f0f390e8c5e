// ============================================================================
// bhn_scrubber.v : visits of marked sets and scrub pass parity
// ============================================================================
module bhn_scrubber #(
    parameter SETS = 2048
) (
    input wire clk,
    input wire rst_n,
    input wire init_active,

    // Rate and set map
    input wire [     5:0] scrub_period_next,
    input wire            tx_held,
    input wire [SETS-1:0] spec_set_map,

    // Visit request to the pipeline
    output wire                                       scr_valid,
    output wire                                       scr_urgent,
    output wire [((SETS > 1) ? $clog2(SETS) : 1)-1:0] scr_set,
    input  wire                                       scr_ready,
    input  wire                                       scr_done_valid,
    input  wire                                       scr_done_cancel,

    // Pass boundaries to the engine
    output wire scrub_pass_end,
    output wire scrub_parity
);

  // ==========================================================================
  // Sizes and constants
  // ==========================================================================
  localparam SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam GROUP_SIZE = (SETS < 32) ? SETS : 32;
  localparam GROUPS = SETS / GROUP_SIZE;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam OFFSET_W = (GROUP_SIZE > 1) ? $clog2(GROUP_SIZE) : 1;
  localparam OFFSET_STEPS = $clog2(2 * GROUP_SIZE);
  localparam GROUP_STEPS = $clog2(2 * GROUPS);
  localparam BLOCK_SIZE = (GROUPS < 8) ? GROUPS : 8;
  localparam BLOCKS = GROUPS / BLOCK_SIZE;
  localparam BLOCK_STEPS = $clog2(2 * BLOCKS);
  localparam integer LAST_GROUP_INDEX = GROUPS - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_INDEX[GROUP_W-1:0];

  localparam GAP_W = 7;
  localparam [GAP_W-1:0] GAP_MAX = 7'd127;
  localparam [GAP_W-1:0] PERIOD_ZERO = 7'd64;
  localparam [GAP_W-1:0] PERIOD_HELD = 7'd16;

  // Urgency is raised this many cycles before the period runs out, because
  // the set interlock can hold a visit while its set is in D1 to D3.
  localparam [GAP_W-1:0] URGENT_LEAD = 7'd4;

  // ==========================================================================
  // Group summary
  // ==========================================================================
  // The summary is one cycle behind the map. A mark it misses was made
  // during the pass, and no epoch counts on this pass to clear it.
  reg     [GROUPS-1:0] summary_reg;
  reg     [GROUPS-1:0] summary_next;

  integer              g;
  integer              b;
  genvar block;

  always @(*) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      summary_next[g] = |spec_set_map[g*GROUP_SIZE+:GROUP_SIZE];
    end
  end

  // ==========================================================================
  // Group search
  // ==========================================================================
  reg  [    GROUPS-1:0] group_mask_reg;
  reg                   search_done_reg;
  wire [    GROUPS-1:0] group_candidates;
  reg  [  2*GROUPS-1:0] group_below;
  reg  [    BLOCKS-1:0] block_any;
  reg  [  2*BLOCKS-1:0] block_below;
  wire [    BLOCKS-1:0] block_first;
  reg  [    GROUPS-1:0] local_first;
  reg  [GROUP_SIZE-1:0] block_word        [0:BLOCKS-1];
  reg                   block_seen;
  wire [    GROUPS-1:0] map_any;
  wire [    GROUPS-1:0] map_single;
  reg  [    BLOCKS-1:0] block_word_any;
  reg  [    BLOCKS-1:0] block_word_single;
  wire [    GROUPS-1:0] group_first;
  wire                  group_found;
  wire                  found_any;
  wire                  found_single;
  reg  [   GROUP_W-1:0] found_group;
  reg  [GROUP_SIZE-1:0] found_word;
  wire                  last_group;

  // The groups still to search are kept as a mask rather than a group
  // number, because a compare against the number sat ahead of the whole
  // search. A load that finds no group clears the mask, which nothing reads
  // until the pass ends and sets it again, so the wide found flag stays off
  // the mask enable. The word loaded then is empty without a select.
  always @(*) begin
    group_below = {{GROUPS{1'b0}}, group_candidates} << 1;
    for (g = 0; g < GROUP_STEPS; g = g + 1) begin
      group_below = group_below | (group_below << (1 << g));
    end
  end

  assign group_candidates = summary_reg & group_mask_reg;
  assign group_found = |group_candidates;

  // Whether a group word of the map holds any set, or exactly one, is found
  // for every group beside the search and selected with its word.
  function automatic [1:0] word_tally;
    input [GROUP_SIZE-1:0] word;
    reg     [2*GROUP_SIZE-1:0] none;
    reg     [2*GROUP_SIZE-1:0] one;
    integer                    node;
    begin
      none = {2 * GROUP_SIZE{1'b0}};
      one  = {2 * GROUP_SIZE{1'b0}};
      for (node = 0; node < GROUP_SIZE; node = node + 1) begin
        none[GROUP_SIZE+node] = !word[node];
        one[GROUP_SIZE+node]  = word[node];
      end
      for (node = GROUP_SIZE - 1; node >= 1; node = node - 1) begin
        none[node] = none[2*node] && none[2*node+1];
        one[node]  = (one[2*node] && none[2*node+1]) || (none[2*node] && one[2*node+1]);
      end
      word_tally = {one[1], !none[1]};
    end
  endfunction

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_tally
      assign {map_single[group], map_any[group]} = word_tally(
          spec_set_map[group*GROUP_SIZE+:GROUP_SIZE]
      );
    end
  endgenerate

  // The lowest candidate is found in two levels. Each block of groups picks
  // its own lowest candidate and word while the blocks are ranked, so the
  // word select waits on one short priority rather than a search of every
  // group.
  always @(*) begin
    for (b = 0; b < BLOCKS; b = b + 1) begin
      block_any[b]         = |group_candidates[b*BLOCK_SIZE+:BLOCK_SIZE];
      block_seen           = 1'b0;
      block_word[b]        = {GROUP_SIZE{1'b0}};
      block_word_any[b]    = 1'b0;
      block_word_single[b] = 1'b0;
      for (g = b * BLOCK_SIZE; g < (b + 1) * BLOCK_SIZE; g = g + 1) begin
        local_first[g] = group_candidates[g] && !block_seen;
        block_seen = block_seen || group_candidates[g];
        block_word[b]  = block_word[b] |
            ({GROUP_SIZE{local_first[g]}} & spec_set_map[g*GROUP_SIZE+:GROUP_SIZE]);
        block_word_any[b] = block_word_any[b] || (local_first[g] && map_any[g]);
        block_word_single[b] = block_word_single[b] || (local_first[g] && map_single[g]);
      end
    end

    block_below = {{BLOCKS{1'b0}}, block_any} << 1;
    for (b = 0; b < BLOCK_STEPS; b = b + 1) begin
      block_below = block_below | (block_below << (1 << b));
    end
  end

  assign block_first = block_any & ~block_below[BLOCKS-1:0];

  generate
    for (block = 0; block < BLOCKS; block = block + 1) begin : g_block_first
      assign group_first[block*BLOCK_SIZE+:BLOCK_SIZE] =
          local_first[block*BLOCK_SIZE+:BLOCK_SIZE] & {BLOCK_SIZE{block_first[block]}};
    end
  endgenerate

  always @(*) begin
    found_group = {GROUP_W{1'b0}};
    found_word  = {GROUP_SIZE{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      found_group = found_group | ({GROUP_W{group_first[g]}} & g[GROUP_W-1:0]);
    end
    for (b = 0; b < BLOCKS; b = b + 1) begin
      found_word = found_word | ({GROUP_SIZE{block_first[b]}} & block_word[b]);
    end
  end

  assign found_any    = |(block_first & block_word_any);
  assign found_single = |(block_first & block_word_single);

  assign last_group = (found_group == LAST_GROUP);

  // ==========================================================================
  // Word of the current group
  // ==========================================================================
  // Sets leave the word lowest first, one per cycle, and the next group is
  // loaded in the cycle the last set leaves.
  reg  [  GROUP_SIZE-1:0] word_reg;
  // A map of one group has no group bits in its set numbers
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [     GROUP_W-1:0] word_group_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [2*GROUP_SIZE-1:0] word_below;
  wire [  GROUP_SIZE-1:0] word_first;
  wire [  GROUP_SIZE-1:0] word_rest;
  reg  [    OFFSET_W-1:0] first_offset;
  reg                     word_any_reg;
  reg                     word_single_reg;
  reg  [2*GROUP_SIZE-1:0] tree_none;
  reg  [2*GROUP_SIZE-1:0] tree_one;
  reg  [2*GROUP_SIZE-1:0] tree_two;
  wire                    word_double;
  wire                    emit;
  wire                    load_word;

  reg                     cand_valid_reg;
  reg  [       SET_W-1:0] cand_set_reg;
  reg                     spare_valid_reg;
  reg  [       SET_W-1:0] spare_set_reg;
  wire                    cand_free;
  wire [       SET_W-1:0] emit_set;
  wire                    take;

  always @(*) begin
    word_below = {{GROUP_SIZE{1'b0}}, word_reg} << 1;
    for (g = 0; g < OFFSET_STEPS; g = g + 1) begin
      word_below = word_below | (word_below << (1 << g));
    end
    first_offset = {OFFSET_W{1'b0}};
    for (g = 0; g < GROUP_SIZE; g = g + 1) begin
      first_offset = first_offset | ({OFFSET_W{word_first[g]}} & g[OFFSET_W-1:0]);
    end
  end

  assign word_first = word_reg & ~word_below[GROUP_SIZE-1:0];
  assign word_rest  = word_reg & ~word_first;

  // Whether the word holds any set, or exactly one, is kept in registers
  // formed with the next word, because the word and group loads wait on it.
  // A word of two sets leaves one after the next emit. A tree of (none, one,
  // two) counts stands in for the priority search behind the rest.
  always @(*) begin
    tree_none = {2 * GROUP_SIZE{1'b0}};
    tree_one  = {2 * GROUP_SIZE{1'b0}};
    tree_two  = {2 * GROUP_SIZE{1'b0}};
    for (g = 0; g < GROUP_SIZE; g = g + 1) begin
      tree_none[GROUP_SIZE+g] = !word_reg[g];
      tree_one[GROUP_SIZE+g]  = word_reg[g];
    end
    for (g = GROUP_SIZE - 1; g >= 1; g = g - 1) begin
      tree_none[g] = tree_none[2*g] && tree_none[2*g+1];
      tree_one[g] = (tree_one[2*g] && tree_none[2*g+1]) || (tree_none[2*g] && tree_one[2*g+1]);
      tree_two[g] = (tree_two[2*g] && tree_none[2*g+1]) || (tree_one[2*g] && tree_one[2*g+1]) ||
          (tree_none[2*g] && tree_two[2*g+1]);
    end
  end

  assign word_double = tree_two[1];

  generate
    if (GROUPS > 1) begin : g_set_groups
      assign emit_set = {word_group_reg, first_offset};
    end else begin : g_set_single
      assign emit_set = first_offset;
    end
  endgenerate

  // The directory initialization flag is registered here, because it fans
  // out across the die. Visits start one cycle after initialization ends.
  reg init_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_hold_reg <= 1'b1;
    end else begin
      init_hold_reg <= init_active;
    end
  end

  // A spare register behind the candidate takes a set that the pipeline has
  // not yet accepted, so the word and group search advance on registers alone
  // and the pipeline's late slot decision only moves sets between the two.
  // The candidate stays until its visit leaves D3 without a cancel, and a
  // cancelled visit is offered again. One visit is in flight at a time.
  reg  flight_reg;
  wire visit_passed = scr_done_valid && !scr_done_cancel;

  assign take = cand_valid_reg && !flight_reg && scr_ready && !init_hold_reg;
  assign cand_free = !cand_valid_reg || visit_passed;
  assign emit = word_any_reg && !spare_valid_reg;
  assign load_word = !search_done_reg && (!word_any_reg || (emit && word_single_reg));

  // ==========================================================================
  // Slot rate and pass end
  // ==========================================================================
  reg  [GAP_W-1:0] gap_reg;
  wire [GAP_W-1:0] gap_step;
  reg              parity_reg;
  wire [GAP_W-1:0] period;
  wire [GAP_W-1:0] period_held;
  wire [GAP_W-1:0] urgent_gap_free;
  wire [GAP_W-1:0] urgent_gap_held;
  wire             offer_next;
  reg              urgent_free_reg;
  reg              urgent_held_reg;
  wire             pass_end;

  assign period = (scrub_period_next == 6'd0) ? PERIOD_ZERO : {1'b0, scrub_period_next};
  assign period_held = (period > PERIOD_HELD) ? PERIOD_HELD : period;
  assign urgent_gap_free = (period > URGENT_LEAD) ? period - URGENT_LEAD : {GAP_W{1'b0}};
  assign urgent_gap_held = (period_held > URGENT_LEAD) ? period_held - URGENT_LEAD : {GAP_W{1'b0}};
  assign gap_step = (gap_reg != GAP_MAX) ? gap_reg + 1'b1 : gap_reg;

  // The urgency of the next cycle is registered for both states of the hold
  // flag, and the flag picks one, because the pipeline uses it last in D0. A
  // taken visit is in flight and never urgent. The period comes in as the
  // register's next value, so a SCRUB_PERIOD write counts from its own cycle.
  assign offer_next = !take && !init_active && (cand_free ? (spare_valid_reg || emit) :
      cand_valid_reg) && !(flight_reg && !scr_done_valid);

  assign pass_end = search_done_reg && !word_any_reg && !cand_valid_reg && !spare_valid_reg &&
      !flight_reg;

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      summary_reg     <= {GROUPS{1'b0}};
      group_mask_reg  <= {GROUPS{1'b1}};
      search_done_reg <= 1'b0;
      word_reg        <= {GROUP_SIZE{1'b0}};
      word_group_reg  <= {GROUP_W{1'b0}};
      cand_valid_reg  <= 1'b0;
      cand_set_reg    <= {SET_W{1'b0}};
      spare_valid_reg <= 1'b0;
      flight_reg      <= 1'b0;
      gap_reg         <= GAP_MAX;
      parity_reg      <= 1'b0;
      word_any_reg    <= 1'b0;
      word_single_reg <= 1'b0;
      urgent_free_reg <= 1'b0;
      urgent_held_reg <= 1'b0;
    end else begin
      summary_reg <= summary_next;

      if (pass_end) begin
        group_mask_reg  <= {GROUPS{1'b1}};
        search_done_reg <= 1'b0;
        parity_reg      <= !parity_reg;
      end else if (load_word) begin
        group_mask_reg  <= group_below[GROUPS-1:0];
        search_done_reg <= !group_found || last_group;
      end

      if (load_word) begin
        word_reg        <= found_word;
        word_group_reg  <= found_group;
        word_any_reg    <= found_any;
        word_single_reg <= found_single;
      end else if (emit) begin
        word_reg        <= word_rest;
        word_any_reg    <= !word_single_reg;
        word_single_reg <= word_double;
      end

      if (cand_free) begin
        if (spare_valid_reg || emit) begin
          cand_valid_reg <= 1'b1;
          cand_set_reg   <= spare_valid_reg ? spare_set_reg : emit_set;
        end else begin
          cand_valid_reg <= 1'b0;
        end
        spare_valid_reg <= 1'b0;
      end else if (emit) begin
        spare_valid_reg <= 1'b1;
      end

      if (take) begin
        flight_reg <= 1'b1;
      end else if (scr_done_valid) begin
        flight_reg <= 1'b0;
      end

      if (take) begin
        gap_reg <= 7'd1;
      end else begin
        gap_reg <= gap_step;
      end

      urgent_free_reg <= offer_next && (gap_step >= urgent_gap_free);
      urgent_held_reg <= offer_next && (gap_step >= urgent_gap_held);
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      spare_set_reg <= emit_set;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign scr_valid      = cand_valid_reg && !flight_reg && !init_hold_reg;
  assign scr_urgent     = tx_held ? urgent_held_reg : urgent_free_reg;
  assign scr_set        = cand_set_reg;
  assign scrub_pass_end = pass_end;
  assign scrub_parity   = parity_reg;

endmodule
