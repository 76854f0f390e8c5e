// ============================================================================
// bhn_xfer.v : line buffer, CompData send and DAT steering
// ============================================================================
`include "bhn_defs.vh"

module bhn_xfer #(
    parameter NUM_CORES   = 64,
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8,
    parameter WBB_LINES   = 16,
    parameter DMA_ENTRIES = 4
) (
    input wire clk,
    input wire rst_n,

    // Memory read data
    input  wire                        rd_valid,
    output wire                        rd_ready,
    input  wire [$clog2(TRACKERS)-1:0] rd_id,
    input  wire                        rd_last,
    input  wire [     `BHN_BEAT_W-1:0] rd_data,
    input  wire                        rd_err,
    output wire                        mrd_done_valid,
    output wire [$clog2(TRACKERS)-1:0] mrd_done_id,
    output wire                        mrd_done_err,

    // CompData send requests
    input  wire                         snd_valid,
    output wire                         snd_ready,
    input  wire [ $clog2(TRACKERS)-1:0] snd_id,
    input  wire [$clog2(NUM_CORES)-1:0] snd_node,
    input  wire [       `BHN_TAG_W-1:0] snd_tag,
    input  wire [     `BHN_STATE_W-1:0] snd_state,
    input  wire [    `BHN_STATUS_W-1:0] snd_status,
    output wire                         snd_done_valid,
    output wire [ $clog2(TRACKERS)-1:0] snd_done_id,

    // DAT to egress
    output wire                  dat_xfr_valid,
    input  wire                  dat_xfr_ready,
    output wire [`BHN_DAT_W-1:0] dat_xfr_flit,

    // DAT from ingress
    input  wire                  dat_in_valid,
    output wire                  dat_in_ready,
    input  wire [`BHN_DAT_W-1:0] dat_in_flit,

    // Steering, tracker and eviction ports
    input wire                         trk_steer_valid,
    input wire [       `BHN_TAG_W-1:0] trk_steer_tag,
    input wire [$clog2(WBB_LINES)-1:0] trk_steer_wbl,
    input wire                         trk_steer_opnd,
    input wire                         evb_steer_valid,
    input wire [       `BHN_TAG_W-1:0] evb_steer_tag,
    input wire [$clog2(WBB_LINES)-1:0] evb_steer_wbl,
    input wire                         trk_wbl_rel_valid,
    input wire [$clog2(WBB_LINES)-1:0] trk_wbl_rel_idx,
    input wire                         evb_wbl_rel_valid,
    input wire [$clog2(WBB_LINES)-1:0] evb_wbl_rel_idx,

    // WB line data, commit and completion
    output wire                         wbw_valid,
    output wire [$clog2(WBB_LINES)-1:0] wbw_idx,
    output wire                         wbw_beat,
    output wire [      `BHN_BEAT_W-1:0] wbw_data,
    output wire                         wbl_commit_valid,
    output wire [$clog2(WBB_LINES)-1:0] wbl_commit_idx,
    output wire                         dat_done_valid,
    output wire [       `BHN_TAG_W-1:0] dat_done_tag,

    // Line operations
    input  wire                         lop_valid,
    output wire                         lop_ready,
    input  wire [ $clog2(TRACKERS)-1:0] lop_id,
    input  wire [                  1:0] lop_kind,
    input  wire                         lop_err,
    input  wire [                  2:0] lop_aop,
    input  wire [                  2:0] lop_word,
    input  wire [$clog2(NUM_CORES)-1:0] lop_node,
    input  wire [       `BHN_TAG_W-1:0] lop_tag,
    input  wire [$clog2(WBB_LINES)-1:0] lop_wbl,
    output wire                         lop_done_valid,
    output wire [ $clog2(TRACKERS)-1:0] lop_done_id,

    // DMA port data
    output wire [$clog2(DMA_ENTRIES)-1:0] dma_wd_entry,
    input  wire [                  511:0] dma_wd_data,
    input  wire [                   63:0] dma_wd_strb,
    output wire                           dma_rd_valid,
    output wire [$clog2(DMA_ENTRIES)-1:0] dma_rd_entry,
    output wire                           dma_rd_beat,
    output wire [        `BHN_BEAT_W-1:0] dma_rd_data,
    output wire                           dma_end_valid,
    output wire [$clog2(DMA_ENTRIES)-1:0] dma_end_entry,
    output wire                           dma_end_err,

    // Error events
    output wire                   err_valid,
    output wire [            3:0] err_code,
    output wire [            5:0] err_node,
    output wire [            1:0] err_chan,
    output wire [`BHN_ADDR_W-1:0] err_addr
);

  localparam CORE_W = $clog2(NUM_CORES);
  localparam TRK_W = $clog2(TRACKERS);
  localparam WBB_W = $clog2(WBB_LINES);
  localparam STEER_N = TRACKERS + EVB_ENTRIES;
  localparam TAG_W = `BHN_TAG_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam DAT_W = `BHN_DAT_W;
  localparam NODE_W = `BHN_NODE_W;
  localparam OUT_DEPTH = 4;
  localparam ROW_W = $clog2(TRACKERS * 2);
  localparam [TAG_W-1:0] EVB_TAG_BASE = 8'd128;
  localparam [31:0] TRK_WORD = TRACKERS;
  localparam [TAG_W-1:0] TRK_TAGS = TRK_WORD[TAG_W-1:0];
  localparam [1:0] CHAN_DAT = 2'd2;

  // ==========================================================================
  // Line buffer
  // ==========================================================================
  // Memory data is the only writer, so read data is never stalled. In the
  // cycle a line's last beat is written, an idle read port reads its first
  // beat ahead of the send request, which usually arrives in that same
  // cycle.
  reg               lb_read;
  reg               early_read;
  reg               early_hit;
  reg  [ TRK_W-1:0] snd_id_reg;
  reg               snd_beat_reg;
  wire              read_beat = snd_beat_reg || early_hit;
  wire [BEAT_W-1:0] lb_rdata;
  wire              rd_line_done = rd_valid && rd_last;
  wire              lop_read;
  wire [ ROW_W-1:0] lop_row;
  reg  [ ROW_W-1:0] lb_raddr;

  always @(*) begin
    if (lop_read) begin
      lb_raddr = lop_row;
    end else if (lb_read) begin
      lb_raddr = {snd_id_reg, read_beat};
    end else begin
      lb_raddr = {rd_id, 1'b0};
    end
  end

  bhn_ram_1r1w #(
      .DEPTH(TRACKERS * 2),
      .WIDTH(BEAT_W)
  ) u_line_buffer (
      .clk  (clk),
      .re   (lb_read || early_read || lop_read),
      .raddr(lb_raddr),
      .rdata(lb_rdata),
      .we   (rd_valid),
      .waddr({rd_id, rd_last}),
      .wdata(rd_data),
      .wmask({BEAT_W{1'b1}})
  );

  assign rd_ready = 1'b1;

  // ==========================================================================
  // Read completion
  // ==========================================================================
  // The error flag of the last beat covers the whole line. The tracker may
  // ask for the send in this cycle, because the first beat is read no
  // earlier than the next.
  assign mrd_done_valid = rd_line_done;
  assign mrd_done_id    = rd_id;
  assign mrd_done_err   = rd_err;

  // ==========================================================================
  // Send sequencer
  // ==========================================================================
  reg                            snd_valid_reg;
  reg  [             CORE_W-1:0] snd_node_reg;
  reg  [              TAG_W-1:0] snd_tag_reg;
  reg  [       `BHN_STATE_W-1:0] snd_state_reg;
  reg  [      `BHN_STATUS_W-1:0] snd_status_reg;
  reg                            early_hit_reg;
  wire [$clog2(OUT_DEPTH+1)-1:0] out_count;
  reg                            pend_valid_reg;
  reg  [             CORE_W-1:0] pend_node_reg;
  reg  [              TAG_W-1:0] pend_tag_reg;
  reg  [       `BHN_STATE_W-1:0] pend_state_reg;
  reg  [      `BHN_STATUS_W-1:0] pend_status_reg;
  reg                            pend_beat_reg;
  reg                            out_item;
  reg                            out_room;
  reg                            out_room_two;
  wire                           lop_item;
  wire                           lop_new;
  wire                           lop_needs_room;
  wire                           lop_mid;
  reg                            lop_grant;
  reg                            lop_turn_reg;
  reg                            seq_start;

  // A send taken in the cycle of the early read finds its first beat on the
  // read data, so it goes out now and the sequencer reads the second beat.
  // Room is counted with the beat in flight so the output FIFO never
  // overflows. The hit is decided in the cycle of the take and the early
  // read and registered, to keep the ID compare off the read port select.
  //
  // Sends and line operations take the read port one line at a time and
  // alternate when both wait, so the two beats of a CompData enter the queue
  // back to back. An atomic with the turn holds off new sends until the
  // queue has room for both of its beats.
  always @(*) begin
    early_hit = early_hit_reg;
    out_item = pend_valid_reg || early_hit || lop_item;
    out_room = ({1'b0, out_count} + out_item < OUT_DEPTH);
    out_room_two = ({1'b0, out_count} + out_item + 1'b1 < OUT_DEPTH);
    lop_grant = lop_new && (!lop_needs_room || out_room_two) &&
        !(snd_valid_reg && read_beat && out_room) &&
        (lop_turn_reg || !(snd_valid_reg && !read_beat && out_room));
    seq_start = snd_valid_reg && !read_beat && out_room && !lop_mid && !lop_grant &&
        !(lop_new && lop_turn_reg);
    lb_read = (snd_valid_reg && read_beat && out_room && !lop_mid) || seq_start;
    early_read = rd_line_done && !lb_read && !lop_read && out_room;
  end

  wire snd_take = snd_valid && snd_ready;

  assign snd_ready = !snd_valid_reg || (lb_read && read_beat);

  always @(posedge clk) begin
    if (!rst_n) begin
      snd_valid_reg  <= 1'b0;
      snd_beat_reg   <= 1'b0;
      early_hit_reg  <= 1'b0;
      pend_valid_reg <= 1'b0;
      lop_turn_reg   <= 1'b0;
    end else begin
      if (seq_start && lop_new) begin
        lop_turn_reg <= 1'b1;
      end else if (lop_grant) begin
        lop_turn_reg <= 1'b0;
      end
      early_hit_reg  <= snd_take && early_read && (snd_id == rd_id);
      pend_valid_reg <= lb_read;
      if (snd_take) begin
        snd_valid_reg <= 1'b1;
        snd_beat_reg  <= 1'b0;
      end else if (lb_read) begin
        snd_valid_reg <= !read_beat;
        snd_beat_reg  <= 1'b1;
      end else if (early_hit) begin
        snd_beat_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (snd_take) begin
      snd_id_reg     <= snd_id;
      snd_node_reg   <= snd_node;
      snd_tag_reg    <= snd_tag;
      snd_state_reg  <= snd_state;
      snd_status_reg <= snd_status;
    end
    if (lb_read) begin
      pend_node_reg   <= snd_node_reg;
      pend_tag_reg    <= snd_tag_reg;
      pend_state_reg  <= snd_state_reg;
      pend_status_reg <= snd_status_reg;
      pend_beat_reg   <= read_beat;
    end
  end

  // ==========================================================================
  // CompData flit
  // ==========================================================================
  reg  [DAT_W-1:0] send_flit;
  wire [DAT_W-1:0] lop_flit;

  always @(*) begin
    send_flit              = {DAT_W{1'b0}};
    send_flit[`BHN_DAT_OP] = `BHN_DAT_COMP_DATA;
    if (early_hit) begin
      send_flit[`BHN_DAT_NODE]   = {{(NODE_W - CORE_W) {1'b0}}, snd_node_reg};
      send_flit[`BHN_DAT_TAG]    = snd_tag_reg;
      send_flit[`BHN_DAT_BEAT]   = 1'b0;
      send_flit[`BHN_DAT_STATUS] = snd_status_reg;
      send_flit[`BHN_DAT_STATE]  = snd_state_reg;
    end else begin
      send_flit[`BHN_DAT_NODE]   = {{(NODE_W - CORE_W) {1'b0}}, pend_node_reg};
      send_flit[`BHN_DAT_TAG]    = pend_tag_reg;
      send_flit[`BHN_DAT_BEAT]   = pend_beat_reg;
      send_flit[`BHN_DAT_STATUS] = pend_status_reg;
      send_flit[`BHN_DAT_STATE]  = pend_state_reg;
    end
    send_flit[`BHN_DAT_DATA] = lb_rdata;
    if (lop_item) begin
      send_flit = lop_flit;
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  // Empty queue bypassed to egress
  wire [DAT_W-1:0] out_data;
  wire             out_valid;
  wire             out_direct = out_item && !out_valid;
  wire             out_push = out_item && !(out_direct && dat_xfr_ready);

  // Reads are counted against the queue depth, so the push is never refused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bhn_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(DAT_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_in_ready),
      .in_data  (send_flit),
      .out_valid(out_valid),
      .out_ready(dat_xfr_ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign dat_xfr_valid = out_valid || out_item;
  assign dat_xfr_flit  = out_valid ? out_data : send_flit;

  // Slot free after its second beat
  assign snd_done_valid = lb_read && read_beat;
  assign snd_done_id    = snd_id_reg;

  // ==========================================================================
  // Tag to steering entry
  // ==========================================================================
  // Tracker tags take entries 0 to TRACKERS-1 and eviction tags 128 upward
  // take the entries after them. Each entry compares its own tag, so the
  // inbound tag is decoded to one entry bit before it is registered.
  reg     [STEER_N-1:0] in_sel;
  reg     [STEER_N-1:0] trk_steer_sel;
  reg     [STEER_N-1:0] evb_steer_sel;
  integer               i;

  always @(*) begin
    for (i = 0; i < STEER_N; i = i + 1) begin
      if (i < TRACKERS) begin
        in_sel[i]        = (dat_in_flit[`BHN_DAT_TAG] == i[TAG_W-1:0]);
        trk_steer_sel[i] = trk_steer_valid && (trk_steer_tag == i[TAG_W-1:0]);
        evb_steer_sel[i] = 1'b0;
      end else begin
        in_sel[i] = (dat_in_flit[`BHN_DAT_TAG] == (EVB_TAG_BASE + i[TAG_W-1:0] - TRK_TAGS));
        trk_steer_sel[i] = 1'b0;
        evb_steer_sel[i] = evb_steer_valid &&
            (evb_steer_tag == (EVB_TAG_BASE + i[TAG_W-1:0] - TRK_TAGS));
      end
    end
  end

  // ==========================================================================
  // Inbound DAT stage
  // ==========================================================================
  // Status and state of inbound write data are not used. A line operation
  // that has waited its limit holds inbound DAT in the receive buffer.
  reg                din_valid_reg;
  reg  [STEER_N-1:0] din_sel_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  DAT_W-1:0] din_flit_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire               lop_dat_hold;
  wire               dat_in_take = dat_in_valid && dat_in_ready;

  assign dat_in_ready = !lop_dat_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      din_valid_reg <= 1'b0;
    end else begin
      din_valid_reg <= dat_in_take;
    end
  end

  always @(posedge clk) begin
    if (dat_in_take) begin
      din_flit_reg <= dat_in_flit;
      din_sel_reg  <= in_sel;
    end
  end

  wire [`BHN_DAT_OP_W-1:0] din_op = din_flit_reg[`BHN_DAT_OP];
  wire [        TAG_W-1:0] din_tag = din_flit_reg[`BHN_DAT_TAG];
  wire                     din_beat = din_flit_reg[`BHN_DAT_BEAT];
  wire [       BEAT_W-1:0] din_data = din_flit_reg[`BHN_DAT_DATA];
  wire [       NODE_W-1:0] din_node = din_flit_reg[`BHN_DAT_NODE];
  wire                     din_op_ok;

  assign din_op_ok = (din_op == `BHN_DAT_WRITE_DATA) || (din_op == `BHN_DAT_SNP_DATA);

  // ==========================================================================
  // Steering table
  // ==========================================================================
  reg [STEER_N-1:0] st_valid_reg;
  reg [STEER_N-1:0] st_opnd_reg;
  reg [STEER_N-1:0] st_beat0_reg;
  reg [STEER_N-1:0] st_beat1_reg;
  reg [  WBB_W-1:0] st_wbl_reg   [0:STEER_N-1];
  reg [  WBB_W-1:0] din_wbl;

  always @(*) begin
    din_wbl = {WBB_W{1'b0}};
    for (i = 0; i < STEER_N; i = i + 1) begin
      din_wbl = din_wbl | (din_sel_reg[i] ? st_wbl_reg[i] : {WBB_W{1'b0}});
    end
  end

  wire               din_steered = |(din_sel_reg & st_valid_reg);
  wire               din_opnd = |(din_sel_reg & st_opnd_reg);
  wire               din_seen = |(din_sel_reg & (din_beat ? st_beat1_reg : st_beat0_reg));
  wire               din_other = |(din_sel_reg & (din_beat ? st_beat0_reg : st_beat1_reg));
  wire               din_hit = din_valid_reg && din_op_ok && din_steered && !din_seen;
  wire               din_last = din_hit && din_other;
  wire               din_error = din_valid_reg && !din_hit;
  wire [STEER_N-1:0] din_hit_vec = din_hit ? din_sel_reg : {STEER_N{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      st_valid_reg <= {STEER_N{1'b0}};
      st_opnd_reg  <= {STEER_N{1'b0}};
      st_beat0_reg <= {STEER_N{1'b0}};
      st_beat1_reg <= {STEER_N{1'b0}};
    end else begin
      for (i = 0; i < STEER_N; i = i + 1) begin
        if (trk_steer_sel[i] || evb_steer_sel[i]) begin
          // New steering
          st_valid_reg[i] <= 1'b1;
          st_opnd_reg[i]  <= trk_steer_sel[i] && trk_steer_opnd;
          st_beat0_reg[i] <= 1'b0;
          st_beat1_reg[i] <= 1'b0;
        end else if (din_hit_vec[i] && din_last) begin
          // Second beat in
          st_valid_reg[i] <= 1'b0;
          st_beat0_reg[i] <= 1'b0;
          st_beat1_reg[i] <= 1'b0;
        end else begin
          // First beat in, or the line released unused
          if (din_hit_vec[i] && din_beat) begin
            st_beat1_reg[i] <= 1'b1;
          end
          if (din_hit_vec[i] && !din_beat) begin
            st_beat0_reg[i] <= 1'b1;
          end
          // An operand entry holds no line, so a release never matches it.
          if (!st_opnd_reg[i] && ((trk_wbl_rel_valid && (st_wbl_reg[i] == trk_wbl_rel_idx)) ||
              (evb_wbl_rel_valid && (st_wbl_reg[i] == evb_wbl_rel_idx)))) begin
            st_valid_reg[i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < STEER_N; i = i + 1) begin
      if (trk_steer_sel[i]) begin
        st_wbl_reg[i] <= trk_steer_wbl;
      end
      if (evb_steer_sel[i]) begin
        st_wbl_reg[i] <= evb_steer_wbl;
      end
    end
  end

  // ==========================================================================
  // Write-back line and operand writes
  // ==========================================================================
  // Beat 0 of an operand carries bytes 0 to 15, and beat 1 is dropped.
  wire              din_wbw = din_hit && !din_opnd;
  wire              opnd_we = din_hit && din_opnd && !din_beat;
  wire [ TRK_W-1:0] opnd_waddr = din_tag[TRK_W-1:0];
  wire              lop_wbw_valid;
  wire [ WBB_W-1:0] lop_wbw_idx;
  wire              lop_wbw_beat;
  wire [BEAT_W-1:0] lop_wbw_data;

  assign wbw_valid = din_wbw || lop_wbw_valid;
  assign wbw_idx   = din_wbw ? din_wbl : lop_wbw_idx;
  assign wbw_beat  = din_wbw ? din_beat : lop_wbw_beat;
  assign wbw_data  = din_wbw ? din_data : lop_wbw_data;

  // ==========================================================================
  // Line completion
  // ==========================================================================
  reg              done_valid_reg;
  reg              done_opnd_reg;
  reg  [TAG_W-1:0] done_tag_reg;
  reg  [WBB_W-1:0] done_wbl_reg;
  wire             din_commit = done_valid_reg && !done_opnd_reg;
  wire             lop_commit_valid;
  wire [WBB_W-1:0] lop_commit_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= din_last;
    end
  end

  always @(posedge clk) begin
    if (din_last) begin
      done_opnd_reg <= din_opnd;
      done_tag_reg  <= din_tag;
      done_wbl_reg  <= din_wbl;
    end
  end

  assign dat_done_valid   = done_valid_reg;
  assign dat_done_tag     = done_tag_reg;
  assign wbl_commit_valid = din_commit || lop_commit_valid;
  assign wbl_commit_idx   = din_commit ? done_wbl_reg : lop_commit_idx;

  // ==========================================================================
  // Line operations
  // ==========================================================================
  bhn_xfer_lineop #(
      .NUM_CORES  (NUM_CORES),
      .TRACKERS   (TRACKERS),
      .WBB_LINES  (WBB_LINES),
      .DMA_ENTRIES(DMA_ENTRIES)
  ) u_lineop (
      .clk           (clk),
      .rst_n         (rst_n),
      .lop_valid     (lop_valid),
      .lop_ready     (lop_ready),
      .lop_id        (lop_id),
      .lop_kind      (lop_kind),
      .lop_err       (lop_err),
      .lop_aop       (lop_aop),
      .lop_word      (lop_word),
      .lop_node      (lop_node),
      .lop_tag       (lop_tag),
      .lop_wbl       (lop_wbl),
      .lop_done_valid(lop_done_valid),
      .lop_done_id   (lop_done_id),
      .opnd_we       (opnd_we),
      .opnd_waddr    (opnd_waddr),
      .opnd_wdata    (din_data[127:0]),
      .slot_new      (lop_new),
      .slot_room     (lop_needs_room),
      .slot_mid      (lop_mid),
      .slot_grant    (lop_grant),
      .slot_read     (lop_read),
      .slot_row      (lop_row),
      .lb_rdata      (lb_rdata),
      .item_valid    (lop_item),
      .item_flit     (lop_flit),
      .wbw_busy      (din_wbw),
      .wbw_valid     (lop_wbw_valid),
      .wbw_idx       (lop_wbw_idx),
      .wbw_beat      (lop_wbw_beat),
      .wbw_data      (lop_wbw_data),
      .commit_busy   (din_commit),
      .commit_valid  (lop_commit_valid),
      .commit_idx    (lop_commit_idx),
      .dat_hold      (lop_dat_hold),
      .dma_wd_entry  (dma_wd_entry),
      .dma_wd_data   (dma_wd_data),
      .dma_wd_strb   (dma_wd_strb),
      .dma_rd_valid  (dma_rd_valid),
      .dma_rd_entry  (dma_rd_entry),
      .dma_rd_beat   (dma_rd_beat),
      .dma_rd_data   (dma_rd_data),
      .dma_end_valid (dma_end_valid),
      .dma_end_entry (dma_end_entry),
      .dma_end_err   (dma_end_err)
  );

  // ==========================================================================
  // Error events
  // ==========================================================================
  reg              err_valid_reg;
  reg [NODE_W-1:0] err_node_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= din_error;
    end
  end

  always @(posedge clk) begin
    if (din_error) begin
      err_node_reg <= din_node;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_code  = `BHN_ERR_UNEXP_DAT;
  assign err_node  = err_node_reg;
  assign err_chan  = CHAN_DAT;
  assign err_addr  = {`BHN_ADDR_W{1'b0}};

endmodule
