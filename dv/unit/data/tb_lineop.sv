// ============================================================================
// tb_lineop.sv : atomic and DMA line operation unit testbench
// ============================================================================
`include "bhn_defs.vh"
module tb_lineop #(
    parameter NUM_CORES   = 16,
    parameter TRACKERS    = 24,
    parameter EVB_ENTRIES = 4,
    parameter WBB_LINES   = 8,
    parameter DMA_ENTRIES = 4,
    parameter OPS         = 40,
    parameter WATCHDOG    = 200000
);

  localparam CORE_W = $clog2(NUM_CORES);
  localparam TRK_W = $clog2(TRACKERS);
  localparam WBB_W = $clog2(WBB_LINES);
  localparam DMA_W = $clog2(DMA_ENTRIES);
  localparam BEAT_W = `BHN_BEAT_W;
  localparam DAT_W = `BHN_DAT_W;
  localparam ATOMIC_TAG = 128;
  localparam DRAIN_CYCLES = 400;
  localparam LOP_WAIT_LIMIT = 100;
  localparam LOP_RESULT_BOUND = 9;
  localparam FLOOD_LINES = WBB_LINES - 2;
  localparam FLOOD_OPS = 24;
  localparam KIND_ATOMIC = 0;
  localparam KIND_DMA_WRITE = 1;
  localparam KIND_DMA_READ = 2;

  `include "data_clock.svh"

  // ==========================================================================
  // Unit wiring
  // ==========================================================================
  logic                     rd_valid = 1'b0;
  logic                     rd_ready;
  logic [        TRK_W-1:0] rd_id;
  logic                     rd_last;
  logic [       BEAT_W-1:0] rd_data;
  logic                     rd_err;
  logic                     mrd_done_valid;
  logic [        TRK_W-1:0] mrd_done_id;
  logic                     mrd_done_err;
  logic                     snd_valid = 1'b0;
  logic                     snd_ready;
  logic [        TRK_W-1:0] snd_id;
  logic [       CORE_W-1:0] snd_node;
  logic [   `BHN_TAG_W-1:0] snd_tag;
  logic [ `BHN_STATE_W-1:0] snd_state;
  logic [`BHN_STATUS_W-1:0] snd_status;
  logic                     snd_done_valid;
  logic [        TRK_W-1:0] snd_done_id;
  logic                     dat_xfr_valid;
  logic                     dat_xfr_ready = 1'b0;
  logic [        DAT_W-1:0] dat_xfr_flit;
  logic                     dat_in_valid = 1'b0;
  logic                     dat_in_ready;
  logic [        DAT_W-1:0] dat_in_flit;
  logic                     trk_steer_valid = 1'b0;
  logic [   `BHN_TAG_W-1:0] trk_steer_tag;
  logic [        WBB_W-1:0] trk_steer_wbl;
  logic                     trk_steer_opnd;
  logic                     evb_steer_valid = 1'b0;
  logic [   `BHN_TAG_W-1:0] evb_steer_tag = '0;
  logic [        WBB_W-1:0] evb_steer_wbl = '0;
  logic                     trk_wbl_rel_valid = 1'b0;
  logic [        WBB_W-1:0] trk_wbl_rel_idx;
  logic                     evb_wbl_rel_valid = 1'b0;
  logic [        WBB_W-1:0] evb_wbl_rel_idx = '0;
  logic                     wbw_valid;
  logic [        WBB_W-1:0] wbw_idx;
  logic                     wbw_beat;
  logic [       BEAT_W-1:0] wbw_data;
  logic                     wbl_commit_valid;
  logic [        WBB_W-1:0] wbl_commit_idx;
  logic                     dat_done_valid;
  logic [   `BHN_TAG_W-1:0] dat_done_tag;
  logic                     lop_valid = 1'b0;
  logic                     lop_ready;
  logic [        TRK_W-1:0] lop_id;
  logic [              1:0] lop_kind;
  logic                     lop_err;
  logic [              2:0] lop_aop;
  logic [              2:0] lop_word;
  logic [       CORE_W-1:0] lop_node;
  logic [   `BHN_TAG_W-1:0] lop_tag;
  logic [        WBB_W-1:0] lop_wbl;
  logic                     lop_done_valid;
  logic [        TRK_W-1:0] lop_done_id;
  logic [        DMA_W-1:0] dma_wd_entry;
  logic [            511:0] dma_wd_data;
  logic [             63:0] dma_wd_strb;
  logic                     dma_rd_valid;
  logic [        DMA_W-1:0] dma_rd_entry;
  logic                     dma_rd_beat;
  logic [       BEAT_W-1:0] dma_rd_data;
  logic                     dma_end_valid;
  logic [        DMA_W-1:0] dma_end_entry;
  logic                     dma_end_err;
  logic                     xfer_err_valid;
  logic [              3:0] xfer_err_code;
  logic [              5:0] xfer_err_node;
  logic [              1:0] xfer_err_chan;
  logic [  `BHN_ADDR_W-1:0] xfer_err_addr;

  `include "xfer_dut.svh"

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic logic [63:0] atomic_model(input int aop, input logic [63:0] old_value,
                                               input logic [127:0] operand);
    case (aop)
      0: return operand[63:0];
      1: return (old_value == operand[63:0]) ? operand[127:64] : old_value;
      2: return old_value + operand[63:0];
      3: return old_value & operand[63:0];
      4: return old_value | operand[63:0];
      default: return old_value ^ operand[63:0];
    endcase
  endfunction

  function automatic logic [511:0] random_line();
    logic [511:0] value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [511:0] strobe_bytes(input logic [63:0] strb);
    logic [511:0] mask;
    for (int i = 0; i < 64; i++) mask[i*8+:8] = {8{strb[i]}};
    return mask;
  endfunction

  task automatic idle(input int low, input int high);
    repeat ($urandom_range(low, high)) @(posedge clk);
  endtask

  // Ready with occasional long stalls, so the output queue fills.
  function automatic bit ready_draw(inout int stall, input int percent);
    if (stall > 0) begin
      stall--;
      return 1'b0;
    end
    if ($urandom_range(0, 149) == 0) stall = $urandom_range(8, 40);
    return $urandom_range(0, 99) < percent;
  endfunction

  int stall_dat = 0;

  always @(posedge clk) begin
    #1;
    dat_xfr_ready = ready_draw(stall_dat, 75);
  end

  // ==========================================================================
  // Line buffer fills
  // ==========================================================================
  typedef struct packed {
    logic [TRK_W-1:0]  id;
    logic              last;
    logic [BEAT_W-1:0] data;
    logic              err;
  } fill_t;

  fill_t fill_q[$];
  bit    fill_gaps = 1'b0;

  always @(posedge clk) begin
    #1;
    rd_valid = 1'b0;
    if (rst_n && fill_q.size() != 0 && !(fill_gaps && $urandom_range(0, 3) == 0)) begin
      automatic fill_t beat = fill_q.pop_front();
      rd_valid = 1'b1;
      rd_id    = beat.id;
      rd_last  = beat.last;
      rd_data  = beat.data;
      rd_err   = beat.err;
    end
  end

  bit mrd_done_seen [TRACKERS];
  bit mrd_done_error[TRACKERS];

  task automatic fill_start(input int id, input logic [511:0] data, input logic [1:0] err);
    mrd_done_seen[id] = 1'b0;
    fill_q.push_back({id[TRK_W-1:0], 1'b0, data[255:0], err[0]});
    fill_q.push_back({id[TRK_W-1:0], 1'b1, data[511:256], err[1]});
  endtask

  task automatic fill_wait(input int id, input logic [1:0] err);
    while (!mrd_done_seen[id]) @(posedge clk);
    if (mrd_done_error[id] != err[1])
      fail($sformatf("fill %0d: error flag %0d", id, mrd_done_error[id]));
  endtask

  task automatic fill(input int id, input logic [511:0] data, input logic [1:0] err);
    fill_start(id, data, err);
    fill_wait(id, err);
  endtask

  // ==========================================================================
  // Inbound DAT, one flit per cycle
  // ==========================================================================
  // A flit that is not taken stays on the port, as it would in the receive
  // buffer.
  logic [DAT_W-1:0] dat_q     [$];
  bit               dat_taken;

  always @(posedge clk) begin
    dat_taken = dat_in_valid && dat_in_ready;
    #1;
    if (dat_taken || !dat_in_valid) begin
      dat_in_valid = 1'b0;
      if (rst_n && dat_q.size() != 0) begin
        dat_in_valid = 1'b1;
        dat_in_flit  = dat_q.pop_front();
      end
    end
  end

  function automatic logic [DAT_W-1:0] make_dat(input int node, input int tag, input int beat,
                                                input logic [255:0] data);
    logic [DAT_W-1:0] flit;
    flit                = '0;
    flit[`BHN_DAT_OP]   = `BHN_DAT_WRITE_DATA;
    flit[`BHN_DAT_NODE] = node[5:0];
    flit[`BHN_DAT_TAG]  = tag[7:0];
    flit[`BHN_DAT_BEAT] = beat[0];
    flit[`BHN_DAT_DATA] = data;
    return flit;
  endfunction

  task automatic send_line(input int tag, input logic [511:0] data);
    dat_q.push_back(make_dat($urandom_range(0, NUM_CORES - 1), tag, 0, data[255:0]));
    idle(0, 3);
    dat_q.push_back(make_dat($urandom_range(0, NUM_CORES - 1), tag, 1, data[511:256]));
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================
  bit           snd_done_seen         [   TRACKERS];
  bit           dat_done_seen         [        256];
  bit           lop_done_seen         [   TRACKERS];
  int           comp_beats            [        256];
  logic [511:0] comp_data             [        256];
  logic [  5:0] comp_node             [        256];
  logic [  1:0] comp_state            [        256];
  logic [  1:0] comp_status           [        256];
  bit           comp_mixed            [        256];
  logic [255:0] wb_model              [  WBB_LINES] [2];
  bit           wb_held               [  WBB_LINES];
  bit           wb_expect_on          [  WBB_LINES];
  logic [511:0] wb_expect             [  WBB_LINES];
  int           wb_commits            [  WBB_LINES];
  int           dma_beats             [DMA_ENTRIES];
  logic [511:0] dma_data              [DMA_ENTRIES];
  int           dma_ends              [DMA_ENTRIES];
  bit           dma_end_error         [DMA_ENTRIES];
  int           unexpected_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mrd_done_valid) begin
        mrd_done_seen[mrd_done_id]  = 1'b1;
        mrd_done_error[mrd_done_id] = mrd_done_err;
      end
      if (snd_done_valid) snd_done_seen[snd_done_id] = 1'b1;
      if (dat_done_valid) dat_done_seen[dat_done_tag] = 1'b1;
      if (lop_done_valid) lop_done_seen[lop_done_id] = 1'b1;
      if (dat_xfr_valid && dat_xfr_ready) begin
        automatic int tag = dat_xfr_flit[`BHN_DAT_TAG];
        automatic int beat = dat_xfr_flit[`BHN_DAT_BEAT];
        if (beat != comp_beats[tag] % 2) comp_mixed[tag] = 1'b1;
        comp_data[tag][beat*256+:256] = dat_xfr_flit[`BHN_DAT_DATA];
        comp_node[tag] = dat_xfr_flit[`BHN_DAT_NODE];
        comp_state[tag] = dat_xfr_flit[`BHN_DAT_STATE];
        comp_status[tag] = dat_xfr_flit[`BHN_DAT_STATUS];
        comp_beats[tag]++;
      end
      if (wbw_valid) begin
        if (!wb_held[wbw_idx]) fail($sformatf("write to free WB line %0d", wbw_idx));
        wb_model[wbw_idx][wbw_beat] = wbw_data;
      end
      if (wbl_commit_valid) begin
        automatic int idx = wbl_commit_idx;
        if (!wb_expect_on[idx]) begin
          fail($sformatf("commit of WB line %0d that expects none", idx));
        end else if ({wb_model[idx][1], wb_model[idx][0]} != wb_expect[idx]) begin
          fail($sformatf(
               "WB line %0d committed %h, expected %h",
               idx,
               {
                 wb_model[idx][1], wb_model[idx][0]
               },
               wb_expect[idx]
               ));
        end
        wb_expect_on[idx] = 1'b0;
        wb_commits[idx]++;
      end
      if (dma_rd_valid) begin
        if (dma_rd_beat != dma_beats[dma_rd_entry][0]) fail("DMA read beats out of order");
        dma_data[dma_rd_entry][dma_rd_beat*256+:256] = dma_rd_data;
        dma_beats[dma_rd_entry]++;
      end
      if (dma_end_valid) begin
        dma_ends[dma_end_entry]++;
        dma_end_error[dma_end_entry] = dma_end_err;
      end
      if (xfer_err_valid) begin
        unexpected_errors++;
        fail($sformatf("error event code %0d node %0d", xfer_err_code, xfer_err_node));
      end
    end
  end

  // ==========================================================================
  // Overlap counts
  // ==========================================================================
  int cov_port_contend = 0;
  int cov_wbw_wait = 0;
  int cov_commit_wait = 0;
  int cov_queue_full = 0;
  int cov_lop_queue_wait = 0;
  int cov_dat_full_rate = 0;
  int cov_cas_hit = 0;
  int cov_cas_miss = 0;
  int lop_wait = 0;
  int lop_wait_max = 0;
  bit dat_in_last = 1'b0;
  int result_wait = 0;
  int result_wait_max = 0;
  int dat_holds = 0;
  int flood_cycles = 0;
  int flood_dat_cycles = 0;
  int flood_lost = 0;
  bit flood_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_xfer.lop_new && u_xfer.snd_valid_reg) cov_port_contend++;
      if (u_xfer.u_lineop.pend_reg != 0 && u_xfer.din_wbw) cov_wbw_wait++;
      if (u_xfer.u_lineop.commit_need_reg && u_xfer.din_commit) cov_commit_wait++;
      if (u_xfer.out_count == 4) cov_queue_full++;
      if (u_xfer.lop_new && u_xfer.lop_needs_room && !u_xfer.lop_grant) cov_lop_queue_wait++;
      if (dat_in_valid && dat_in_last) cov_dat_full_rate++;
      if (u_xfer.lop_new && !u_xfer.lop_grant) lop_wait++;
      else lop_wait = 0;
      if (lop_wait > lop_wait_max) lop_wait_max = lop_wait;
      dat_in_last = dat_in_valid;
      if (u_xfer.u_lineop.results_out) result_wait++;
      else result_wait = 0;
      if (result_wait > result_wait_max) result_wait_max = result_wait;
      if (!dat_in_ready) dat_holds++;
      if (flood_on) begin
        flood_cycles++;
        if (dat_in_valid) flood_dat_cycles++;
        if (u_xfer.u_lineop.lost) flood_lost++;
      end
    end
  end

  // ==========================================================================
  // Shared request ports and pools
  // ==========================================================================
  bit snd_busy;
  bit steer_busy;
  bit release_busy;
  bit lop_busy;
  bit wb_taken[WBB_LINES];
  bit dma_taken[DMA_ENTRIES];

  task automatic wbl_take(output int idx);
    forever begin
      for (int i = 0; i < WBB_LINES; i++) begin
        if (!wb_taken[i]) begin
          wb_taken[i] = 1'b1;
          wb_held[i]  = 1'b1;
          idx         = i;
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic wbl_free(input int idx);
    wb_held[idx]  = 1'b0;
    wb_taken[idx] = 1'b0;
  endtask

  task automatic dma_take(output int entry);
    forever begin
      for (int i = 0; i < DMA_ENTRIES; i++) begin
        if (!dma_taken[i]) begin
          dma_taken[i] = 1'b1;
          entry        = i;
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  `include "xfer_drive.svh"

  task automatic steer(input int tag, input int idx, input bit opnd);
    while (steer_busy) @(posedge clk);
    steer_busy = 1'b1;
    #1;
    trk_steer_valid = 1'b1;
    trk_steer_tag   = tag[7:0];
    trk_steer_wbl   = idx[WBB_W-1:0];
    trk_steer_opnd  = opnd;
    @(posedge clk);
    #1;
    trk_steer_valid = 1'b0;
    steer_busy      = 1'b0;
  endtask

  task automatic lop_send(input int id, input int kind, input bit err, input int aop,
                          input int word, input int node, input int tag, input int wbl);
    while (lop_busy) @(posedge clk);
    lop_busy = 1'b1;
    lop_done_seen[id] = 1'b0;
    #1;
    lop_valid = 1'b1;
    lop_id    = id[TRK_W-1:0];
    lop_kind  = kind[1:0];
    lop_err   = err;
    lop_aop   = aop[2:0];
    lop_word  = word[2:0];
    lop_node  = node[CORE_W-1:0];
    lop_tag   = tag[7:0];
    lop_wbl   = wbl[WBB_W-1:0];
    do @(posedge clk); while (!lop_ready);
    #1;
    lop_valid = 1'b0;
    lop_kind  = 2'($urandom_range(0, 2));
    lop_id    = TRK_W'($urandom);
    lop_busy  = 1'b0;
  endtask

  // DMA write data by entry
  logic [511:0] wd_data[DMA_ENTRIES];
  logic [ 63:0] wd_strb[DMA_ENTRIES];

  assign dma_wd_data = wd_data[dma_wd_entry];
  assign dma_wd_strb = wd_strb[dma_wd_entry];

  task automatic wait_beats(input int tag, input string what);
    repeat (DRAIN_CYCLES) begin
      if (comp_beats[tag] >= 2) break;
      @(posedge clk);
    end
    if (comp_beats[tag] != 2) fail($sformatf("%s: %0d CompData beats", what, comp_beats[tag]));
    if (comp_mixed[tag]) fail($sformatf("%s: CompData beats out of order", what));
  endtask

  task automatic expect_commit(input int idx, input int prior, input string what);
    repeat (4) begin
      if (wb_commits[idx] != prior) break;
      @(posedge clk);
    end
    if (wb_commits[idx] != prior + 1) begin
      fail($sformatf("%s: %0d commits of WB line %0d", what, wb_commits[idx] - prior, idx));
    end
  endtask

  // ==========================================================================
  // Operations of one tracker
  // ==========================================================================
  int sends_done = 0;
  int writes_done = 0;
  int atomics_done = 0;
  int atomic_errors = 0;
  int dma_writes_done = 0;
  int dma_full_writes = 0;
  int dma_reads_done = 0;
  int dma_errors = 0;
  int atomic_seen[6][8];

  task automatic op_send(input int id);
    logic [511:0] data;
    logic [  1:0] err;
    logic [  1:0] state;
    logic [  1:0] status;
    int           node;
    data = random_line();
    err  = ($urandom_range(0, 15) == 0) ? 2'($urandom_range(1, 3)) : 2'b00;
    fill(id, data, err);
    node              = $urandom_range(0, NUM_CORES - 1);
    state             = ($urandom_range(0, 1) == 0) ? `BHN_CS_S : `BHN_CS_E;
    status            = err[1] ? `BHN_ST_ERR : `BHN_ST_OK;
    comp_beats[id]    = 0;
    comp_mixed[id]    = 1'b0;
    snd_done_seen[id] = 1'b0;
    snd_send(id, node, id, state, status);
    while (!snd_done_seen[id]) @(posedge clk);
    wait_beats(id, $sformatf("send %0d", id));
    if (comp_node[id] != node || comp_state[id] != state || comp_status[id] != status)
      fail($sformatf("send %0d: CompData header", id));
    if (comp_data[id] != data) fail($sformatf("send %0d: data mismatch", id));
    sends_done++;
  endtask

  task automatic op_write(input int id);
    logic [511:0] data;
    int           idx;
    int           prior;
    data = random_line();
    wbl_take(idx);
    steer(id, idx, 1'b0);
    if ($urandom_range(0, 7) == 0) begin
      idle(0, 4);
      wbl_release(idx);
      wbl_free(idx);
      return;
    end
    prior             = wb_commits[idx];
    wb_expect[idx]    = data;
    wb_expect_on[idx] = 1'b1;
    dat_done_seen[id] = 1'b0;
    idle(0, 6);
    send_line(id, data);
    while (!dat_done_seen[id]) @(posedge clk);
    expect_commit(idx, prior, $sformatf("write %0d", id));
    wbl_free(idx);
    writes_done++;
  endtask

  task automatic op_atomic(input int id, input int aop, input int word, input int cas_hit,
                           input bit err);
    logic [511:0] data;
    logic [127:0] operand;
    logic [511:0] beat0_junk;
    logic [ 63:0] old_value;
    logic [511:0] expect_line;
    logic [  1:0] fill_err;
    int           node;
    int           tag;
    int           idx;
    int           prior;
    data      = random_line();
    operand   = random_line();
    old_value = data[word*64+:64];
    if (aop == 1 && cas_hit == 1) operand[63:0] = old_value;
    if (aop == 1 && cas_hit == 0 && operand[63:0] == old_value) operand[0] = !operand[0];
    beat0_junk        = random_line();
    beat0_junk[127:0] = operand;
    node              = $urandom_range(0, NUM_CORES - 1);
    tag               = ATOMIC_TAG + id;

    // Operand and line arrive in either order. The fill is queued before the
    // gap and awaited after the operand, not forked beside it, because a
    // nested fork in a task that runs in several threads at once sees one
    // shared copy of the task's variables in Verilator.
    steer(id, $urandom_range(0, WBB_LINES - 1), 1'b1);
    dat_done_seen[id] = 1'b0;
    fill_err          = err ? 2'($urandom_range(1, 3)) : 2'b00;
    fill_start(id, data, fill_err);
    idle(0, 10);
    send_line(id, {beat0_junk[511:256], beat0_junk[255:0]});
    fill_wait(id, fill_err);
    while (!dat_done_seen[id]) @(posedge clk);

    comp_beats[tag] = 0;
    comp_mixed[tag] = 1'b0;
    idx             = 0;
    prior           = 0;
    if (!err) begin
      wbl_take(idx);
      expect_line              = data;
      expect_line[word*64+:64] = atomic_model(aop, old_value, operand);
      prior                    = wb_commits[idx];
      wb_expect[idx]           = expect_line;
      wb_expect_on[idx]        = 1'b1;
      if (aop == 1 && old_value == operand[63:0]) cov_cas_hit++;
      if (aop == 1 && old_value != operand[63:0]) cov_cas_miss++;
    end
    lop_send(id, KIND_ATOMIC, err, aop, word, node, tag, err ? $urandom_range(0, WBB_LINES - 1
             ) : idx);
    while (!lop_done_seen[id]) @(posedge clk);
    if (!err) begin
      if (wb_commits[idx] != prior + 1) fail($sformatf("atomic %0d: no commit prior done", id));
      if (wb_expect_on[idx]) fail($sformatf("atomic %0d: line still expected", id));
      wbl_free(idx);
    end
    wait_beats(tag, $sformatf("atomic %0d", id));
    if (comp_node[tag] != node || comp_state[tag] != `BHN_CS_I ||
        comp_status[tag] != (err ? `BHN_ST_ERR : `BHN_ST_OK)) begin
      fail($sformatf("atomic %0d: CompData header", id));
    end
    if (comp_data[tag] != (err ? 512'd0 : {448'd0, old_value})) begin
      fail($sformatf(
           "atomic %0d op %0d word %0d: CompData %h, old value %h",
           id,
           aop,
           word,
           comp_data[tag][63:0],
           old_value
           ));
    end
    if (err) atomic_errors++;
    else atomic_seen[aop][word]++;
    atomics_done++;
  endtask

  task automatic op_dma_write(input int id, input int full, input bit err);
    logic [511:0] data;
    logic [511:0] line;
    logic [ 63:0] strb;
    logic [511:0] expect_line;
    int           entry;
    int           idx;
    int           ends;
    int           prior;
    dma_take(entry);
    data = random_line();
    line = random_line();
    case ($urandom_range(
        0, 3
    ))
      0:       strb = 64'hffff_ffff_0000_0000 >> (32 * $urandom_range(0, 1));
      1:       strb = 64'(1) << $urandom_range(0, 63);
      default: strb = {$urandom, $urandom};
    endcase
    if (full) strb = '1;
    wd_data[entry] = data;
    wd_strb[entry] = strb;
    if (!full) fill(id, line, err ? 2'($urandom_range(1, 3)) : 2'b00);
    idx   = 0;
    prior = 0;
    if (!err) begin
      wbl_take(idx);
      expect_line       = (data & strobe_bytes(strb)) | (line & ~strobe_bytes(strb));
      prior             = wb_commits[idx];
      wb_expect[idx]    = full ? data : expect_line;
      wb_expect_on[idx] = 1'b1;
    end
    ends = dma_ends[entry];
    lop_send(id, KIND_DMA_WRITE, err, 0, 0, 0, entry, idx);
    while (!lop_done_seen[id]) @(posedge clk);
    if (dma_ends[entry] != ends + 1)
      fail($sformatf("DMA write %0d: %0d ends", id, dma_ends[entry] - ends));
    if (dma_end_error[entry] != err)
      fail($sformatf("DMA write %0d: end error %0d", id, dma_end_error[entry]));
    if (!err) begin
      if (wb_commits[idx] != prior + 1) fail($sformatf("DMA write %0d: no commit", id));
      wbl_free(idx);
    end
    dma_taken[entry] = 1'b0;
    if (err) dma_errors++;
    if (full) dma_full_writes++;
    dma_writes_done++;
  endtask

  task automatic op_dma_read(input int id, input bit err);
    logic [511:0] line;
    int           entry;
    int           ends;
    dma_take(entry);
    line = random_line();
    fill(id, line, err ? 2'($urandom_range(1, 3)) : 2'b00);
    ends             = dma_ends[entry];
    dma_beats[entry] = 0;
    lop_send(id, KIND_DMA_READ, err, 0, 0, 0, entry, $urandom_range(0, WBB_LINES - 1));
    while (!lop_done_seen[id]) @(posedge clk);
    if (dma_beats[entry] != 2) fail($sformatf("DMA read %0d: %0d beats", id, dma_beats[entry]));
    if (dma_ends[entry] != ends + 1)
      fail($sformatf("DMA read %0d: %0d ends", id, dma_ends[entry] - ends));
    if (dma_end_error[entry] != err)
      fail($sformatf("DMA read %0d: end error %0d", id, dma_end_error[entry]));
    if (dma_data[entry] != line) fail($sformatf("DMA read %0d: data mismatch", id));
    dma_taken[entry] = 1'b0;
    if (err) dma_errors++;
    dma_reads_done++;
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic tracker_thread(input int id);
    int kind;
    repeat (OPS) begin
      idle(0, 4);
      kind = $urandom_range(0, 11);
      if (kind < 3) op_send(id);
      else if (kind < 5) op_write(id);
      else if (kind < 8)
        op_atomic(id, $urandom_range(0, 5), $urandom_range(0, 7), $urandom_range(0, 1),
                  $urandom_range(0, 11) == 0);
      else if (kind < 10) op_dma_write(id, $urandom_range(0, 2) == 0, $urandom_range(0, 11) == 0);
      else op_dma_read(id, $urandom_range(0, 11) == 0);
    end
  endtask

  // Every operation at every word, CAS both ways, while the other trackers
  // keep sends and writes going.
  bit stream_on;

  task automatic directed_phase();
    int combos[$];
    for (int aop = 0; aop < 6; aop++) begin
      for (int word = 0; word < 8; word++) begin
        combos.push_back(aop * 16 + word * 2);
        if (aop == 1) combos.push_back(aop * 16 + word * 2 + 1);
      end
    end
    stream_on = 1'b1;
    fork
      begin
        for (int t = TRACKERS / 2; t < TRACKERS; t++) begin
          automatic int id = t;
          fork
            while (stream_on) begin
              if ($urandom_range(0, 1) == 0) op_send(id);
              else op_write(id);
            end
          join_none
        end
        wait fork;
      end
      begin
        while (combos.size() != 0) begin
          fork
            begin
              for (int i = 0; i < TRACKERS / 2 && combos.size() != 0; i++) begin
                automatic int code = combos.pop_front();
                automatic int id = i;
                fork
                  op_atomic(id, code / 16, (code / 2) % 8, code % 2, 1'b0);
                join_none
              end
              wait fork;
            end
          join
        end
        stream_on = 1'b0;
      end
    join
  endtask

  // Write-back lines back to back on inbound DAT while far atomics and DMA
  // writes run, so their results wait for the limit and then hold DAT.
  task automatic flood_line(input int tag);
    logic [511:0] data;
    int           idx;
    int           prior;
    while (flood_on) begin
      data = random_line();
      wbl_take(idx);
      steer(tag, idx, 1'b0);
      prior              = wb_commits[idx];
      wb_expect[idx]     = data;
      wb_expect_on[idx]  = 1'b1;
      dat_done_seen[tag] = 1'b0;
      dat_q.push_back(make_dat($urandom_range(0, NUM_CORES - 1), tag, 0, data[255:0]));
      dat_q.push_back(make_dat($urandom_range(0, NUM_CORES - 1), tag, 1, data[511:256]));
      while (!dat_done_seen[tag]) @(posedge clk);
      expect_commit(idx, prior, $sformatf("flood %0d", tag));
      wbl_free(idx);
    end
  endtask

  task automatic flood_phase();
    int holds_before;
    int wait_before;
    holds_before    = dat_holds;
    wait_before     = result_wait_max;
    result_wait_max = 0;
    flood_on        = 1'b1;
    fork
      begin
        for (int k = 0; k < FLOOD_LINES; k++) begin
          automatic int tag = TRACKERS / 2 + k;
          fork
            flood_line(tag);
          join_none
        end
        wait fork;
      end
      begin
        repeat (40) @(posedge clk);
        for (int k = 0; k < FLOOD_OPS; k++) begin
          automatic int id = k % (TRACKERS / 2);
          case (k % 3)
            0: op_dma_write(id, 1, 1'b0);
            1: op_dma_write(id, 0, 1'b0);
            default:
            op_atomic(id, $urandom_range(0, 5), $urandom_range(0, 7), $urandom_range(0, 1), 1'b0);
          endcase
        end
        flood_on = 1'b0;
      end
    join
    $display("unbroken DAT: %0d of %0d cycles with a flit, %0d cycles lost, %0d holds,",
             flood_dat_cycles, flood_cycles, flood_lost, dat_holds - holds_before);
    $display("  results outstanding at most %0d cycles (bound %0d)", result_wait_max,
             LOP_RESULT_BOUND);
    if (dat_holds == holds_before) fail("unbroken DAT never made a line operation hold it");
    if (flood_dat_cycles * 10 < flood_cycles * 9) fail("inbound DAT was not unbroken");
    if (wait_before > result_wait_max) result_wait_max = wait_before;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    directed_phase();
    for (int aop = 0; aop < 6; aop++) begin
      for (int word = 0; word < 8; word++) begin
        if (atomic_seen[aop][word] == 0)
          fail($sformatf("atomic op %0d word %0d not run", aop, word));
      end
    end
    if (cov_cas_hit < 8 || cov_cas_miss < 8) fail("CAS hit and miss not run at every word");
    $display("directed phase: %0d atomics, %0d sends, %0d writes, cycle %0d", atomics_done,
             sends_done, writes_done, cycle);

    if (FLOOD_LINES >= 4) flood_phase();
    else $display("unbroken DAT phase not run: %0d write-back lines", WBB_LINES);

    // Random phase
    fork
      begin
        for (int t = 0; t < TRACKERS; t++) begin
          automatic int id = t;
          fork
            tracker_thread(id);
          join_none
        end
        wait fork;
      end
      begin
        repeat (2000) @(posedge clk);
        fill_gaps = 1'b1;
      end
    join_any
    wait fork;

    repeat (20) @(posedge clk);
    foreach (wb_expect_on[i])
    if (wb_expect_on[i]) fail($sformatf("WB line %0d never committed", i));
    if (u_xfer.u_lineop.op_valid_reg) fail("line operation still held");
    if (u_xfer.st_valid_reg != 0) fail("steering entries still valid");

    $display("sends %0d writes %0d atomics %0d (errors %0d, CAS hit %0d miss %0d)", sends_done,
             writes_done, atomics_done, atomic_errors, cov_cas_hit, cov_cas_miss);
    $display("DMA writes %0d (full %0d) reads %0d errors %0d, cycles %0d", dma_writes_done,
             dma_full_writes, dma_reads_done, dma_errors, cycle);
    $display(
        "cycles with: read port contention %0d, atomic waiting for queue room %0d (longest %0d)",
        cov_port_contend, cov_lop_queue_wait, lop_wait_max);
    $display(
        "  line write behind DAT %0d, commit behind DAT %0d, queue full %0d, DAT in back to back %0d",
        cov_wbw_wait, cov_commit_wait, cov_queue_full, cov_dat_full_rate);
    // An output stall lasts at most 40 cycles, and a line operation must
    // get the read port soon after the queue drains.
    if (lop_wait_max > LOP_WAIT_LIMIT)
      fail($sformatf("line operation waited %0d cycles for the read port", lop_wait_max));
    if (result_wait_max > LOP_RESULT_BOUND)
      fail($sformatf("line operation results outstanding %0d cycles", result_wait_max));
    if (cov_port_contend == 0 || cov_wbw_wait == 0 || cov_queue_full == 0 || cov_dat_full_rate == 0)
      fail("an overlap case was never reached");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
