// ============================================================================
// bhn_dir_pipe.v : four-stage directory lookup pipeline
// ============================================================================
`include "bhn_defs.vh"

module bhn_dir_pipe #(
    parameter NUM_CORES   = 64,
    parameter SETS        = 2048,
    parameter WAYS        = 16,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8,
    parameter ACK_ENTRIES = 16,
    parameter EVQ_ENTRIES = 4,
    parameter DIR_BANKS   = 8
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Initialization
    // ------------------------------------------------------------------------
    input wire        init_active,
    input wire [15:0] init_row,

    // ------------------------------------------------------------------------
    // Evict requests and completions
    // ------------------------------------------------------------------------
    input  wire                         evq_in_valid,
    output wire                         evq_in_ready,
    input  wire [$clog2(NUM_CORES)-1:0] evq_in_src,
    input  wire [       `BHN_TAG_W-1:0] evq_in_tag,
    input  wire [      `BHN_ADDR_W-1:0] evq_in_addr,
    output wire                         rsp_evq_valid,
    input  wire                         rsp_evq_ready,
    output wire [       `BHN_RSP_W-1:0] rsp_evq_flit,

    // ------------------------------------------------------------------------
    // Tracker issue
    // ------------------------------------------------------------------------
    input  wire                                               iss_valid,
    output wire                                               iss_ready,
    input  wire [                       $clog2(TRACKERS)-1:0] iss_id,
    input  wire [                              `BHN_RC_W-1:0] iss_class,
    input  wire [                      $clog2(NUM_CORES)-1:0] iss_src,
    input  wire [                            `BHN_ADDR_W-1:0] iss_addr,
    output wire [                                        2:0] blk_set_valid,
    output wire [                         3*$clog2(SETS)-1:0] blk_set,
    output wire                                               blk_bank_valid,
    output wire [(DIR_BANKS > 1 ? $clog2(DIR_BANKS) : 1)-1:0] blk_bank,

    // ------------------------------------------------------------------------
    // D3 result
    // ------------------------------------------------------------------------
    output wire                         d3_valid,
    output wire [ $clog2(TRACKERS)-1:0] d3_id,
    output wire                         d3_replay,
    output wire                         d3_fail,
    output wire [     $clog2(WAYS)-1:0] d3_way,
    output wire [    `BHN_SNP_OP_W-1:0] d3_snp_op,
    output wire                         d3_snp_valid,
    output wire [        NUM_CORES-1:0] d3_snp_tgt,
    output wire [$clog2(NUM_CORES)-1:0] d3_owner,
    output wire                         d3_need_wbl,
    output wire                         d3_data_mem,
    output wire                         d3_data_none,
    output wire [     `BHN_STATE_W-1:0] d3_grant,
    output wire [    `BHN_STATUS_W-1:0] d3_status,
    output wire                         d3_wb_accept,
    output wire                         d3_need_ack,
    output wire                         d3_lock,

    // ------------------------------------------------------------------------
    // Speculation and policy
    // ------------------------------------------------------------------------
    input wire [NUM_CORES*4-1:0] live_map,
    // Policy applies to transactional conflicts only
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                   older_wins,
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------------
    // Locked ways
    // ------------------------------------------------------------------------
    input wire [                TRACKERS-1:0] lock_valid,
    input wire [   TRACKERS*$clog2(SETS)-1:0] lock_set,
    input wire [   TRACKERS*$clog2(WAYS)-1:0] lock_way,
    input wire [             ACK_ENTRIES-1:0] alock_valid,
    input wire [ACK_ENTRIES*$clog2(SETS)-1:0] alock_set,
    input wire [ACK_ENTRIES*$clog2(WAYS)-1:0] alock_way,

    // ------------------------------------------------------------------------
    // Eviction buffer
    // ------------------------------------------------------------------------
    output wire                             evb_ins_valid,
    output wire [          `BHN_LINE_W-1:0] evb_ins_line,
    output wire [            NUM_CORES-1:0] evb_ins_tgt,
    output wire                             evb_ins_owner_e,
    input  wire [$clog2(EVB_ENTRIES+1)-1:0] evb_free_count,

    // ------------------------------------------------------------------------
    // Speculative set map and counters
    // ------------------------------------------------------------------------
    output wire [SETS-1:0] spec_set_map,
    output wire            cnt_lookup,
    output wire            cnt_evict
);

  // ==========================================================================
  // Geometry and entry format
  // ==========================================================================
  localparam CORE_W = $clog2(NUM_CORES);
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam TRK_W = $clog2(TRACKERS);
  localparam BANK_SH = $clog2(DIR_BANKS);
  localparam BANK_W = (DIR_BANKS > 1) ? BANK_SH : 1;
  localparam ROWS = SETS / DIR_BANKS;
  localparam ROW_W = $clog2(ROWS);
  localparam TAG_LSB = 9 + SET_W;
  localparam TAG_W = `BHN_ADDR_W - TAG_LSB;
  localparam ENTRY_W = (SHARER_FMT == 0) ? 35 + TAG_W : 4 + TAG_W + NUM_CORES + 2 * (CORE_W + 3);
  localparam SLOT_W = (ENTRY_W > 64) ? ENTRY_W : 64;
  localparam ROW_BITS = WAYS * SLOT_W;
  localparam CNT_W = $clog2(NUM_CORES + 1);
  localparam EVB_CNT_W = $clog2(EVB_ENTRIES + 1);
  localparam MACRO_ROWS = (ROWS * ROW_BITS > 4096) ? 1 : 0;
  localparam [31:0] BANK_MASK_WORD = DIR_BANKS - 1;
  localparam [SET_W-1:0] BANK_MASK = BANK_MASK_WORD[SET_W-1:0];
  localparam [31:0] ROWS_WORD = ROWS;

  localparam [2:0] ENC_KEEP = 3'd0;
  localparam [2:0] ENC_OWNER = 3'd1;
  localparam [2:0] ENC_ADD = 3'd2;
  localparam [2:0] ENC_REMOVE = 3'd3;
  localparam [2:0] ENC_CLEAR = 3'd4;

  // Macro-backed arrays hold one entry in a 64-bit way slot, so a build whose
  // entry is wider than that does not elaborate.
  generate
    if ((MACRO_ROWS != 0) && (ENTRY_W > 64)) begin : g_entry_too_wide
      bhn_dir_entry_exceeds_64_bits u_entry_width_check ();
    end
  endgenerate

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  reg                      d1_valid_reg;
  reg                      d1_evict_reg;
  reg  [  `BHN_ADDR_W-1:0] d1_addr_reg;
  reg  [       CORE_W-1:0] d1_src_reg;
  reg  [    `BHN_RC_W-1:0] d1_class_reg;
  reg  [        TRK_W-1:0] d1_id_reg;
  reg  [   `BHN_TAG_W-1:0] d1_rqtag_reg;

  reg                      d2_valid_reg;
  reg                      d2_evict_reg;
  reg  [  `BHN_ADDR_W-1:0] d2_addr_reg;
  reg  [       CORE_W-1:0] d2_src_reg;
  reg  [    `BHN_RC_W-1:0] d2_class_reg;
  reg  [        TRK_W-1:0] d2_id_reg;
  reg  [   `BHN_TAG_W-1:0] d2_rqtag_reg;
  reg  [     ROW_BITS-1:0] d2_row_reg;
  reg  [         WAYS-1:0] d2_hit_reg;
  reg  [         WAYS-1:0] d2_way_valid_reg;
  reg  [         WAYS-1:0] d2_locked_reg;
  reg  [         WAYS-1:0] d2_live_spec_reg;
  reg  [         WAYS-1:0] d2_has_spec_reg;
  reg  [    WAYS*WAYS-1:0] d2_count_gt_reg;
  reg  [       WAYS*3-1:0] d2_stale_ptr_reg;
  reg  [         WAYS-1:0] d2_stale_wr_reg;
  reg  [         WAYS-2:0] d2_plru_reg;

  reg                      d3_valid_reg;
  reg                      d3_evict_reg;
  reg  [  `BHN_ADDR_W-1:0] d3_addr_reg;
  reg  [       CORE_W-1:0] d3_src_reg;
  reg  [        TRK_W-1:0] d3_id_reg;
  reg  [   `BHN_TAG_W-1:0] d3_rqtag_reg;
  reg  [     ROW_BITS-1:0] d3_row_reg;
  reg                      d3_write_reg;
  reg                      d3_touch_reg;
  reg                      d3_insert_reg;
  reg  [         WAYS-1:0] d3_target_reg;
  reg  [        WAY_W-1:0] d3_way_reg;
  reg  [         WAYS-1:0] d3_victim_reg;
  reg  [       SLOT_W-1:0] d3_entry_reg;
  reg  [              2:0] d3_op_reg;
  reg  [              2:0] d3_stale_ptr_reg;
  reg                      d3_stale_wr_reg;
  reg  [         WAYS-1:0] d3_other_spec_reg;
  reg                      d3_replay_reg;
  reg                      d3_fail_reg;
  reg                      d3_snp_valid_reg;
  reg  [`BHN_SNP_OP_W-1:0] d3_snp_op_reg;
  reg  [    NUM_CORES-1:0] d3_snp_tgt_reg;
  reg  [       CORE_W-1:0] d3_owner_reg;
  reg                      d3_need_wbl_reg;
  reg                      d3_data_mem_reg;
  reg                      d3_data_none_reg;
  reg  [ `BHN_STATE_W-1:0] d3_grant_reg;
  reg  [`BHN_STATUS_W-1:0] d3_status_reg;
  reg                      d3_wb_accept_reg;
  reg                      d3_need_ack_reg;
  reg                      d3_lock_reg;

  reg                      d4_insert_reg;
  reg                      turn_evict_reg;

  wire [        SET_W-1:0] d1_set = d1_addr_reg[9+:SET_W];
  wire [        SET_W-1:0] d2_set = d2_addr_reg[9+:SET_W];
  wire [        SET_W-1:0] d3_set = d3_addr_reg[9+:SET_W];

  // ==========================================================================
  // D0: source choice and array read
  // ==========================================================================
  wire                     evq_head_valid;
  wire [       CORE_W-1:0] evq_head_src;
  wire [   `BHN_TAG_W-1:0] evq_head_tag;
  wire [  `BHN_ADDR_W-1:0] evq_head_addr;
  wire                     evq_done_valid;

  wire [        SET_W-1:0] iss_set = iss_addr[9+:SET_W];
  wire [        SET_W-1:0] evq_set = evq_head_addr[9+:SET_W];

  wire                     iss_blocked;
  wire                     evq_blocked;

  assign iss_blocked = (d1_valid_reg && (d1_set == iss_set))
      || (d2_valid_reg && (d2_set == iss_set)) || (d3_valid_reg && (d3_set == iss_set))
      || (d3_write_reg && (((d3_set ^ iss_set) & BANK_MASK) == {SET_W{1'b0}}));
  assign evq_blocked = (d1_valid_reg && (d1_set == evq_set))
      || (d2_valid_reg && (d2_set == evq_set)) || (d3_valid_reg && (d3_set == evq_set))
      || (d3_write_reg && (((d3_set ^ evq_set) & BANK_MASK) == {SET_W{1'b0}}));

  // Evict queue and tracker alternate when both want the slot
  wire want_evict = !init_active && evq_head_valid && !evq_blocked;
  wire want_tracker = !init_active && iss_valid && !iss_blocked;
  wire take_evict = want_evict && (!want_tracker || turn_evict_reg);
  wire take_tracker = want_tracker && !take_evict;

  assign iss_ready = !init_active && !iss_blocked && !(want_evict && turn_evict_reg);

  wire                   d0_valid = take_evict || take_tracker;
  wire [`BHN_ADDR_W-1:0] d0_addr = take_evict ? evq_head_addr : iss_addr;
  wire [      SET_W-1:0] d0_set = d0_addr[9+:SET_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_evict_reg <= 1'b0;
    end else if (take_evict) begin
      turn_evict_reg <= 1'b0;
    end else if (take_tracker) begin
      turn_evict_reg <= 1'b1;
    end
  end

  // Evict queue
  bhn_evict_queue #(
      .NUM_CORES  (NUM_CORES),
      .EVQ_ENTRIES(EVQ_ENTRIES)
  ) u_evict_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (evq_in_valid),
      .in_ready  (evq_in_ready),
      .in_src    (evq_in_src),
      .in_tag    (evq_in_tag),
      .in_addr   (evq_in_addr),
      .head_valid(evq_head_valid),
      .head_src  (evq_head_src),
      .head_tag  (evq_head_tag),
      .head_addr (evq_head_addr),
      .head_take (take_evict),
      .done_valid(evq_done_valid),
      .done_src  (d3_src_reg),
      .done_tag  (d3_rqtag_reg),
      .done_addr (d3_addr_reg),
      .rsp_valid (rsp_evq_valid),
      .rsp_ready (rsp_evq_ready),
      .rsp_flit  (rsp_evq_flit)
  );

  // Directory banks
  wire [ROW_BITS-1:0] bank_rdata                                                  [0:DIR_BANKS-1];
  wire [ROW_BITS-1:0] d3_row_new;
  wire                init_write = init_active && ({16'd0, init_row} < ROWS_WORD);
  wire [   ROW_W-1:0] d0_row = d0_set[SET_W-1:BANK_SH];
  wire [   ROW_W-1:0] d3_row = d3_set[SET_W-1:BANK_SH];

  genvar bank;
  generate
    for (bank = 0; bank < DIR_BANKS; bank = bank + 1) begin : g_bank
      wire bank_read = d0_valid && ((d0_set & BANK_MASK) == bank);
      wire bank_write = d3_write_reg && ((d3_set & BANK_MASK) == bank);

      bhn_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(ROW_BITS)
      ) u_ram (
          .clk  (clk),
          .ce   (init_active ? init_write : (bank_read || bank_write)),
          .we   (init_active || bank_write),
          .addr (init_active ? init_row[ROW_W-1:0] : (bank_write ? d3_row : d0_row)),
          .wdata(init_active ? {ROW_BITS{1'b0}} : d3_row_new),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // PLRU bits
  wire [WAYS-2:0] plru_bits;

  bhn_plru #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_plru (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_active(init_active),
      .init_row   (init_row),
      .rd_en      (d0_valid),
      .rd_set     (d0_set),
      .rd_bits    (plru_bits),
      .touch_en   (d3_touch_reg),
      .touch_set  (d3_set),
      .touch_way  (d3_way_reg)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_reg <= 1'b0;
      d1_evict_reg <= 1'b0;
    end else begin
      d1_valid_reg <= d0_valid;
      d1_evict_reg <= take_evict;
    end
  end

  always @(posedge clk) begin
    d1_addr_reg  <= d0_addr;
    d1_src_reg   <= take_evict ? evq_head_src : iss_src;
    d1_class_reg <= iss_class;
    d1_id_reg    <= iss_id;
    d1_rqtag_reg <= evq_head_tag;
  end

  // ==========================================================================
  // D1: tag compare, per-way decode, locked ways
  // ==========================================================================
  wire [ROW_BITS-1:0] d1_row;

  generate
    if (DIR_BANKS > 1) begin : g_bank_select
      assign d1_row = bank_rdata[d1_set[BANK_SH-1:0]];
    end else begin : g_one_bank
      assign d1_row = bank_rdata[0];
    end
  endgenerate
  wire [     TAG_W-1:0] d1_tag = d1_addr_reg[TAG_LSB+:TAG_W];
  wire [      WAYS-1:0] d1_hit;
  wire [      WAYS-1:0] d1_way_valid;
  wire [      WAYS-1:0] d1_live_spec;
  wire [      WAYS-1:0] d1_has_spec;
  wire [WAYS*CNT_W-1:0] d1_count;
  wire [    WAYS*3-1:0] d1_stale_ptr;
  wire [      WAYS-1:0] d1_stale_wr;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [`BHN_STATE_W-1:0] state;
      wire [       TAG_W-1:0] tag;
      // Holder vector and owner are decoded again for the selected way only.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [   NUM_CORES-1:0] holders;
      wire [      CORE_W-1:0] owner;
      /* verilator lint_on UNUSEDSIGNAL */

      bhn_sharer_dec #(
          .NUM_CORES (NUM_CORES),
          .SHARER_FMT(SHARER_FMT),
          .TAG_W     (TAG_W),
          .SLOT_W    (SLOT_W)
      ) u_dec (
          .entry    (d1_row[way*SLOT_W+:SLOT_W]),
          .live_map (live_map),
          .state    (state),
          .tag      (tag),
          .holders  (holders),
          .owner    (owner),
          .count    (d1_count[way*CNT_W+:CNT_W]),
          .has_spec (d1_has_spec[way]),
          .live_spec(d1_live_spec[way]),
          .stale_ptr(d1_stale_ptr[way*3+:3]),
          .stale_wr (d1_stale_wr[way])
      );

      assign d1_way_valid[way] = (state != `BHN_DS_I);
      assign d1_hit[way]       = (state != `BHN_DS_I) && (tag == d1_tag);
    end
  endgenerate

  // Sharer count compare matrix
  // The victim choice needs every pairwise compare, so it is made here and
  // D2 only masks it with the candidate pool.
  reg     [WAYS*WAYS-1:0] d1_count_gt;
  integer                 more_way;
  integer                 less_way;
  always @(*) begin
    d1_count_gt = {(WAYS * WAYS) {1'b0}};
    for (more_way = 0; more_way < WAYS; more_way = more_way + 1) begin
      for (less_way = 0; less_way < WAYS; less_way = less_way + 1) begin
        d1_count_gt[more_way*WAYS+less_way] = (more_way != less_way)
            && (d1_count[more_way*CNT_W+:CNT_W] > d1_count[less_way*CNT_W+:CNT_W]);
      end
    end
  end

  reg     [WAYS-1:0] d1_locked;
  integer            entry;
  always @(*) begin
    d1_locked = {WAYS{1'b0}};
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      if (lock_valid[entry] && (lock_set[entry*SET_W+:SET_W] == d1_set)) begin
        d1_locked[lock_way[entry*WAY_W+:WAY_W]] = 1'b1;
      end
    end
    for (entry = 0; entry < ACK_ENTRIES; entry = entry + 1) begin
      if (alock_valid[entry] && (alock_set[entry*SET_W+:SET_W] == d1_set)) begin
        d1_locked[alock_way[entry*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      d2_valid_reg <= 1'b0;
      d2_evict_reg <= 1'b0;
    end else begin
      d2_valid_reg <= d1_valid_reg;
      d2_evict_reg <= d1_evict_reg;
    end
  end

  always @(posedge clk) begin
    d2_addr_reg      <= d1_addr_reg;
    d2_src_reg       <= d1_src_reg;
    d2_class_reg     <= d1_class_reg;
    d2_id_reg        <= d1_id_reg;
    d2_rqtag_reg     <= d1_rqtag_reg;
    d2_row_reg       <= d1_row;
    d2_hit_reg       <= d1_hit;
    d2_way_valid_reg <= d1_way_valid;
    d2_locked_reg    <= d1_locked;
    d2_live_spec_reg <= d1_live_spec;
    d2_has_spec_reg  <= d1_has_spec;
    d2_count_gt_reg  <= d1_count_gt;
    d2_stale_ptr_reg <= d1_stale_ptr;
    d2_stale_wr_reg  <= d1_stale_wr;
    d2_plru_reg      <= plru_bits;
  end

  // ==========================================================================
  // D2: hit select, victim choice, directory decision
  // ==========================================================================
  reg     [SLOT_W-1:0] hit_entry;
  reg     [ WAY_W-1:0] hit_way;
  reg     [       2:0] hit_stale_ptr;
  reg                  hit_stale_wr;
  integer              i;

  always @(*) begin
    hit_entry     = {SLOT_W{1'b0}};
    hit_way       = {WAY_W{1'b0}};
    hit_stale_ptr = 3'b000;
    hit_stale_wr  = 1'b0;
    for (i = 0; i < WAYS; i = i + 1) begin
      if (d2_hit_reg[i]) begin
        hit_entry     = hit_entry | d2_row_reg[i*SLOT_W+:SLOT_W];
        hit_way       = hit_way | i[WAY_W-1:0];
        hit_stale_ptr = hit_stale_ptr | d2_stale_ptr_reg[i*3+:3];
        hit_stale_wr  = hit_stale_wr | d2_stale_wr_reg[i];
      end
    end
  end

  wire                    hit_any = (d2_hit_reg != {WAYS{1'b0}});
  wire [`BHN_STATE_W-1:0] hit_state;
  wire [   NUM_CORES-1:0] hit_holders;
  wire [      CORE_W-1:0] hit_owner;

  // Only the holders of the selected way are used here. Its speculation
  // flags come from D1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       TAG_W-1:0] hit_tag;
  wire [       CNT_W-1:0] hit_count;
  wire                    hit_has_spec;
  wire                    hit_live_spec;
  wire [             2:0] hit_dec_stale_ptr;
  wire                    hit_dec_stale_wr;
  /* verilator lint_on UNUSEDSIGNAL */

  bhn_sharer_dec #(
      .NUM_CORES (NUM_CORES),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_hit_dec (
      .entry    (hit_entry),
      .live_map (live_map),
      .state    (hit_state),
      .tag      (hit_tag),
      .holders  (hit_holders),
      .owner    (hit_owner),
      .count    (hit_count),
      .has_spec (hit_has_spec),
      .live_spec(hit_live_spec),
      .stale_ptr(hit_dec_stale_ptr),
      .stale_wr (hit_dec_stale_wr)
  );

  wire [NUM_CORES-1:0] requester_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << d2_src_reg;
  wire                 names_requester = hit_any && hit_holders[d2_src_reg];

  // A coarse vector names a whole group, so it cannot tell whether the
  // requester of an Upgrade still holds its copy. Such an Upgrade fails and the
  // core reads the line again.
  wire                 hit_coarse = (SHARER_FMT == 0) && hit_any && hit_entry[2+TAG_W];
  wire [NUM_CORES-1:0] others = hit_holders & ~requester_bit;
  wire                 any_others = (others != {NUM_CORES{1'b0}});
  wire                 hit_e = hit_any && (hit_state == `BHN_DS_E);

  // Victim
  wire                 victim_found;
  wire [     WAYS-1:0] victim;
  wire [    WAY_W-1:0] victim_way;
  wire                 victim_valid;

  bhn_dir_victim #(
      .WAYS(WAYS)
  ) u_victim (
      .way_valid   (d2_way_valid_reg),
      .locked      (d2_locked_reg),
      .live_spec   (d2_live_spec_reg),
      .count_gt    (d2_count_gt_reg),
      .plru        (d2_plru_reg),
      .found       (victim_found),
      .victim      (victim),
      .victim_way  (victim_way),
      .victim_valid(victim_valid)
  );

  // Insertions of the last two cycles may not be in the free count yet.
  wire [EVB_CNT_W-1:0] evb_in_flight;

  assign evb_in_flight = {{(EVB_CNT_W - 1) {1'b0}}, d3_insert_reg}
      + {{(EVB_CNT_W - 1) {1'b0}}, d4_insert_reg};
  wire                     evb_room = (evb_free_count > evb_in_flight);

  // Decision
  reg  [              2:0] op;
  reg                      write;
  reg                      touch;
  reg                      allocate;
  reg                      replay;
  reg                      fail;
  reg                      snp_valid;
  reg  [`BHN_SNP_OP_W-1:0] snp_op;
  reg  [    NUM_CORES-1:0] snp_tgt;
  reg                      need_wbl;
  reg                      data_mem;
  reg                      data_none;
  reg  [ `BHN_STATE_W-1:0] grant;
  reg  [`BHN_STATUS_W-1:0] status;
  reg                      wb_accept;
  reg                      need_ack;
  reg                      lock;

  always @(*) begin
    op        = ENC_KEEP;
    write     = 1'b0;
    touch     = 1'b0;
    allocate  = 1'b0;
    replay    = 1'b0;
    fail      = 1'b0;
    snp_valid = 1'b0;
    snp_op    = `BHN_SNP_INV;
    snp_tgt   = {NUM_CORES{1'b0}};
    need_wbl  = 1'b0;
    data_mem  = 1'b0;
    data_none = 1'b0;
    grant     = `BHN_CS_I;
    status    = `BHN_ST_OK;
    wb_accept = 1'b0;
    need_ack  = 1'b0;
    lock      = 1'b0;

    if (d2_evict_reg) begin

      // Evict removes the requester, hit or miss
      if (names_requester) begin
        op    = ENC_REMOVE;
        write = 1'b1;
      end

    end else begin
      case (d2_class_reg)

        // --------------------------------------------------------------------
        // Reads
        // --------------------------------------------------------------------
        `BHN_RC_READ_SHARED, `BHN_RC_READ_UNIQUE: begin
          write    = 1'b1;
          touch    = 1'b1;
          need_ack = 1'b1;
          lock     = 1'b1;
          if (!hit_any) begin
            allocate = 1'b1;
            op       = ENC_OWNER;
            data_mem = 1'b1;
            grant    = `BHN_CS_E;
            replay   = !victim_found || (victim_valid && !evb_room);
          end else if (hit_e && !names_requester) begin
            snp_valid = 1'b1;
            snp_tgt   = hit_holders;
            need_wbl  = 1'b1;
            if (d2_class_reg == `BHN_RC_READ_SHARED) begin
              snp_op = `BHN_SNP_FWD_SHARED;
              op     = ENC_ADD;
              grant  = `BHN_CS_S;
            end else begin
              snp_op = `BHN_SNP_FWD_UNIQUE;
              op     = ENC_OWNER;
              grant  = `BHN_CS_E;
            end
          end else if (!any_others) begin
            op       = ENC_OWNER;
            data_mem = 1'b1;
            grant    = `BHN_CS_E;
          end else if (d2_class_reg == `BHN_RC_READ_SHARED) begin
            op       = ENC_ADD;
            data_mem = 1'b1;
            grant    = `BHN_CS_S;
          end else begin
            op        = ENC_OWNER;
            data_mem  = 1'b1;
            grant     = `BHN_CS_E;
            snp_valid = 1'b1;
            snp_tgt   = others;
          end
        end

        // --------------------------------------------------------------------
        // Upgrade
        // --------------------------------------------------------------------
        `BHN_RC_UPGRADE: begin
          data_none = 1'b1;
          if (names_requester && !hit_coarse) begin
            op        = ENC_OWNER;
            write     = 1'b1;
            touch     = 1'b1;
            grant     = `BHN_CS_E;
            need_ack  = 1'b1;
            lock      = 1'b1;
            snp_valid = any_others;
            snp_tgt   = others;
          end else begin
            status = `BHN_ST_FAIL;
          end
        end

        // --------------------------------------------------------------------
        // Write-backs
        // --------------------------------------------------------------------
        `BHN_RC_WRITE_BACK: begin
          data_none = 1'b1;
          if (hit_e && names_requester) begin
            op        = ENC_CLEAR;
            write     = 1'b1;
            wb_accept = 1'b1;
          end else if (names_requester) begin
            op    = ENC_REMOVE;
            write = 1'b1;
          end
        end

        `BHN_RC_WRITE_CLEAN: begin
          data_none = 1'b1;
          if (hit_e && names_requester) begin
            wb_accept = 1'b1;
            lock      = 1'b1;
          end
        end

        // A class this pipeline does not decide fails without a change
        default: begin
          fail      = 1'b1;
          status    = `BHN_ST_FAIL;
          data_none = 1'b1;
        end
      endcase
    end

    if (replay) begin
      write = 1'b0;
      touch = 1'b0;
      lock  = 1'b0;
    end
  end

  wire [WAYS-1:0] target = allocate ? victim : d2_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d3_valid_reg  <= 1'b0;
      d3_evict_reg  <= 1'b0;
      d3_write_reg  <= 1'b0;
      d3_touch_reg  <= 1'b0;
      d3_insert_reg <= 1'b0;
      d4_insert_reg <= 1'b0;
    end else begin
      d3_valid_reg  <= d2_valid_reg;
      d3_evict_reg  <= d2_evict_reg;
      d3_write_reg  <= d2_valid_reg && write;
      d3_touch_reg  <= d2_valid_reg && touch;
      d3_insert_reg <= d2_valid_reg && allocate && !replay && victim_valid;
      d4_insert_reg <= d3_insert_reg;
    end
  end

  always @(posedge clk) begin
    d3_addr_reg       <= d2_addr_reg;
    d3_src_reg        <= d2_src_reg;
    d3_id_reg         <= d2_id_reg;
    d3_rqtag_reg      <= d2_rqtag_reg;
    d3_row_reg        <= d2_row_reg;
    d3_target_reg     <= target;
    d3_way_reg        <= allocate ? victim_way : hit_way;
    d3_victim_reg     <= victim;
    d3_entry_reg      <= hit_entry;
    d3_op_reg         <= op;
    d3_stale_ptr_reg  <= hit_stale_ptr;
    d3_stale_wr_reg   <= hit_stale_wr;
    d3_other_spec_reg <= d2_has_spec_reg & ~target;
    d3_replay_reg     <= replay;
    d3_fail_reg       <= fail;
    d3_snp_valid_reg  <= snp_valid;
    d3_snp_op_reg     <= snp_op;
    d3_snp_tgt_reg    <= snp_tgt;
    d3_owner_reg      <= hit_owner;
    d3_need_wbl_reg   <= need_wbl;
    d3_data_mem_reg   <= data_mem;
    d3_data_none_reg  <= data_none;
    d3_grant_reg      <= grant;
    d3_status_reg     <= status;
    d3_wb_accept_reg  <= wb_accept;
    d3_need_ack_reg   <= need_ack;
    d3_lock_reg       <= lock;
  end

  // ==========================================================================
  // D3: encode, write, results
  // ==========================================================================
  wire [SLOT_W-1:0] new_entry;
  wire              new_has_spec;

  // Only transactional requests register speculation, and this pipeline
  // decides none of them, so the set inputs are held low.
  bhn_sharer_enc #(
      .NUM_CORES (NUM_CORES),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_enc (
      .entry_in   (d3_entry_reg),
      .op         (d3_op_reg),
      .core       (d3_src_reg),
      .tag_in     (d3_addr_reg[TAG_LSB+:TAG_W]),
      .stale_ptr  (d3_stale_ptr_reg),
      .stale_wr   (d3_stale_wr_reg),
      .spec_rd_set(1'b0),
      .spec_wr_set(1'b0),
      .spec_epoch (2'b00),
      .entry_out  (new_entry),
      .has_spec   (new_has_spec)
  );

  genvar slot;
  generate
    for (slot = 0; slot < WAYS; slot = slot + 1) begin : g_slot
      assign d3_row_new[slot*SLOT_W+:SLOT_W] = d3_target_reg[slot] ? new_entry
          : d3_row_reg[slot*SLOT_W+:SLOT_W];
    end
  endgenerate

  // Victim entry to the eviction buffer
  reg [SLOT_W-1:0] victim_entry;
  always @(*) begin
    victim_entry = {SLOT_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      if (d3_victim_reg[i]) begin
        victim_entry = victim_entry | d3_row_reg[i*SLOT_W+:SLOT_W];
      end
    end
  end

  wire [`BHN_STATE_W-1:0] victim_state;
  wire [       TAG_W-1:0] victim_tag;
  wire [   NUM_CORES-1:0] victim_holders;

  // The eviction buffer takes the victim's state, tag and holders only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      CORE_W-1:0] victim_owner;
  wire [       CNT_W-1:0] victim_count;
  wire                    victim_has_spec;
  wire                    victim_live_spec;
  wire [             2:0] victim_stale_ptr;
  wire                    victim_stale_wr;
  /* verilator lint_on UNUSEDSIGNAL */

  bhn_sharer_dec #(
      .NUM_CORES (NUM_CORES),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_victim_dec (
      .entry    (victim_entry),
      .live_map (live_map),
      .state    (victim_state),
      .tag      (victim_tag),
      .holders  (victim_holders),
      .owner    (victim_owner),
      .count    (victim_count),
      .has_spec (victim_has_spec),
      .live_spec(victim_live_spec),
      .stale_ptr(victim_stale_ptr),
      .stale_wr (victim_stale_wr)
  );

  assign evb_ins_valid   = d3_insert_reg;
  assign evb_ins_line    = {victim_tag, d3_set, d3_addr_reg[8:6]};
  assign evb_ins_tgt     = victim_holders;
  assign evb_ins_owner_e = (victim_state == `BHN_DS_E);

  // Speculative set map
  wire row_has_spec = new_has_spec || (d3_other_spec_reg != {WAYS{1'b0}});

  bhn_spec_set_map #(
      .SETS(SETS)
  ) u_spec_set_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark_valid (d3_write_reg && row_has_spec),
      .mark_set   (d3_set),
      .clear_valid(d3_write_reg && !row_has_spec),
      .clear_set  (d3_set),
      .map        (spec_set_map)
  );

  // Evict completion
  assign evq_done_valid = d3_valid_reg && d3_evict_reg;

  // Tracker result
  assign d3_valid       = d3_valid_reg && !d3_evict_reg;
  assign d3_id          = d3_id_reg;
  assign d3_replay      = d3_replay_reg;
  assign d3_fail        = d3_fail_reg;
  assign d3_way         = d3_way_reg;
  assign d3_snp_op      = d3_snp_op_reg;
  assign d3_snp_valid   = d3_snp_valid_reg;
  assign d3_snp_tgt     = d3_snp_tgt_reg;
  assign d3_owner       = d3_owner_reg;
  assign d3_need_wbl    = d3_need_wbl_reg;
  assign d3_data_mem    = d3_data_mem_reg;
  assign d3_data_none   = d3_data_none_reg;
  assign d3_grant       = d3_grant_reg;
  assign d3_status      = d3_status_reg;
  assign d3_wb_accept   = d3_wb_accept_reg;
  assign d3_need_ack    = d3_need_ack_reg;
  assign d3_lock        = d3_lock_reg;

  // Interlock view for the tracker
  assign blk_set_valid  = {d3_valid_reg, d2_valid_reg, d1_valid_reg};
  assign blk_set        = {d3_set, d2_set, d1_set};
  assign blk_bank_valid = d3_write_reg;
  assign blk_bank       = d3_set[BANK_W-1:0] & BANK_MASK[BANK_W-1:0];

  assign cnt_lookup     = d3_valid_reg;
  assign cnt_evict      = d3_insert_reg;

endmodule
