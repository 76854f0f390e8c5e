// ============================================================================
// bhn_xfer_lineop.v : atomic and DMA line operations
// ============================================================================
`include "bhn_defs.vh"

module bhn_xfer_lineop #(
    parameter NUM_CORES   = 64,
    parameter TRACKERS    = 64,
    parameter WBB_LINES   = 16,
    parameter DMA_ENTRIES = 4
) (
    input wire clk,
    input wire rst_n,

    // Line operation requests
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

    // Operand rows from inbound WriteData
    input wire                        opnd_we,
    input wire [$clog2(TRACKERS)-1:0] opnd_waddr,
    input wire [               127:0] opnd_wdata,

    // Line buffer read slots
    output wire                          slot_new,
    output wire                          slot_room,
    output wire                          slot_mid,
    input  wire                          slot_grant,
    output wire                          slot_read,
    output wire [$clog2(TRACKERS*2)-1:0] slot_row,
    input  wire [       `BHN_BEAT_W-1:0] lb_rdata,

    // CompData beat to the output queue
    output wire                  item_valid,
    output wire [`BHN_DAT_W-1:0] item_flit,

    // Write-back line write and commit
    input  wire                         wbw_busy,
    output wire                         wbw_valid,
    output wire [$clog2(WBB_LINES)-1:0] wbw_idx,
    output wire                         wbw_beat,
    output wire [      `BHN_BEAT_W-1:0] wbw_data,
    input  wire                         commit_busy,
    output wire                         commit_valid,
    output wire [$clog2(WBB_LINES)-1:0] commit_idx,
    output wire                         dat_hold,

    // DMA port
    output wire [$clog2(DMA_ENTRIES)-1:0] dma_wd_entry,
    input  wire [                  511:0] dma_wd_data,
    input  wire [                   63:0] dma_wd_strb,
    output wire                           dma_rd_valid,
    output wire [$clog2(DMA_ENTRIES)-1:0] dma_rd_entry,
    output wire                           dma_rd_beat,
    output wire [        `BHN_BEAT_W-1:0] dma_rd_data,
    output wire                           dma_end_valid,
    output wire [$clog2(DMA_ENTRIES)-1:0] dma_end_entry,
    output wire                           dma_end_err
);

  localparam CORE_W = $clog2(NUM_CORES);
  localparam TRK_W = $clog2(TRACKERS);
  localparam WBB_W = $clog2(WBB_LINES);
  localparam DMA_W = $clog2(DMA_ENTRIES);
  localparam TAG_W = `BHN_TAG_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam DAT_W = `BHN_DAT_W;
  localparam NODE_W = `BHN_NODE_W;
  localparam [1:0] KIND_ATOMIC = 2'd0;
  localparam [1:0] KIND_DMA_WRITE = 2'd1;
  localparam [1:0] KIND_DMA_READ = 2'd2;
  localparam LOST_LIMIT = 4;
  localparam LOST_W = $clog2(LOST_LIMIT + 1);
  localparam [31:0] LOST_WORD = LOST_LIMIT;
  localparam [LOST_W-1:0] LOST_FULL = LOST_WORD[LOST_W-1:0];

  // ==========================================================================
  // Operation register
  // ==========================================================================
  // One operation is held from its request to its done pulse, about seven
  // cycles without contention and eight for an atomic.
  reg               op_valid_reg;
  reg  [ TRK_W-1:0] op_id_reg;
  reg  [       1:0] op_kind_reg;
  reg               op_err_reg;
  reg  [       2:0] op_aop_reg;
  reg  [       2:0] op_word_reg;
  reg  [CORE_W-1:0] op_node_reg;
  reg  [ TAG_W-1:0] op_tag_reg;
  reg  [ WBB_W-1:0] op_wbl_reg;
  reg  [       1:0] reads_reg;
  reg               x_valid_reg;
  reg               x_second_reg;
  reg               y_valid_reg;
  reg               y_second_reg;
  reg  [       3:0] y_replace_reg;
  reg               y_beat_reg;
  reg               z_valid_reg;
  reg  [       3:0] z_replace_reg;
  reg               z_beat_reg;
  reg  [       1:0] pend_reg;
  reg               commit_need_reg;
  reg               rd_valid_reg;
  reg               rd_beat_reg;
  reg               done_valid_reg;
  reg               end_valid_reg;

  wire              op_atomic = (op_kind_reg == KIND_ATOMIC);
  wire              op_dma_write = (op_kind_reg == KIND_DMA_WRITE);
  wire              op_dma_read = (op_kind_reg == KIND_DMA_READ);
  wire              op_writes = (op_atomic || op_dma_write) && !op_err_reg;

  // An atomic reads the beat holding its word first, so the old value can
  // leave as CompData beat 0 in the next cycle.
  wire              first_beat = op_atomic && op_word_reg[2];
  wire              x_beat = x_second_reg ? !first_beat : first_beat;

  assign lop_ready = !op_valid_reg;

  wire take = lop_valid && lop_ready;

  // ==========================================================================
  // Line buffer reads
  // ==========================================================================
  // The second read always follows the first in the next cycle. An atomic
  // starts only with room for both CompData beats in the output queue.
  wire read_first = slot_new && slot_grant;

  assign slot_new  = op_valid_reg && (reads_reg == 2'd0);
  assign slot_room = op_atomic;
  assign slot_mid  = (reads_reg == 2'd1);
  assign slot_read = read_first || slot_mid;
  assign slot_row  = {op_id_reg, slot_mid ? !first_beat : first_beat};

  // ==========================================================================
  // Operand array
  // ==========================================================================
  wire [127:0] operand;

  bhn_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(128)
  ) u_operand (
      .clk  (clk),
      .re   (read_first),
      .raddr(op_id_reg),
      .rdata(operand),
      .we   (opnd_we),
      .waddr(opnd_waddr),
      .wdata(opnd_wdata),
      .wmask({128{1'b1}})
  );

  // ==========================================================================
  // Result of each beat
  // ==========================================================================
  // The word select, the ALU and the merge do not fit one cycle behind the
  // line buffer, so the beat read and the ALU inputs are registered first.
  // The ALU gives the new word in Y, and Z writes it into the beat register
  // that Y filled, so an atomic's first row is ready a cycle after a DMA row.
  reg     [      63:0] old_value;
  reg     [BEAT_W-1:0] line_beat_reg;
  wire                 alu_load = x_valid_reg && !x_second_reg;
  wire    [      63:0] new_value;
  reg     [BEAT_W-1:0] base_beat;
  reg     [BEAT_W-1:0] strobe_mask;
  reg     [BEAT_W-1:0] merged_beat;
  // Y holds an atomic's first row, whose word the ALU gives in Z
  wire                 y_patch = (y_replace_reg != 4'b0000);
  integer              k;
  integer              w;

  always @(*) begin
    old_value = lb_rdata[63:0];
    for (k = 1; k < 4; k = k + 1) begin
      if (op_word_reg[1:0] == k[1:0]) begin
        old_value = lb_rdata[k*64+:64];
      end
    end
  end

  always @(posedge clk) begin
    if (x_valid_reg) begin
      line_beat_reg <= lb_rdata;
      y_second_reg  <= x_second_reg;
      y_replace_reg <= (op_atomic && !x_second_reg) ? 4'b0001 << op_word_reg[1:0] : 4'b0000;
      y_beat_reg    <= x_beat;
    end
  end

  bhn_atomic_alu u_alu (
      .clk        (clk),
      .load       (alu_load),
      .op         (op_aop_reg),
      .line_word  (old_value),
      .operand_row(operand),
      .new_value  (new_value)
  );

  always @(*) begin
    // DMA strobes select the written bytes
    for (k = 0; k < 32; k = k + 1) begin
      strobe_mask[k*8+:8] = {8{dma_wd_strb[{y_beat_reg, k[4:0]}]}};
    end
    merged_beat = ((y_beat_reg ? dma_wd_data[511:256] : dma_wd_data[255:0]) & strobe_mask) |
        (line_beat_reg & ~strobe_mask);
    base_beat = op_dma_write ? merged_beat : line_beat_reg;
  end

  reg [BEAT_W-1:0] beat0_reg;
  reg [BEAT_W-1:0] beat1_reg;

  // An atomic's word is replaced in Z, in the row of its first read. The
  // second row is written in the same cycle, into the other beat register.
  always @(posedge clk) begin
    if (y_valid_reg && !y_beat_reg) begin
      beat0_reg <= base_beat;
    end
    if (y_valid_reg && y_beat_reg) begin
      beat1_reg <= base_beat;
    end
    for (w = 0; w < 4; w = w + 1) begin
      if (z_valid_reg && z_replace_reg[w] && !z_beat_reg) begin
        beat0_reg[w*64+:64] <= new_value;
      end
      if (z_valid_reg && z_replace_reg[w] && z_beat_reg) begin
        beat1_reg[w*64+:64] <= new_value;
      end
    end
  end

  always @(posedge clk) begin
    if (y_valid_reg) begin
      z_replace_reg <= y_replace_reg;
      z_beat_reg    <= y_beat_reg;
    end
  end

  // ==========================================================================
  // CompData beat
  // ==========================================================================
  reg [DAT_W-1:0] flit;

  always @(*) begin
    flit                  = {DAT_W{1'b0}};
    flit[`BHN_DAT_OP]     = `BHN_DAT_COMP_DATA;
    flit[`BHN_DAT_NODE]   = {{(NODE_W - CORE_W) {1'b0}}, op_node_reg};
    flit[`BHN_DAT_TAG]    = op_tag_reg;
    flit[`BHN_DAT_BEAT]   = x_second_reg;
    flit[`BHN_DAT_STATUS] = op_err_reg ? `BHN_ST_ERR : `BHN_ST_OK;
    flit[`BHN_DAT_STATE]  = `BHN_CS_I;
    if (!x_second_reg && !op_err_reg) begin
      flit[`BHN_DAT_DATA] = {{(BEAT_W - 64) {1'b0}}, old_value};
    end
  end

  assign item_valid = x_valid_reg && op_atomic;
  assign item_flit  = flit;

  // ==========================================================================
  // Write-back line write and commit
  // ==========================================================================
  // These writes take the cycles that inbound DAT leaves free, until the
  // operation has lost LOST_LIMIT cycles to it.
  wire write_beat = !pend_reg[0];
  wire write_now = (pend_reg != 2'b00) && !wbw_busy;
  wire commit_now = commit_need_reg && (pend_reg == 2'b00) && !commit_busy;

  assign wbw_valid    = write_now;
  assign wbw_idx      = op_wbl_reg;
  assign wbw_beat     = write_beat;
  assign wbw_data     = write_beat ? beat1_reg : beat0_reg;
  assign commit_valid = commit_now;
  assign commit_idx   = op_wbl_reg;

  // ==========================================================================
  // Bounded wait behind inbound DAT
  // ==========================================================================
  // After LOST_LIMIT lost cycles inbound DAT is held in its receive buffer.
  // A hold leaves the write port free of inbound DAT in the next cycle and the
  // commit port free in the cycle after that, so two writes take two holds,
  // and a last write or a blocked commit after a hold needs none.
  reg  [LOST_W-1:0] lost_reg;
  reg               hold_reg;
  wire              results_out = (pend_reg != 2'b00) || commit_need_reg;
  wire              lost = (pend_reg != 2'b00) ? wbw_busy : (commit_need_reg && commit_busy);
  wire              lost_full = (lost_reg == LOST_FULL);
  wire              hold_write = (pend_reg == 2'b11) || ((pend_reg != 2'b00) && !hold_reg);
  wire              hold_commit;
  wire              hold = lost_full && results_out && (hold_write || hold_commit);

  assign hold_commit = (pend_reg == 2'b00) && commit_need_reg && commit_busy && !hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lost_reg <= {LOST_W{1'b0}};
      hold_reg <= 1'b0;
    end else begin
      hold_reg <= hold;
      if (take) begin
        lost_reg <= {LOST_W{1'b0}};
      end else if (lost && !lost_full) begin
        lost_reg <= lost_reg + 1'b1;
      end
    end
  end

  assign dat_hold = hold;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  wire finish = op_valid_reg && (reads_reg == 2'd2) && !x_valid_reg && (pend_reg == 2'b00) &&
      !y_valid_reg && !z_valid_reg && (!commit_need_reg || commit_now);

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg    <= 1'b0;
      reads_reg       <= 2'd0;
      x_valid_reg     <= 1'b0;
      y_valid_reg     <= 1'b0;
      z_valid_reg     <= 1'b0;
      pend_reg        <= 2'b00;
      commit_need_reg <= 1'b0;
      rd_valid_reg    <= 1'b0;
      done_valid_reg  <= 1'b0;
      end_valid_reg   <= 1'b0;
    end else begin
      x_valid_reg    <= slot_read;
      y_valid_reg    <= x_valid_reg;
      z_valid_reg    <= y_valid_reg && y_patch;
      rd_valid_reg   <= y_valid_reg && op_dma_read;
      done_valid_reg <= finish;
      end_valid_reg  <= finish && !op_atomic;

      if (take) begin
        op_valid_reg <= 1'b1;
        reads_reg    <= 2'd0;
      end else if (finish) begin
        op_valid_reg <= 1'b0;
      end else if (slot_read) begin
        reads_reg <= reads_reg + 2'd1;
      end

      if (y_valid_reg && !y_patch && op_writes) begin
        pend_reg[y_beat_reg] <= 1'b1;
      end
      if (z_valid_reg && op_writes) begin
        pend_reg[z_beat_reg] <= 1'b1;
      end
      if (write_now) begin
        pend_reg[write_beat] <= 1'b0;
      end

      if (y_valid_reg && y_second_reg && op_writes) begin
        commit_need_reg <= 1'b1;
      end else if (commit_now) begin
        commit_need_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      op_id_reg   <= lop_id;
      op_kind_reg <= lop_kind;
      op_err_reg  <= lop_err;
      op_aop_reg  <= lop_aop;
      op_word_reg <= lop_word;
      op_node_reg <= lop_node;
      op_tag_reg  <= lop_tag;
      op_wbl_reg  <= lop_wbl;
    end
    if (slot_read) begin
      x_second_reg <= slot_mid;
    end
    if (y_valid_reg) begin
      rd_beat_reg <= y_beat_reg;
    end
  end

  // ==========================================================================
  // Completion and DMA outputs
  // ==========================================================================
  // The operation register is loaded again no earlier than the cycle of
  // these pulses, so they read it directly.
  assign lop_done_valid = done_valid_reg;
  assign lop_done_id    = op_id_reg;

  assign dma_wd_entry  = op_tag_reg[DMA_W-1:0];
  assign dma_rd_valid  = rd_valid_reg;
  assign dma_rd_entry  = op_tag_reg[DMA_W-1:0];
  assign dma_rd_beat   = rd_beat_reg;
  assign dma_rd_data   = rd_beat_reg ? beat1_reg : beat0_reg;
  assign dma_end_valid = end_valid_reg;
  assign dma_end_entry = op_tag_reg[DMA_W-1:0];
  assign dma_end_err   = op_err_reg;

endmodule
