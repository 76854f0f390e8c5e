// ============================================================================
// bhn_snoop.v : snoop issue and response collection
// ============================================================================
`include "bhn_defs.vh"

module bhn_snoop #(
    parameter NUM_CORES   = 64,
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8,
    parameter WBB_LINES   = 16
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // ------------------------------------------------------------------------
    // Snoop commands from the trackers
    // ------------------------------------------------------------------------
    input  wire                               snp_cmd_valid,
    output wire                               snp_cmd_ready,
    input  wire [       $clog2(TRACKERS)-1:0] snp_cmd_id,
    input  wire [          `BHN_SNP_OP_W-1:0] snp_cmd_op,
    input  wire [              NUM_CORES-1:0] snp_cmd_tgt,
    input  wire [            `BHN_ADDR_W-1:0] snp_cmd_addr,
    input  wire [      $clog2(NUM_CORES)-1:0] snp_cmd_rq_node,
    input  wire [             `BHN_TAG_W-1:0] snp_cmd_rq_tag,
    input  wire                               snp_cmd_dirty_ok,
    output wire                               snp_done_valid,
    output wire [       $clog2(TRACKERS)-1:0] snp_done_id,
    output wire                               snp_done_fwd,
    output wire                               snp_done_dirty,
    // ------------------------------------------------------------------------
    // Snoop responses and data completion
    // ------------------------------------------------------------------------
    input  wire                               sresp_valid,
    input  wire [             `BHN_RSP_W-1:0] sresp_flit,
    input  wire                               dat_done_valid,
    input  wire [             `BHN_TAG_W-1:0] dat_done_tag,
    // ------------------------------------------------------------------------
    // SNP to egress
    // ------------------------------------------------------------------------
    output wire                               snp_snp_valid,
    input  wire                               snp_snp_ready,
    output wire [             `BHN_SNP_W-1:0] snp_snp_flit,
    // ------------------------------------------------------------------------
    // Eviction buffer
    // ------------------------------------------------------------------------
    input  wire                               evb_ins_valid,
    input  wire [            `BHN_LINE_W-1:0] evb_ins_line,
    input  wire [              NUM_CORES-1:0] evb_ins_tgt,
    input  wire                               evb_ins_owner_e,
    output wire [  $clog2(EVB_ENTRIES+1)-1:0] evb_free_count,
    output wire [            EVB_ENTRIES-1:0] evb_valid,
    output wire [EVB_ENTRIES*`BHN_LINE_W-1:0] evb_line,
    output wire                               evb_new_valid,
    output wire [    $clog2(EVB_ENTRIES)-1:0] evb_new_id,
    output wire [            `BHN_LINE_W-1:0] evb_new_line,
    output wire                               evb_end_valid,
    output wire [    $clog2(EVB_ENTRIES)-1:0] evb_end_id,
    output wire                               evb_wbl_req_valid,
    input  wire                               evb_wbl_req_ready,
    output wire [            `BHN_LINE_W-1:0] evb_wbl_req_line,
    input  wire [      $clog2(WBB_LINES)-1:0] evb_wbl_idx,
    output wire                               evb_wbl_rel_valid,
    output wire [      $clog2(WBB_LINES)-1:0] evb_wbl_rel_idx,
    output wire                               evb_steer_valid,
    output wire [             `BHN_TAG_W-1:0] evb_steer_tag,
    output wire [      $clog2(WBB_LINES)-1:0] evb_steer_wbl,
    // ------------------------------------------------------------------------
    // Error events
    // ------------------------------------------------------------------------
    output wire                               err_valid,
    output wire [                        3:0] err_code,
    output wire [                        5:0] err_node,
    output wire [                        1:0] err_chan,
    output wire [            `BHN_ADDR_W-1:0] err_addr
);

  localparam CORE_W = $clog2(NUM_CORES);
  localparam TRK_W = $clog2(TRACKERS);
  localparam EVB_W = $clog2(EVB_ENTRIES);
  localparam ENTRIES = TRACKERS + EVB_ENTRIES;
  localparam IDX_W = $clog2(ENTRIES);
  localparam CNT_W = $clog2(NUM_CORES + 1);
  localparam TAG_W = `BHN_TAG_W;
  localparam NODE_W = `BHN_NODE_W;
  localparam ADDR_W = `BHN_ADDR_W;
  localparam LINE_W = `BHN_LINE_W;
  localparam SNP_W = `BHN_SNP_W;
  localparam OFFSET_W = ADDR_W - LINE_W;
  localparam [TAG_W-1:0] EVB_TAG_BASE = 8'd128;
  localparam [31:0] TRK_WORD = TRACKERS;
  localparam [TAG_W-1:0] TRK_TAGS = TRK_WORD[TAG_W-1:0];
  localparam [IDX_W-1:0] EVB_FIRST = TRK_WORD[IDX_W-1:0];
  localparam [1:0] CHAN_RSP = 2'd1;

  // ==========================================================================
  // Eviction buffer
  // ==========================================================================
  wire                 evs_valid;
  wire                 evs_ready;
  wire [    EVB_W-1:0] evs_id;
  wire [NUM_CORES-1:0] evs_tgt;
  wire [   LINE_W-1:0] evs_line;
  wire [    CNT_W-1:0] evs_count;
  wire                 evs_dirty_ok;

  wire [    CNT_W-1:0] evb_ins_count;
  reg                  evs_done_valid_reg;
  reg  [    EVB_W-1:0] evs_done_id_reg;
  reg                  evs_done_dirty_reg;

  bhn_evict_buffer #(
      .NUM_CORES  (NUM_CORES),
      .EVB_ENTRIES(EVB_ENTRIES),
      .WBB_LINES  (WBB_LINES)
  ) u_evict_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .evb_ins_valid    (evb_ins_valid),
      .evb_ins_line     (evb_ins_line),
      .evb_ins_tgt      (evb_ins_tgt),
      .evb_ins_owner_e  (evb_ins_owner_e),
      .evb_ins_count    (evb_ins_count),
      .evb_free_count   (evb_free_count),
      .evb_valid        (evb_valid),
      .evb_line         (evb_line),
      .evb_new_valid    (evb_new_valid),
      .evb_new_id       (evb_new_id),
      .evb_new_line     (evb_new_line),
      .evb_end_valid    (evb_end_valid),
      .evb_end_id       (evb_end_id),
      .evb_wbl_req_valid(evb_wbl_req_valid),
      .evb_wbl_req_ready(evb_wbl_req_ready),
      .evb_wbl_req_line (evb_wbl_req_line),
      .evb_wbl_idx      (evb_wbl_idx),
      .evb_wbl_rel_valid(evb_wbl_rel_valid),
      .evb_wbl_rel_idx  (evb_wbl_rel_idx),
      .evb_steer_valid  (evb_steer_valid),
      .evb_steer_tag    (evb_steer_tag),
      .evb_steer_wbl    (evb_steer_wbl),
      .evs_valid        (evs_valid),
      .evs_ready        (evs_ready),
      .evs_id           (evs_id),
      .evs_tgt          (evs_tgt),
      .evs_line         (evs_line),
      .evs_count        (evs_count),
      .evs_dirty_ok     (evs_dirty_ok),
      .evs_done_valid   (evs_done_valid_reg),
      .evs_done_id      (evs_done_id_reg),
      .evs_done_dirty   (evs_done_dirty_reg)
  );

  // ==========================================================================
  // Command stage
  // ==========================================================================
  reg                         cmd_valid_reg;
  reg     [        TRK_W-1:0] cmd_id_reg;
  reg     [`BHN_SNP_OP_W-1:0] cmd_op_reg;
  reg     [    NUM_CORES-1:0] cmd_tgt_reg;
  reg     [       ADDR_W-1:0] cmd_addr_reg;
  reg     [       CORE_W-1:0] cmd_rq_node_reg;
  reg     [        TAG_W-1:0] cmd_rq_tag_reg;
  reg                         cmd_dirty_ok_reg;
  reg                         cmd_any_reg;
  reg     [      ENTRIES-1:0] cmd_entry_reg;
  reg                         evb_turn_reg;
  (* keep *)
  reg                         evb_turn_owed_reg;
  wire                        snp_fifo_ready;
  wire                        launch_cmd;
  wire                        launch_evs;
  wire                        launch;

  // Waiting command, one-hot by table entry
  reg     [      ENTRIES-1:0] cmd_in_entry;
  integer                     i;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      cmd_in_entry[i] = ({{(IDX_W - TRK_W) {1'b0}}, snp_cmd_id} == i[IDX_W-1:0]);
    end
  end

  // Commands and eviction snoops alternate when both wait.
  assign launch_cmd    = cmd_valid_reg && snp_fifo_ready && (!evs_valid || !evb_turn_reg);
  assign launch_evs    = evs_valid && snp_fifo_ready && (!cmd_valid_reg || evb_turn_reg);
  assign launch        = launch_cmd || launch_evs;
  assign snp_cmd_ready = !cmd_valid_reg || launch_cmd;
  assign evs_ready     = snp_fifo_ready && (!cmd_valid_reg || evb_turn_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_reg     <= 1'b0;
      cmd_entry_reg     <= {ENTRIES{1'b0}};
      evb_turn_reg      <= 1'b0;
      evb_turn_owed_reg <= 1'b0;
    end else begin
      if (snp_cmd_valid && snp_cmd_ready) begin
        cmd_valid_reg <= 1'b1;
        cmd_entry_reg <= cmd_in_entry;
      end else if (launch_cmd) begin
        cmd_valid_reg <= 1'b0;
        cmd_entry_reg <= {ENTRIES{1'b0}};
      end
      if (cmd_valid_reg && evs_valid && snp_fifo_ready) begin
        evb_turn_reg      <= !evb_turn_reg;
        evb_turn_owed_reg <= !evb_turn_owed_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (snp_cmd_valid && snp_cmd_ready) begin
      cmd_id_reg       <= snp_cmd_id;
      cmd_op_reg       <= snp_cmd_op;
      cmd_tgt_reg      <= snp_cmd_tgt;
      cmd_addr_reg     <= snp_cmd_addr;
      cmd_rq_node_reg  <= snp_cmd_rq_node;
      cmd_rq_tag_reg   <= snp_cmd_rq_tag;
      cmd_dirty_ok_reg <= snp_cmd_dirty_ok;
      cmd_any_reg      <= |snp_cmd_tgt;
    end
  end

  // ==========================================================================
  // Launch
  // ==========================================================================
  wire [NUM_CORES-1:0] launch_tgt;
  wire [    IDX_W-1:0] launch_idx;
  wire                 launch_any;
  wire                 launch_send;
  reg  [    SNP_W-1:0] launch_flit;

  assign launch_tgt = launch_cmd ? cmd_tgt_reg : evs_tgt;
  assign launch_idx = launch_cmd ? {{(IDX_W - TRK_W) {1'b0}}, cmd_id_reg} :
      ({{(IDX_W - EVB_W) {1'b0}}, evs_id} + EVB_FIRST);

  // The table takes its launch from a copy of the turn flag and the one-hot
  // waiting command, because the launch choice also drives the wide target
  // and flit selects. Only an eviction snoop loads an eviction entry, unless
  // the command id is wider than the tracker range.
  wire cmd_go_owed = snp_fifo_ready && (!evs_valid || !evb_turn_owed_reg);
  wire evs_go_owed = evs_valid && snp_fifo_ready && (!cmd_valid_reg || evb_turn_owed_reg);
  reg [ENTRIES-1:0] launch_hit;
  reg [ENTRIES-1:0] evs_entry;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      evs_entry[i] = (i >= TRACKERS) &&
          ({{(IDX_W - EVB_W) {1'b0}}, evs_id} == i[IDX_W-1:0] - EVB_FIRST);
      launch_hit[i] = (cmd_go_owed && cmd_entry_reg[i]) || (evs_go_owed && evs_entry[i]);
    end
  end

  // Whether the launch has a target is known ahead for both sources, as a
  // flag of the registered command and from the victim's target count, so
  // the queue's write does not wait for an OR over the chosen vector.
  assign launch_any  = launch_cmd ? cmd_any_reg : (evs_count != {CNT_W{1'b0}});
  assign launch_send = launch && launch_any;

  always @(*) begin
    launch_flit = {SNP_W{1'b0}};
    if (launch_cmd) begin
      launch_flit[`BHN_SNP_OP]   = cmd_op_reg;
      launch_flit[`BHN_SNP_TAG]  = {{(TAG_W - TRK_W) {1'b0}}, cmd_id_reg};
      launch_flit[`BHN_SNP_ADDR] = cmd_addr_reg;
      if (cmd_op_reg != `BHN_SNP_INV) begin
        launch_flit[`BHN_SNP_RQ_NODE] = {{(NODE_W - CORE_W) {1'b0}}, cmd_rq_node_reg};
        launch_flit[`BHN_SNP_RQ_TAG]  = cmd_rq_tag_reg;
      end
    end else begin
      launch_flit[`BHN_SNP_OP]   = `BHN_SNP_INV;
      launch_flit[`BHN_SNP_TAG]  = EVB_TAG_BASE | {{(TAG_W - EVB_W) {1'b0}}, evs_id};
      launch_flit[`BHN_SNP_ADDR] = {evs_line, {OFFSET_W{1'b0}}};
    end
    launch_flit[`BHN_SNP_TGT] = {{(`BHN_TGT_W - NUM_CORES) {1'b0}}, launch_tgt};
  end

  // ==========================================================================
  // Victim target count
  // ==========================================================================
  bhn_popcount #(
      .WIDTH(NUM_CORES)
  ) u_ins_count (
      .in_vec(evb_ins_tgt),
      .count (evb_ins_count)
  );

  // ==========================================================================
  // SNP queue
  // ==========================================================================
  // The queue's ready alone paces the launches, so its count is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(3)-1:0] snp_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bhn_fifo #(
      .DEPTH(2),
      .WIDTH(SNP_W)
  ) u_snp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (launch_send),
      .in_ready (snp_fifo_ready),
      .in_data  (launch_flit),
      .out_valid(snp_snp_valid),
      .out_ready(snp_snp_ready),
      .out_data (snp_snp_flit),
      .count    (snp_fifo_count)
  );

  // ==========================================================================
  // Tag to table entry
  // ==========================================================================
  // Tracker tags take entries 0 to TRACKERS-1 and eviction tags 128 upward
  // take the entries after them. Each entry compares its own tag, and the
  // response tag and node are decoded before they are registered.
  reg [  ENTRIES-1:0] rsp_in_sel;
  reg [  ENTRIES-1:0] dat_sel;
  reg [NUM_CORES-1:0] rsp_in_core;

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (i < TRACKERS) begin
        rsp_in_sel[i] = (sresp_flit[`BHN_RSP_TAG] == i[TAG_W-1:0]);
        dat_sel[i]    = dat_done_valid && (dat_done_tag == i[TAG_W-1:0]);
      end else begin
        rsp_in_sel[i] = (sresp_flit[`BHN_RSP_TAG] == (EVB_TAG_BASE + i[TAG_W-1:0] - TRK_TAGS));
        dat_sel[i] = dat_done_valid && (dat_done_tag == (EVB_TAG_BASE + i[TAG_W-1:0] - TRK_TAGS));
      end
    end
    for (i = 0; i < NUM_CORES; i = i + 1) begin
      rsp_in_core[i] = (sresp_flit[`BHN_RSP_NODE] == i[NODE_W-1:0]);
    end
  end

  // ==========================================================================
  // Response stage
  // ==========================================================================
  // The responder's final state, status and dbid are not needed at the home.
  reg                   rsp_valid_reg;
  (* keep *)
  reg                   rsp_last_valid_reg;
  reg  [   ENTRIES-1:0] rsp_take_reg;
  reg  [ NUM_CORES-1:0] rsp_core_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [`BHN_RSP_W-1:0] rsp_flit_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [   ENTRIES-1:0] rsp_sel_reg;
  wire                  rsp_is_snp;
  /* verilator lint_on UNUSEDSIGNAL */

  // The take of each entry is registered one-hot beside the valid bit, so
  // the table updates and the error decision do not share one valid net.
  wire                  sresp_is_snp = (sresp_flit[`BHN_RSP_OP] == `BHN_RSP_SNP_RESP);

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg      <= 1'b0;
      rsp_last_valid_reg <= 1'b0;
      rsp_take_reg       <= {ENTRIES{1'b0}};
    end else begin
      rsp_valid_reg      <= sresp_valid;
      rsp_last_valid_reg <= sresp_valid;
      rsp_take_reg       <= {ENTRIES{sresp_valid && sresp_is_snp}} & rsp_in_sel;
    end
  end

  always @(posedge clk) begin
    if (sresp_valid) begin
      rsp_flit_reg <= sresp_flit;
      rsp_sel_reg  <= rsp_in_sel;
      rsp_core_reg <= rsp_in_core;
    end
  end

  wire rsp_fwd;
  wire rsp_dirty;

  assign rsp_is_snp = (rsp_flit_reg[`BHN_RSP_OP] == `BHN_RSP_SNP_RESP);
  assign rsp_fwd    = rsp_flit_reg[`BHN_RSP_FWD];
  assign rsp_dirty  = rsp_flit_reg[`BHN_RSP_DIRTY];

  // ==========================================================================
  // Response table
  // ==========================================================================
  // Each entry keeps the targets that still owe a response. A response counts
  // only when its core's bit is set, so one from a core that was not snooped,
  // or a second one from the same core, is logged and changes nothing.
  reg  [          ENTRIES-1:0] active_reg;
  wire [ENTRIES*NUM_CORES-1:0] pending;
  reg  [          ENTRIES-1:0] fwd_reg;
  reg  [          ENTRIES-1:0] dirty_reg;
  reg  [          ENTRIES-1:0] dirty_ok_reg;
  reg  [          ENTRIES-1:0] data_reg;
  reg  [          ENTRIES-1:0] waiting;
  reg  [          ENTRIES-1:0] complete;
  reg  [          ENTRIES-1:0] rsp_owed;
  reg  [          ENTRIES-1:0] rsp_hit_vec;
  reg  [          ENTRIES-1:0] retire_vec;

  // Owed targets, one register per entry. The table is read whole in every
  // cycle, so it is built from registers and never mapped to a RAM. Clearing
  // the responder's bit needs no hit, because a bit that is not set stays
  // clear, so the update does not wait for the owed check. A tracker entry
  // loads the command's targets and an eviction entry those of the eviction
  // snoop.
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_owed
      reg  [NUM_CORES-1:0] owed_reg;
      wire [NUM_CORES-1:0] owed_load;

      if (entry < TRACKERS) begin : g_tracker
        assign owed_load = cmd_tgt_reg;
      end else if (entry < (1 << TRK_W)) begin : g_shared
        assign owed_load = evs_go_owed ? evs_tgt : cmd_tgt_reg;
      end else begin : g_evict
        assign owed_load = evs_tgt;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          owed_reg <= {NUM_CORES{1'b0}};
        end else if (launch_hit[entry]) begin
          owed_reg <= owed_load;
        end else if (rsp_take_reg[entry]) begin
          owed_reg <= owed_reg & ~rsp_core_reg;
        end
      end

      assign pending[entry*NUM_CORES+:NUM_CORES] = owed_reg;
    end
  endgenerate

  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      waiting[i] = |pending[i*NUM_CORES+:NUM_CORES];
      complete[i] = active_reg[i] && !waiting[i] && (!dirty_reg[i] || data_reg[i]);
      rsp_owed[i] = |(pending[i*NUM_CORES+:NUM_CORES] & rsp_core_reg);
      rsp_hit_vec[i] = rsp_take_reg[i] && rsp_owed[i];
    end
  end

  wire               rsp_hit = |rsp_hit_vec;
  wire [ENTRIES-1:0] dat_hit_vec = dat_sel & active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {ENTRIES{1'b0}};
    end else begin
      active_reg <= (active_reg & ~retire_vec) | launch_hit;
    end
  end

  // Dirty data only counts for a tag that had a WB line steered, otherwise
  // the data is dropped at the steering and the snoop must not wait for it.
  always @(posedge clk) begin
    if (!rst_n) begin
      fwd_reg      <= {ENTRIES{1'b0}};
      dirty_reg    <= {ENTRIES{1'b0}};
      dirty_ok_reg <= {ENTRIES{1'b0}};
      data_reg     <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (launch_hit[i]) begin
          fwd_reg[i]   <= 1'b0;
          dirty_reg[i] <= 1'b0;
          if (i < TRACKERS || (i < (1 << TRK_W) && !evs_go_owed)) begin
            dirty_ok_reg[i] <= cmd_dirty_ok_reg;
          end else begin
            dirty_ok_reg[i] <= evs_dirty_ok;
          end
          data_reg[i] <= 1'b0;
        end else begin
          if (rsp_hit_vec[i]) begin
            fwd_reg[i]   <= fwd_reg[i] || rsp_fwd;
            dirty_reg[i] <= dirty_reg[i] || (rsp_dirty && dirty_ok_reg[i]);
          end
          if (dat_hit_vec[i]) begin
            data_reg[i] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Completion picks
  // ==========================================================================
  // A finished snoop stays complete until it is picked, and each group picks
  // round robin from its last pick, so a finished snoop is reported within
  // as many cycles as its group has entries.
  wire [   TRACKERS-1:0] trk_grant;
  wire                   trk_any;
  wire [EVB_ENTRIES-1:0] evb_grant;
  wire                   evb_any;
  reg  [      TRK_W-1:0] trk_pick;
  wire                   trk_fwd = |(trk_grant & fwd_reg[TRACKERS-1:0]);
  wire                   trk_dirty = |(trk_grant & dirty_reg[TRACKERS-1:0]);
  reg  [      EVB_W-1:0] evb_pick;
  wire                   evb_dirty = |(evb_grant & dirty_reg[ENTRIES-1:TRACKERS]);

  bhn_tracker_arb #(
      .N(TRACKERS)
  ) u_trk_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (complete[TRACKERS-1:0]),
      .advance(1'b1),
      .grant  (trk_grant),
      .any    (trk_any)
  );

  bhn_tracker_arb #(
      .N(EVB_ENTRIES)
  ) u_evb_done_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (complete[ENTRIES-1:TRACKERS]),
      .advance(1'b1),
      .grant  (evb_grant),
      .any    (evb_any)
  );

  always @(*) begin
    trk_pick = {TRK_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (trk_grant[i]) begin
        trk_pick = trk_pick | i[TRK_W-1:0];
      end
    end
    evb_pick = {EVB_W{1'b0}};
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      if (evb_grant[i]) begin
        evb_pick = evb_pick | i[EVB_W-1:0];
      end
    end
    retire_vec = {evb_grant, trk_grant};
  end

  reg             done_valid_reg;
  reg [TRK_W-1:0] done_id_reg;
  reg             done_fwd_reg;
  reg             done_dirty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg     <= 1'b0;
      evs_done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg     <= trk_any;
      evs_done_valid_reg <= evb_any;
    end
  end

  always @(posedge clk) begin
    if (trk_any) begin
      done_id_reg    <= trk_pick;
      done_fwd_reg   <= trk_fwd;
      done_dirty_reg <= trk_dirty;
    end
    if (evb_any) begin
      evs_done_id_reg    <= evb_pick;
      evs_done_dirty_reg <= evb_dirty;
    end
  end

  assign snp_done_valid = done_valid_reg;
  assign snp_done_id    = done_id_reg;
  assign snp_done_fwd   = done_fwd_reg;
  assign snp_done_dirty = done_dirty_reg;

  // ==========================================================================
  // Error events
  // ==========================================================================
  // The node and address of every response are registered, so the late
  // error decision loads only the valid bit, which then selects them over
  // the fields held from the previous error.
  reg               err_valid_reg;
  reg  [NODE_W-1:0] last_node_reg;
  reg  [ADDR_W-1:0] last_addr_reg;
  reg  [NODE_W-1:0] held_node_reg;
  reg  [ADDR_W-1:0] held_addr_reg;
  wire              rsp_error = rsp_valid_reg && !rsp_hit;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= rsp_error;
    end
  end

  always @(posedge clk) begin
    if (rsp_last_valid_reg) begin
      last_node_reg <= rsp_flit_reg[`BHN_RSP_NODE];
      last_addr_reg <= rsp_flit_reg[`BHN_RSP_ADDR];
    end
    if (err_valid_reg) begin
      held_node_reg <= last_node_reg;
      held_addr_reg <= last_addr_reg;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_code  = `BHN_ERR_UNEXP_RSP;
  assign err_node  = err_valid_reg ? last_node_reg : held_node_reg;
  assign err_chan  = CHAN_RSP;
  assign err_addr  = err_valid_reg ? last_addr_reg : held_addr_reg;

endmodule
