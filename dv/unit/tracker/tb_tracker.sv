// ============================================================================
// tb_tracker.sv : tracker unit testbench with behavioural neighbours
// ============================================================================
`include "bhn_defs.vh"

// The model keeps its bookkeeping in int and compares it with the sized
// protocol constants, so width warnings are turned off for this file.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_tracker;

  // ==========================================================================
  // Build
  // ==========================================================================
  parameter NUM_CORES = 4;
  parameter SETS = 2;
  parameter WAYS = 2;
  parameter TRACKERS = 4;
  parameter RQ_ENTRIES = 2;
  parameter ACK_ENTRIES = 2;
  parameter EVB_ENTRIES = 2;
  parameter WBB_LINES = 2;
  parameter DIR_BANKS = 1;
  parameter DMA_ENTRIES = 4;

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam EVB_W = (EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1;
  localparam WBL_W = (WBB_LINES > 1) ? $clog2(WBB_LINES) : 1;
  localparam BANK_W = (DIR_BANKS > 1) ? $clog2(DIR_BANKS) : 1;
  localparam DMA_W = (DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1;
  localparam LINE_W = `BHN_LINE_W;
  localparam PLACES = TRACKERS + RQ_ENTRIES;

  // Line pool
  localparam SETS_USED = (SETS < 4) ? SETS : 4;
  localparam LINES = 3 * SETS_USED + 2;
  localparam MAX_REQUESTS = 256;

  // Core cache states
  localparam int C_I = 0;
  localparam int C_S = 1;
  localparam int C_E = 2;
  localparam int C_M = 3;

  // Request progress
  localparam int R_FREE = 0;
  localparam int R_SENT = 1;
  localparam int R_RETRIED = 2;
  localparam int R_ACTIVE = 3;
  localparam int R_DONE = 4;

  // Expected outcome after D3
  localparam int X_NONE = 0;
  localparam int X_DATA = 1;
  localparam int X_SNOOP = 2;
  localparam int X_COMP = 3;
  localparam int X_DBID = 4;
  localparam int X_ERR = 5;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic trk_req_valid, trk_req_ready, trk_req_granted;
  logic [`BHN_RC_W-1:0] trk_req_class;
  logic [CORE_W-1:0] trk_req_src;
  logic [`BHN_TAG_W-1:0] trk_req_tag;
  logic [`BHN_ADDR_W-1:0] trk_req_addr;
  logic crt_valid, crt_ready;
  logic [CORE_W-1:0] crt_src;
  logic cack_valid;
  logic [CORE_W-1:0] cack_src;
  logic [LINE_W-1:0] cack_line;
  logic rsp_trk_valid, rsp_trk_ready;
  logic [`BHN_RSP_W-1:0] rsp_trk_flit;
  logic iss_valid, iss_ready;
  logic [TRK_W-1:0] iss_id;
  logic [`BHN_RC_W-1:0] iss_class;
  logic [CORE_W-1:0] iss_src;
  logic [`BHN_ADDR_W-1:0] iss_addr;
  logic [2:0] blk_set_valid;
  logic [3*SET_W-1:0] blk_set;
  logic blk_bank_valid;
  logic [BANK_W-1:0] blk_bank;
  logic d3_valid, d3_replay, d3_fail, d3_snp_valid, d3_need_wbl, d3_data_mem, d3_data_none;
  logic d3_wb_accept, d3_need_ack, d3_lock;
  logic [TRK_W-1:0] d3_id;
  logic [WAY_W-1:0] d3_way;
  logic [2:0] d3_snp_op;
  logic [NUM_CORES-1:0] d3_snp_tgt;
  logic [CORE_W-1:0] d3_owner;
  logic [1:0] d3_grant, d3_status;
  logic [TRACKERS-1:0] lock_valid;
  logic [TRACKERS*SET_W-1:0] lock_set;
  logic [TRACKERS*WAY_W-1:0] lock_way;
  logic [ACK_ENTRIES-1:0] alock_valid;
  logic [ACK_ENTRIES*SET_W-1:0] alock_set;
  logic [ACK_ENTRIES*WAY_W-1:0] alock_way;
  logic snp_cmd_valid, snp_cmd_ready, snp_cmd_dirty_ok;
  logic [TRK_W-1:0] snp_cmd_id;
  logic [2:0] snp_cmd_op;
  logic [NUM_CORES-1:0] snp_cmd_tgt;
  logic [`BHN_ADDR_W-1:0] snp_cmd_addr;
  logic [CORE_W-1:0] snp_cmd_rq_node;
  logic [`BHN_TAG_W-1:0] snp_cmd_rq_tag;
  logic snp_done_valid, snp_done_fwd, snp_done_dirty;
  logic [TRK_W-1:0] snp_done_id;
  logic [EVB_ENTRIES-1:0] evb_valid;
  logic [EVB_ENTRIES*LINE_W-1:0] evb_line;
  logic evb_new_valid, evb_end_valid;
  logic [EVB_W-1:0] evb_new_id, evb_end_id;
  logic [LINE_W-1:0] evb_new_line;
  logic mrd_valid, mrd_ready, mrd_done_valid, mrd_done_err;
  logic [TRK_W-1:0] mrd_id, mrd_done_id;
  logic [LINE_W-1:0] mrd_line;
  logic wbl_req_valid, wbl_req_ready, wbl_rel_valid, steer_valid;
  logic [LINE_W-1:0] wbl_req_line, steer_line;
  logic [WBL_W-1:0] wbl_idx, wbl_rel_idx, steer_wbl;
  logic [`BHN_TAG_W-1:0] steer_tag;
  logic dat_done_valid;
  logic [`BHN_TAG_W-1:0] dat_done_tag;
  logic snd_valid, snd_ready, snd_done_valid;
  logic [TRK_W-1:0] snd_id, snd_done_id;
  logic [CORE_W-1:0] snd_node;
  logic [`BHN_TAG_W-1:0] snd_tag;
  logic [1:0] snd_state, snd_status;
  logic err_valid;
  logic [3:0] err_code;
  logic [5:0] err_node;
  logic [1:0] err_chan;
  logic [`BHN_ADDR_W-1:0] err_addr;
  logic cnt_fill, cnt_retry;

  // Atomic, DMA and line operation ports unused
  wire [2:0]             trk_req_atomic_op = 3'd0;
  wire                   dma_req_valid     = 1'b0;
  wire                   dma_req_ready;
  wire                   dma_req_write     = 1'b0;
  wire                   dma_req_full      = 1'b0;
  wire [DMA_W-1:0]       dma_req_entry     = '0;
  wire [`BHN_ADDR_W-1:0] dma_req_addr      = '0;
  wire                   steer_opnd;
  wire                   lop_valid;
  wire                   lop_ready         = 1'b1;
  wire [TRK_W-1:0]       lop_id;
  wire [1:0]             lop_kind;
  wire                   lop_err;
  wire [2:0]             lop_aop;
  wire [2:0]             lop_word;
  wire [CORE_W-1:0]      lop_node;
  wire [`BHN_TAG_W-1:0]  lop_tag;
  wire [WBL_W-1:0]       lop_wbl;
  wire                   lop_done_valid    = 1'b0;
  wire [TRK_W-1:0]       lop_done_id       = '0;

  `include "tracker_dut.svh"

  // ==========================================================================
  // Model state
  // ==========================================================================
  int cycle = 0;
  int errors = 0;
  int phase = 0;

  // Knobs
  int p_issue_stall = 10;  // percent of cycles the pipeline refuses
  int p_ready_stall = 15;  // percent of cycles a neighbour refuses
  int p_replay = 8;
  int p_evict = 50;
  int p_new_req = 60;
  int p_mem_err = 3;
  int ack_delay_max = 30;
  int mem_latency_min = 5;
  int mem_latency_max = 30;
  int p_send_done_delay = 2;
  int p_tx = 25;  // percent of new requests that are transactional
  int p_tx_lose = 15;  // percent of transactional lookups that lose
  // Set to 1 when an eviction entry leaves evb_valid in its end pulse cycle
  int evb_drop_at_end = -1;
  int t_accept_last = 0;
  int t_mrd_last = 0;
  int t_mrd_done_last = 0;
  int t_snd_last = 0;
  bit gen_enable = 0;
  bit hold_issue = 0;
  bit hold_rsp = 0;
  bit strict_grant_order = 0;

  // Directory, with state 0 for I, 1 for S and 2 for E
  int dir_state[LINES];
  int dir_owner[LINES];
  bit [NUM_CORES-1:0] dir_sharers[LINES];

  // Cores
  int cache[NUM_CORES][LINES];
  int cache_version[NUM_CORES][LINES];
  bit busy[NUM_CORES][LINES];
  int owed[NUM_CORES];
  int credits[NUM_CORES];
  int outstanding[NUM_CORES];

  // Memory
  int mem_version[LINES];
  int next_version = 1;
  bit evb_write_pending[LINES];
  int evb_write_version[LINES];

  // Requests, indexed by tag
  int r_state[MAX_REQUESTS];
  int r_core[MAX_REQUESTS];
  int r_line[MAX_REQUESTS];
  int r_class[MAX_REQUESTS];
  bit r_granted[MAX_REQUESTS];
  logic [`BHN_ADDR_W-1:0] r_addr[MAX_REQUESTS];
  bit r_plain[MAX_REQUESTS];
  bit r_batch[MAX_REQUESTS];
  bit r_alone[MAX_REQUESTS];
  int r_d3_cycle[MAX_REQUESTS];
  int r_seq[MAX_REQUESTS];
  int r_tracker[MAX_REQUESTS];
  bit r_issued[MAX_REQUESTS];
  bit r_known_alloc[MAX_REQUESTS];
  int r_expect[MAX_REQUESTS];
  int r_grant[MAX_REQUESTS];
  int r_status[MAX_REQUESTS];
  int r_cache_state[MAX_REQUESTS];
  bit r_need_ack[MAX_REQUESTS];
  bit r_ack_sent[MAX_REQUESTS];
  bit r_final[MAX_REQUESTS];
  bit r_locked[MAX_REQUESTS];
  bit r_tx_lose[MAX_REQUESTS];
  bit r_tx_failed[MAX_REQUESTS];
  int r_lock_set[MAX_REQUESTS];
  int r_lock_way[MAX_REQUESTS];
  int r_snoop_op[MAX_REQUESTS];
  bit r_fwd_possible[MAX_REQUESTS];
  int r_err_expect[MAX_REQUESTS];
  int seq_counter = 0;
  int tracker_request_slot = -1;

  // Tracker id to request
  int tracker_owner[TRACKERS];

  // Pipeline stand-in, stages 1 to 3
  bit pipe_valid[4];
  int pipe_id[4];
  int pipe_set[4];
  bit issue_taken;
  int issue_taken_id;
  int issue_taken_set;

  // Eviction buffer stand-in
  bit evb_live[EVB_ENTRIES];
  int evb_line_index[EVB_ENTRIES];
  int evb_due[EVB_ENTRIES];
  bit evb_dirty[EVB_ENTRIES];
  bit evb_new_now;
  int force_victim = -1;
  int n_line_reads[LINES];
  int evb_new_slot;

  // Memory reads by tracker
  bit rd_out[TRACKERS];
  int rd_line_index[TRACKERS];
  int read_due[TRACKERS];
  int rd_version[TRACKERS];
  bit read_defer[TRACKERS];
  int lb_line_index[TRACKERS];
  int lb_version[TRACKERS];
  bit lb_err[TRACKERS];

  // Snoops by tracker
  bit snoop_out[TRACKERS];
  int snoop_due[TRACKERS];
  bit snoop_fwd[TRACKERS];
  bit snoop_dirty[TRACKERS];
  bit snoop_dirty_ok[TRACKERS];

  // Sends, write data, CompAcks
  bit send_out[TRACKERS];
  int send_due[TRACKERS];
  int write_data_due[MAX_REQUESTS];
  bit write_data_out[MAX_REQUESTS];
  int ack_due[MAX_REQUESTS];
  bit ack_out[MAX_REQUESTS];

  // Write-back lines
  bit wbl_busy[WBB_LINES];
  bit steer_seen[256];
  int steer_wbl_of[256];
  int steer_line_index[256];

  // Fill phase grant order
  int grant_queue_place[$];
  int gq_count[NUM_CORES];

  // Expected error events
  int expected_err_code[$];
  int expected_err_node[$];
  int expected_err_chan[$];

  // Credit returns to send
  int credit_return_queue[$];

  // Admitted requests in order
  int admitted[$];

  // Counters
  int n_alloc = 0;
  int n_retry = 0;
  int n_grant = 0;
  int n_fill = 0;
  int n_fill_pulses = 0;
  int n_retry_pulses = 0;
  int n_done = 0;
  int n_replay = 0;
  int n_evict = 0;
  int n_evict_early = 0;
  int n_park_ack = 0;
  int n_stale_drop = 0;
  int n_credit_return = 0;
  int n_ack_full = 0;
  int n_fwd = 0;
  int n_dbid = 0;
  int n_upgrade_fail = 0;
  int n_mem_err = 0;
  int n_tx_fail = 0;
  int n_tx_fail_early = 0;
  int n_tx_reg_ok = 0;
  int n_tx_data = 0;
  int cov_park_trk = 0;
  int cov_park_ack = 0;
  int cov_park_evb = 0;
  int cov_ready_to_park = 0;
  int cov_pipe_to_park = 0;
  int cov_redirect_ack = 0;
  int cov_redirect_evb = 0;
  int cov_shadow = 0;
  int cov_acked_early = 0;
  int cov_late_ack = 0;
  int cov_ack_gone = 0;
  int cov_granted_to_queue = 0;
  int cov_granted_admit = 0;
  int cov_queue_full = 0;
  int cov_queue_alloc = 0;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [`BHN_ADDR_W-1:0] line_addr(int l);
    logic [`BHN_ADDR_W-1:0] a;
    a = '0;
    a[9+:SET_W] = SET_W'(l % SETS_USED);
    a[`BHN_ADDR_W-1:9+SET_W] = (`BHN_ADDR_W - 9 - SET_W)'(l / SETS_USED + 1);
    return a;
  endfunction

  function automatic int line_set(int l);
    return l % SETS_USED;
  endfunction

  function automatic int line_way(int l);
    return (l / SETS_USED) % WAYS;
  endfunction

  `include "tracker_helpers.svh"

  function automatic bit line_done(int r);
    return (r_state[r] == R_DONE) || (r_state[r] == R_FREE);
  endfunction

  // A request no longer holds its line once its final answer is out and
  // its CompAck, if any, has been sent.
  function automatic bit released(int r);
    if (r_state[r] != R_ACTIVE) return 1;
    // A Comp waiting in the tracker's completion or output register is
    // already final.
    if (!r_final[r] && !(rsp_trk_valid && rsp_trk_flit[`BHN_RSP_OP] == `BHN_RSP_COMP &&
        rsp_trk_flit[`BHN_RSP_TAG] == `BHN_TAG_W'(r)) &&
        !(u_dut.u_rsp.comp_valid_reg && u_dut.u_rsp.comp_op_reg == `BHN_RSP_COMP &&
          u_dut.u_rsp.comp_tag_reg == `BHN_TAG_W'(r)))
      return 0;
    if (r_need_ack[r] && !r_ack_sent[r]) return 0;
    return 1;
  endfunction

  function automatic bit is_read(int request_class);
    return (request_class == `BHN_RC_READ_SHARED) || (request_class == `BHN_RC_READ_UNIQUE) ||
        (request_class == `BHN_RC_TX_READ_SH) || (request_class == `BHN_RC_TX_READ_UN);
  endfunction

  // Upgrade and the registrations carry no data and are answered by Comp
  function automatic bit is_dataless(int request_class);
    return (request_class == `BHN_RC_UPGRADE) || (request_class == `BHN_RC_TX_REG_READ) ||
        (request_class == `BHN_RC_TX_REG_WRITE);
  endfunction

  function automatic bit is_tx(int request_class);
    return (request_class == `BHN_RC_TX_READ_SH) || (request_class == `BHN_RC_TX_READ_UN) ||
        (request_class == `BHN_RC_TX_REG_READ) || (request_class == `BHN_RC_TX_REG_WRITE);
  endfunction

  function automatic bit is_shared_read(int request_class);
    return (request_class == `BHN_RC_READ_SHARED) || (request_class == `BHN_RC_TX_READ_SH);
  endfunction

  task automatic finish_request(int r);
    r_state[r] = R_DONE;
    busy[r_core[r]][r_line[r]] = 0;
    outstanding[r_core[r]]--;
    n_done++;
  endtask

  task automatic maybe_finish(int r);
    if (r_state[r] == R_ACTIVE && r_final[r] && !(r_need_ack[r] && !r_ack_sent[r]) && !write_data_out[r]) begin
      finish_request(r);
    end
  endtask

  // ==========================================================================
  // Directory decision at D3
  // ==========================================================================
  task automatic decide(int r, int id);
    int l;
    int c;
    bit [NUM_CORES-1:0] others;
    bit named;
    l = r_line[r];
    c = r_core[r];
    others = dir_sharers[l] & ~(NUM_CORES'(1) << c);
    named = dir_sharers[l][c];

    d3_valid = 1'b1;
    d3_id = TRK_W'(id);
    d3_replay = 1'b0;
    d3_fail = 1'b0;
    d3_way = WAY_W'(line_way(l));
    d3_snp_op = 3'd0;
    d3_snp_valid = 1'b0;
    d3_snp_tgt = '0;
    d3_owner = CORE_W'(dir_owner[l]);
    d3_need_wbl = 1'b0;
    d3_data_mem = 1'b0;
    d3_data_none = 1'b0;
    d3_grant = `BHN_CS_I;
    d3_status = `BHN_ST_OK;
    d3_wb_accept = 1'b0;
    d3_need_ack = 1'b0;
    d3_lock = 1'b0;

    r_grant[r] = `BHN_CS_I;
    r_status[r] = `BHN_ST_OK;
    r_cache_state[r] = `BHN_CS_I;
    r_need_ack[r] = 1'b0;
    r_fwd_possible[r] = 1'b0;
    r_snoop_op[r] = -1;

    // A transactional requester that loses its conflict fails, and the entry is unchanged.
    if (is_tx(r_class[r]) && (chance(p_tx_lose) || r_tx_lose[r])) begin
      r_expect[r] = X_COMP;
      r_status[r] = `BHN_ST_FAIL;
      r_tx_failed[r] = 1'b1;
      d3_status = `BHN_ST_FAIL;
      d3_data_none = 1'b1;
      n_tx_fail++;
      if (is_read(r_class[r]) && (rd_out[id] || lb_line_index[id] == l)) n_tx_fail_early++;
    end else
      case (r_class[r])
        `BHN_RC_READ_SHARED, `BHN_RC_READ_UNIQUE, `BHN_RC_TX_READ_SH, `BHN_RC_TX_READ_UN: begin
          d3_need_ack = 1'b1;
          d3_lock = 1'b1;
          r_need_ack[r] = 1'b1;
          if (dir_state[l] == 0 || others == '0) begin
            r_expect[r] = X_DATA;
            r_grant[r] = `BHN_CS_E;
            d3_data_mem = 1'b1;
            dir_state[l] = 2;
            dir_owner[l] = c;
            dir_sharers[l] = NUM_CORES'(1) << c;
          end else if (dir_state[l] == 1) begin
            if (is_shared_read(r_class[r])) begin
              r_expect[r] = X_DATA;
              r_grant[r] = `BHN_CS_S;
              d3_data_mem = 1'b1;
              dir_sharers[l] = dir_sharers[l] | (NUM_CORES'(1) << c);
            end else begin
              r_expect[r] = X_SNOOP;
              r_grant[r] = `BHN_CS_E;
              r_snoop_op[r] = `BHN_SNP_INV;
              d3_snp_valid = 1'b1;
              d3_snp_op = `BHN_SNP_INV;
              d3_snp_tgt = others;
              d3_data_mem = 1'b1;
              dir_state[l] = 2;
              dir_owner[l] = c;
              dir_sharers[l] = NUM_CORES'(1) << c;
            end
          end else begin
            r_expect[r] = X_SNOOP;
            r_fwd_possible[r] = 1'b1;
            d3_snp_valid = 1'b1;
            d3_need_wbl = 1'b1;
            d3_snp_tgt = NUM_CORES'(1) << dir_owner[l];
            if (is_shared_read(r_class[r])) begin
              r_grant[r] = `BHN_CS_S;
              r_snoop_op[r] = `BHN_SNP_FWD_SHARED;
              d3_snp_op = `BHN_SNP_FWD_SHARED;
              dir_state[l] = 1;
              dir_sharers[l] = dir_sharers[l] | (NUM_CORES'(1) << c);
            end else begin
              r_grant[r] = `BHN_CS_E;
              r_snoop_op[r] = `BHN_SNP_FWD_UNIQUE;
              d3_snp_op = `BHN_SNP_FWD_UNIQUE;
              dir_owner[l] = c;
              dir_sharers[l] = NUM_CORES'(1) << c;
            end
          end
          d3_grant = 2'(r_grant[r]);
        end

        `BHN_RC_TX_REG_READ: begin
          d3_data_none = 1'b1;
          r_expect[r]  = X_COMP;
          if (dir_state[l] != 0 && named) begin
            r_need_ack[r] = 1'b1;
            d3_need_ack = 1'b1;
            d3_lock = 1'b1;
            d3_grant = 2'(dir_state[l] == 2 ? `BHN_CS_E : `BHN_CS_S);
            n_tx_reg_ok++;
          end else begin
            r_status[r] = `BHN_ST_FAIL;
            d3_status   = `BHN_ST_FAIL;
            n_upgrade_fail++;
          end
        end

        `BHN_RC_UPGRADE, `BHN_RC_TX_REG_WRITE: begin
          if (dir_state[l] != 0 && named) begin
            r_need_ack[r] = 1'b1;
            d3_need_ack = 1'b1;
            d3_lock = 1'b1;
            d3_grant = `BHN_CS_E;
            r_cache_state[r] = `BHN_CS_E;
            d3_data_none = 1'b1;
            if (r_class[r] == `BHN_RC_TX_REG_WRITE) n_tx_reg_ok++;
            if (others != '0) begin
              r_expect[r] = X_SNOOP;
              r_snoop_op[r] = `BHN_SNP_INV;
              d3_snp_valid = 1'b1;
              d3_snp_op = `BHN_SNP_INV;
              d3_snp_tgt = others;
            end else begin
              r_expect[r] = X_COMP;
            end
            dir_state[l]   = 2;
            dir_owner[l]   = c;
            dir_sharers[l] = NUM_CORES'(1) << c;
          end else begin
            r_expect[r] = X_COMP;
            r_status[r] = `BHN_ST_FAIL;
            d3_status = `BHN_ST_FAIL;
            d3_data_none = 1'b1;
            n_upgrade_fail++;
          end
        end

        default: begin
          // WriteBack and WriteClean
          d3_data_none = 1'b1;
          if (dir_state[l] == 2 && dir_owner[l] == c) begin
            r_expect[r] = X_DBID;
            d3_wb_accept = 1'b1;
            d3_lock = (r_class[r] == `BHN_RC_WRITE_CLEAN);
            if (r_class[r] == `BHN_RC_WRITE_BACK) begin
              dir_state[l]   = 0;
              dir_sharers[l] = '0;
            end
          end else begin
            r_expect[r] = X_COMP;
            if (r_class[r] == `BHN_RC_WRITE_BACK) begin
              dir_sharers[l] = dir_sharers[l] & ~(NUM_CORES'(1) << c);
              if (dir_sharers[l] == '0) dir_state[l] = 0;
            end
          end
        end
      endcase

    r_locked[r]   = d3_lock;
    r_d3_cycle[r] = cycle;
    r_lock_set[r] = line_set(l);
    r_lock_way[r] = line_way(l);
  endtask

  // Same-set eviction at a read's D3
  task automatic try_evict(int requested_line, int forced);
    int candidates[$];
    int slot;
    int v;
    bit locked;
    slot = -1;
    for (int e = 0; e < EVB_ENTRIES; e++) begin
      if (!evb_live[e] && slot < 0) slot = e;
    end
    if (slot < 0) return;
    for (int l = 0; l < LINES; l++) begin
      if (forced >= 0 && l != forced) continue;
      if (forced < 0 && (l == requested_line || line_set(
              l
          ) != line_set(
              requested_line
          ) || dir_state[l] == 0))
        continue;
      locked = 0;
      for (int t = 0; t < TRACKERS; t++) begin
        if (lock_valid[t] && lock_set[t*SET_W+:SET_W] == SET_W'(line_set(
                l
            )) && lock_way[t*WAY_W+:WAY_W] == WAY_W'(line_way(
                l
            )))
          locked = 1;
      end
      for (int a = 0; a < ACK_ENTRIES; a++) begin
        if (alock_valid[a] && alock_set[a*SET_W+:SET_W] == SET_W'(line_set(
                l
            )) && alock_way[a*WAY_W+:WAY_W] == WAY_W'(line_way(
                l
            )))
          locked = 1;
      end
      for (int e = 0; e < EVB_ENTRIES; e++) begin
        if (evb_live[e] && evb_line_index[e] == l) locked = 1;
      end
      if (!locked) candidates.push_back(l);
    end
    if (candidates.size() == 0) return;
    v = candidates[$urandom_range(candidates.size()-1)];

    // Early reads of the victim
    for (int t = 0; t < TRACKERS; t++) begin
      if (rd_out[t] && rd_line_index[t] == v) n_evict_early++;
    end

    evb_live[slot] = 1;
    evb_line_index[slot] = v;
    evb_due[slot] = cycle + ((forced >= 0) ? 40 : 4) + $urandom_range(30);
    evb_dirty[slot] = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (cache[c][v] == C_M) begin
        evb_dirty[slot] = 1;
        evb_write_pending[v] = 1;
        evb_write_version[v] = cache_version[c][v];
      end
      cache[c][v] = C_I;
    end
    dir_state[v] = 0;
    dir_sharers[v] = '0;
    evb_new_valid = 1'b1;
    evb_new_id = EVB_W'(slot);
    evb_new_line = line_addr(v) [`BHN_ADDR_W-1:6];
    evb_new_now = 1;
    evb_new_slot = slot;
    n_evict++;
  endtask

  // ==========================================================================
  // Request generation
  // ==========================================================================
  function automatic int free_slot();
    for (int k = 0; k < MAX_REQUESTS; k++) begin
      int r;
      r = (seq_counter + k) % MAX_REQUESTS;
      if (r_state[r] == R_FREE || r_state[r] == R_DONE) return r;
    end
    return -1;
  endfunction

  task automatic present(int r);
    trk_req_valid = 1'b1;
    trk_req_class = `BHN_RC_W'(r_class[r]);
    trk_req_src = CORE_W'(r_core[r]);
    trk_req_tag = `BHN_TAG_W'(r);
    r_addr[r] = line_addr(r_line[r]) | `BHN_ADDR_W'($urandom_range(63) & 6'h38);
    trk_req_addr = r_addr[r];
    trk_req_granted = r_granted[r];
    tracker_request_slot = r;
  endtask

  int present_queue[$];

  task automatic new_request(int c, int l, int request_class);
    int r;
    r = free_slot();
    if (r < 0) return;
    r_state[r] = R_SENT;
    r_core[r] = c;
    r_line[r] = l;
    r_class[r] = request_class;
    r_granted[r] = 0;
    r_tracker[r] = -1;
    r_issued[r] = 0;
    r_known_alloc[r] = 0;
    r_expect[r] = X_NONE;
    r_need_ack[r] = 0;
    r_ack_sent[r] = 0;
    r_final[r] = 0;
    r_locked[r] = 0;
    r_tx_lose[r] = 0;
    r_tx_failed[r] = 0;
    r_err_expect[r] = 0;
    r_plain[r] = 0;
    r_batch[r] = 0;
    r_alone[r] = 0;
    r_d3_cycle[r] = 0;
    write_data_out[r] = 0;
    ack_out[r] = 0;
    busy[c][l] = 1;
    outstanding[c]++;
    present_queue.push_back(r);
  endtask

  task automatic pick_request();
    int c;
    int l;
    int request_class;
    if (present_queue.size() > 0) begin
      present(present_queue.pop_front());
      return;
    end
    // Granted resends first
    for (int k = 0; k < MAX_REQUESTS; k++) begin
      if (r_state[k] == R_RETRIED && !r_plain[k] && credits[r_core[k]] > 0) begin
        credits[r_core[k]]--;
        r_granted[k] = 1;
        r_state[k]   = R_SENT;
        present(k);
        return;
      end
    end
    for (int k = 0; k < MAX_REQUESTS; k++) begin
      if (r_state[k] == R_RETRIED && r_plain[k] && chance(5)) begin
        r_plain[k]   = 0;
        r_granted[k] = 0;
        r_state[k]   = R_SENT;
        present(k);
        return;
      end
    end
    if (!gen_enable || !chance(p_new_req)) return;
    c = $urandom_range(NUM_CORES - 1);
    l = $urandom_range(LINES - 1);
    if (busy[c][l] || outstanding[c] >= 3) return;
    if (chance(p_tx)) begin
      case (cache[c][l])
        C_I: request_class = chance(50) ? `BHN_RC_TX_READ_SH : `BHN_RC_TX_READ_UN;
        C_M: request_class = `BHN_RC_TX_REG_READ;
        default: request_class = chance(50) ? `BHN_RC_TX_REG_READ : `BHN_RC_TX_REG_WRITE;
      endcase
      new_request(c, l, request_class);
      return;
    end
    case (cache[c][l])
      C_I: request_class = chance(50) ? `BHN_RC_READ_SHARED : `BHN_RC_READ_UNIQUE;
      C_S: request_class = `BHN_RC_UPGRADE;
      C_E: begin
        if (chance(50)) return;
        // Store hit dirties the line
        cache[c][l] = C_M;
        cache_version[c][l] = next_version++;
        request_class = chance(60) ? `BHN_RC_WRITE_BACK : `BHN_RC_WRITE_CLEAN;
      end
      default: request_class = chance(60) ? `BHN_RC_WRITE_BACK : `BHN_RC_WRITE_CLEAN;
    endcase
    new_request(c, l, request_class);
  endtask

  // ==========================================================================
  // Drive one cycle of inputs
  // ==========================================================================
  task automatic drive();
    int pick;
    int best_due;

    // Pipeline stages
    for (int s = 3; s > 1; s--) begin
      pipe_valid[s] = pipe_valid[s-1];
      pipe_id[s] = pipe_id[s-1];
      pipe_set[s] = pipe_set[s-1];
    end
    pipe_valid[1] = issue_taken;
    pipe_id[1] = issue_taken_id;
    pipe_set[1] = issue_taken_set;
    blk_set_valid = {pipe_valid[3], pipe_valid[2], pipe_valid[1]};
    blk_set = {SET_W'(pipe_set[3]), SET_W'(pipe_set[2]), SET_W'(pipe_set[1])};
    blk_bank_valid = pipe_valid[3];
    blk_bank = BANK_W'(pipe_set[3] % DIR_BANKS);
    // Like the pipeline, refuse an offer whose set is in D1 to D3. The bank
    // D3 writes is the tracker's to avoid, and is checked at issue.
    iss_ready = !hold_issue && !chance(p_issue_stall);
    for (int s = 1; s <= 3; s++) begin
      if (pipe_valid[s] && pipe_set[s] == int'(iss_addr[9+:SET_W])) iss_ready = 0;
    end

    // Eviction buffer contents
    for (int e = 0; e < EVB_ENTRIES; e++) begin
      evb_valid[e] = evb_live[e];
      evb_line[e*LINE_W+:LINE_W] = line_addr(evb_line_index[e]) [`BHN_ADDR_W-1:6];
    end
    evb_new_valid = 1'b0;
    evb_new_now   = 0;
    evb_end_valid = 1'b0;
    for (int e = 0; e < EVB_ENTRIES; e++) begin
      if (!evb_end_valid && evb_live[e] && evb_due[e] <= cycle) begin
        evb_end_valid = 1'b1;
        evb_end_id = EVB_W'(e);
        evb_live[e] = 0;
        if (evb_drop_at_end == 1) evb_valid[e] = 1'b0;
        if (evb_dirty[e]) begin
          mem_version[evb_line_index[e]] = evb_write_version[evb_line_index[e]];
          evb_write_pending[evb_line_index[e]] = 0;
        end
      end
    end

    // D3 result
    d3_valid = 1'b0;
    if (pipe_valid[3]) begin
      int r;
      r = tracker_owner[pipe_id[3]];
      if (chance(p_replay)) begin
        d3_valid = 1'b1;
        d3_id = TRK_W'(pipe_id[3]);
        d3_replay = 1'b1;
        n_replay++;
      end else begin
        bit miss;
        miss = (dir_state[r_line[r]] == 0);
        decide(r, pipe_id[3]);
        if (is_read(r_class[r]) && !r_tx_failed[r] && miss && chance(p_evict))
          try_evict(r_line[r], -1);
      end
    end

    // Forced eviction
    if (force_victim >= 0 && !evb_new_now) begin
      try_evict(force_victim, force_victim);
      if (evb_new_now) force_victim = -1;
    end

    // Snoop completions
    snp_done_valid = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (!snp_done_valid && snoop_out[t] && snoop_due[t] <= cycle) begin
        int r;
        r = tracker_owner[t];
        snp_done_valid = 1'b1;
        snp_done_id = TRK_W'(t);
        snp_done_fwd = snoop_fwd[t];
        snp_done_dirty = snoop_dirty[t];
        snoop_out[t] = 0;
        if (snoop_fwd[t]) begin
          // The owner's CompData reaches the requester.
          cache[r_core[r]][r_line[r]] = (r_grant[r] == `BHN_CS_E) ? C_E : C_S;
          r_final[r] = 1;
          n_fill++;
          n_fwd++;
          ack_due[r] = cycle + 1 + $urandom_range(ack_delay_max);
          ack_out[r] = 1;
        end else if (is_dataless(r_class[r])) begin
          // Comp follows on RSP
        end
      end
    end

    // Memory read completions
    mrd_done_valid = 1'b0;
    best_due = 0;
    pick = -1;
    for (int t = 0; t < TRACKERS; t++) begin
      if (rd_out[t] && read_due[t] <= cycle && !(read_defer[t] && evb_write_pending[rd_line_index[t]])) begin
        if (pick < 0 || read_due[t] < best_due) begin
          pick = t;
          best_due = read_due[t];
        end
      end
    end
    if (pick >= 0) begin
      mrd_done_valid = 1'b1;
      mrd_done_id = TRK_W'(pick);
      mrd_done_err = chance(p_mem_err);
      t_mrd_done_last = cycle;
      if (mrd_done_err) n_mem_err++;
      rd_out[pick] = 0;
      lb_line_index[pick] = rd_line_index[pick];
      lb_version[pick] = read_defer[pick] ? mem_version[rd_line_index[pick]] : rd_version[pick];
      lb_err[pick] = mrd_done_err;
    end

    // Data send completions
    snd_done_valid = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (!snd_done_valid && send_out[t] && send_due[t] <= cycle) begin
        snd_done_valid = 1'b1;
        snd_done_id = TRK_W'(t);
        send_out[t] = 0;
      end
    end

    // Write data and snoop data
    dat_done_valid = 1'b0;
    for (int r = 0; r < MAX_REQUESTS; r++) begin
      if (!dat_done_valid && write_data_out[r] && write_data_due[r] <= cycle) begin
        int t;
        t = r_tracker[r];
        dat_done_valid = 1'b1;
        dat_done_tag = `BHN_TAG_W'(t);
        write_data_out[r] = 0;
        if (!steer_seen[t] || steer_line_index[t] != r_line[r]) begin
          fail($sformatf("write data for tag %0d without steering", t));
        end else begin
          wbl_busy[steer_wbl_of[t]] = 0;
          steer_seen[t] = 0;
        end
        mem_version[r_line[r]] = cache_version[r_core[r]][r_line[r]];
        cache[r_core[r]][r_line[r]] = (r_class[r] == `BHN_RC_WRITE_CLEAN) ? C_E : C_I;
        maybe_finish(r);
      end
    end

    // CompAck and credit return
    cack_valid = 1'b0;
    for (int r = 0; r < MAX_REQUESTS; r++) begin
      if (!cack_valid && ack_out[r] && ack_due[r] <= cycle) begin
        cack_valid = 1'b1;
        cack_src = CORE_W'(r_core[r]);
        cack_line = line_addr(r_line[r]) [`BHN_ADDR_W-1:6];
        ack_out[r] = 0;
        r_ack_sent[r] = 1;
        maybe_finish(r);
      end
    end
    crt_valid = 1'b0;
    if (credit_return_queue.size() > 0) begin
      crt_valid = 1'b1;
      crt_src   = CORE_W'(credit_return_queue[0]);
    end

    // Neighbours' readiness
    mrd_ready = !chance(p_ready_stall);
    snp_cmd_ready = !chance(p_ready_stall);
    snd_ready = !chance(p_ready_stall);
    rsp_trk_ready = !hold_rsp && !chance(p_ready_stall);
    wbl_req_ready = 1'b0;
    wbl_idx = '0;
    if (!chance(p_ready_stall)) begin
      for (int w = WBB_LINES - 1; w >= 0; w--) begin
        if (!wbl_busy[w]) begin
          wbl_req_ready = 1'b1;
          wbl_idx = WBL_W'(w);
        end
      end
    end

    // New request
    if (tracker_request_slot < 0) begin
      trk_req_valid = 1'b0;
      pick_request();
    end
  endtask

  // ==========================================================================
  // Observe after inputs settle
  // ==========================================================================
  task automatic observe();
    int r;
    int t;

    // Credit return handshake
    if (crt_valid && crt_ready) void'(credit_return_queue.pop_front());

    // Request handshake
    if (trk_req_valid && trk_req_ready) begin
      r = tracker_request_slot;
      if (u_dut.u_alloc.admit) begin
        admitted.push_back(r);
        if (trk_req_granted) cov_granted_admit++;
        if (trk_req_granted && u_dut.queue_push) cov_granted_to_queue++;
      end
      r_seq[r] = seq_counter++;
      tracker_request_slot = -1;
      t_accept_last = cycle;
      r_alone[r] = 1;
      for (int k = 0; k < MAX_REQUESTS; k++) begin
        if (k != r && r_line[k] == r_line[r] && (r_state[k] == R_ACTIVE || r_state[k] == R_SENT))
          r_alone[r] = 0;
      end
    end

    // Requests reach the trackers in the order they were admitted.
    if (u_dut.alloc_fire) begin
      if (admitted.size() == 0) begin
        fail("tracker allocated with no admitted request");
      end else if (u_dut.alloc_tag != `BHN_TAG_W'(admitted[0])) begin
        fail($sformatf("request %0d allocated ahead of request %0d", u_dut.alloc_tag, admitted[0]));
        void'(admitted.pop_front());
      end else begin
        void'(admitted.pop_front());
      end
      if (u_dut.queue_pop) cov_queue_alloc++;
    end
    if (u_dut.queue_full) cov_queue_full++;

    // Pipeline issue
    issue_taken = 0;
    if (iss_valid && iss_ready) begin
      int l;
      int found;
      t = iss_id;
      l = line_index_of(iss_addr[`BHN_ADDR_W-1:6]);
      found = -1;
      for (int k = 0; k < MAX_REQUESTS; k++) begin
        if (r_state[k] == R_SENT || r_state[k] == R_ACTIVE) begin
          if (r_core[k] == iss_src && r_line[k] == l && !(r_state[k] == R_ACTIVE && r_expect[k] != X_NONE))
            found = k;
        end
      end
      if (found < 0) begin
        fail($sformatf("issue of unknown request src %0d line %0d", iss_src, l));
      end else begin
        r = found;
        if (iss_class != r_class[r]) fail("issue class differs from the request");
        if (r_issued[r] && r_tracker[r] != t) fail("replayed request came back on another tracker");
        // Pipeline interlock
        for (int s = 1; s <= 3; s++) begin
          if (pipe_valid[s] && pipe_set[s] == line_set(l))
            fail("issue of a set already in the pipeline");
        end
        if (pipe_valid[3] && (DIR_BANKS == 1 || (pipe_set[3] % DIR_BANKS) == (line_set(
                l
            ) % DIR_BANKS)))
          fail("issue into the bank written by D3");
        // One transaction per line
        for (int k = 0; k < MAX_REQUESTS; k++) begin
          if (k != r && r_line[k] == l && r_state[k] == R_ACTIVE && r_known_alloc[k] &&
              r_seq[k] < r_seq[r] && !released(
                  k
              ))
            fail($sformatf("request %0d issued while older request %0d holds line %0d", r, k, l));
          if (!r_issued[r] && k != r && r_line[k] == l && r_issued[k] && r_seq[k] > r_seq[r] &&
              r_state[k] != R_FREE && r_state[k] != R_RETRIED)
            ;
        end
        for (int e = 0; e < EVB_ENTRIES; e++) begin
          if (evb_live[e] && evb_line_index[e] == l && !(evb_new_now && evb_new_slot == e))
            fail($sformatf("request %0d issued while line %0d is being evicted", r, l));
        end
        if (!r_issued[r]) begin
          for (int k = 0; k < MAX_REQUESTS; k++) begin
            if (k != r && r_line[k] == l && r_issued[k] && r_seq[k] > r_seq[r] &&
                r_state[k] == R_ACTIVE && r_known_alloc[k] && r_core[k] != r_core[r])
              fail($sformatf("request %0d overtook older request %0d on line %0d", k, r, l));
          end
        end
        // Oldest ready entry first. An older batch entry that never waited
        // on its line and whose set is free must go before this one.
        if (strict_grant_order) begin
          for (int k = 0; k < MAX_REQUESTS; k++) begin
            if (k != r && r_batch[k] && r_alone[k] && !r_issued[k] && r_state[k] == R_SENT &&
                r_seq[k] < r_seq[r]) begin
              bit blocked;
              blocked = 0;
              for (int s = 1; s <= 3; s++) begin
                if (pipe_valid[s] && pipe_set[s] == line_set(r_line[k])) blocked = 1;
              end
              if (pipe_valid[3] && (DIR_BANKS == 1 || (pipe_set[3] % DIR_BANKS) == (line_set(
                      r_line[k]
                  ) % DIR_BANKS)))
                blocked = 1;
              if (!blocked)
                fail($sformatf("request %0d issued ahead of older ready request %0d", r, k));
            end
          end
        end
        if (r_state[r] == R_SENT) begin
          r_state[r] = R_ACTIVE;
          n_alloc++;
        end
        r_known_alloc[r] = 1;
        r_issued[r] = 1;
        r_tracker[r] = t;
        tracker_owner[t] = r;
        issue_taken = 1;
        issue_taken_id = t;
        issue_taken_set = line_set(l);
      end
    end

    // Memory reads
    if (mrd_valid && mrd_ready) begin
      t = mrd_id;
      if (rd_out[t]) fail($sformatf("second memory read for tracker %0d", t));
      rd_out[t] = 1;
      t_mrd_last = cycle;
      rd_line_index[t] = line_index_of(mrd_line);
      n_line_reads[rd_line_index[t]]++;
      read_due[t]   = cycle + mem_latency_min + $urandom_range(mem_latency_max - mem_latency_min);
      read_defer[t] = evb_write_pending[rd_line_index[t]];
      rd_version[t] = mem_version[rd_line_index[t]];
    end

    // Write-back line reservation
    if (wbl_req_valid && wbl_req_ready) begin
      wbl_busy[wbl_idx] = 1;
    end
    if (steer_valid) begin
      steer_seen[steer_tag] = 1;
      steer_wbl_of[steer_tag] = steer_wbl;
      steer_line_index[steer_tag] = line_index_of(steer_line);
      if (!wbl_busy[steer_wbl]) fail("steering to a write-back line that is not reserved");
    end
    if (wbl_rel_valid) begin
      if (!wbl_busy[wbl_rel_idx]) fail("release of a free write-back line");
      wbl_busy[wbl_rel_idx] = 0;
    end

    // Snoop commands
    if (snp_cmd_valid && snp_cmd_ready) begin
      int o;
      t = snp_cmd_id;
      r = tracker_owner[t];
      if (r_expect[r] != X_SNOOP) fail("snoop command for a request that needs none");
      if (snp_cmd_op != 3'(r_snoop_op[r])) fail("snoop opcode differs");
      if (snp_cmd_rq_node != r_core[r] || snp_cmd_rq_tag != r)
        fail("snoop requester fields differ");
      if (snp_cmd_addr[`BHN_ADDR_W-1:6] != line_addr(r_line[r]) [`BHN_ADDR_W-1:6])
        fail("snoop address differs");
      snoop_out[t]   = 1;
      snoop_due[t]   = cycle + 2 + $urandom_range(15);
      snoop_fwd[t]   = 0;
      snoop_dirty[t] = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (snp_cmd_tgt[c]) begin
          if (cache[c][r_line[r]] == C_M) begin
            snoop_dirty[t] = 1;
            mem_version[r_line[r]] = cache_version[c][r_line[r]];
          end
          if (snp_cmd_op != `BHN_SNP_INV && cache[c][r_line[r]] != C_I && chance(85)) begin
            snoop_fwd[t] = 1;
          end
          if (snp_cmd_op == `BHN_SNP_FWD_SHARED && snoop_fwd[t]) cache[c][r_line[r]] = C_S;
          else cache[c][r_line[r]] = C_I;
        end
      end
      if (snp_cmd_dirty_ok && (!steer_seen[t] || steer_line_index[t] != r_line[r]))
        fail("snoop sent before its write-back line was steered");
      if (snoop_dirty[t] && !snp_cmd_dirty_ok)
        fail("dirty snoop data without a reserved write-back line");
      if (snoop_dirty[t]) begin
        // Data into reserved write-back line
        wbl_busy[steer_wbl_of[t]] = 0;
        steer_seen[t] = 0;
      end
      if (snoop_dirty[t] && !snoop_fwd[t]) n_stale_drop++;
    end

    // Data sends
    if (snd_valid && snd_ready) begin
      t = snd_id;
      r = tracker_owner[t];
      if (send_out[t]) fail("second data send for one tracker");
      if (!(r_expect[r] == X_DATA || (r_expect[r] == X_SNOOP && is_read(r_class[r]))))
        fail("CompData for a request that expects none");
      if (snd_node != r_core[r] || snd_tag != r) fail("CompData node or tag differs");
      if (snd_state != 2'(r_grant[r]))
        fail($sformatf("CompData state %0d, expected %0d", snd_state, r_grant[r]));
      if (lb_line_index[t] != r_line[r])
        fail("CompData from a line buffer slot holding another line");
      else if (lb_version[t] != mem_version[r_line[r]])
        fail($sformatf(
             "stale CompData for line %0d: version %0d, memory %0d",
             r_line[r],
             lb_version[t],
             mem_version[r_line[r]]
             ));
      if (snd_status != (lb_err[t] ? `BHN_ST_ERR : `BHN_ST_OK))
        fail("CompData status differs from the memory read");
      send_out[t] = 1;
      send_due[t] = cycle + p_send_done_delay;
      t_snd_last  = cycle;
      if (is_tx(r_class[r])) n_tx_data++;
      cache[r_core[r]][r_line[r]] = (r_grant[r] == `BHN_CS_E) ? C_E : C_S;
      r_final[r] = 1;
      n_fill++;
      ack_due[r] = cycle + 3 + $urandom_range(ack_delay_max);
      ack_out[r] = 1;
    end

    // Responses
    if (rsp_trk_valid && rsp_trk_ready) begin
      logic [`BHN_RSP_OP_W-1:0] op;
      int node;
      int tag;
      op   = rsp_trk_flit[`BHN_RSP_OP];
      node = rsp_trk_flit[`BHN_RSP_NODE];
      tag  = rsp_trk_flit[`BHN_RSP_TAG];
      case (op)
        `BHN_RSP_RETRY_ACK: begin
          r = tag;
          if (r_state[r] != R_SENT || r_granted[r] || r_core[r] != node)
            fail("unexpected RetryAck");
          r_state[r] = R_RETRIED;
          owed[node]++;
          n_retry++;
          if (strict_grant_order) begin
            if (gq_count[node] == 0) grant_queue_place.push_back(node);
            gq_count[node]++;
          end
        end
        `BHN_RSP_CRD_GRANT: begin
          if (tag != 0 || rsp_trk_flit[`BHN_RSP_ADDR] != '0)
            fail("CreditGrant with tag or address");
          if (owed[node] <= 0) fail($sformatf("CreditGrant to core %0d that is owed none", node));
          owed[node]--;
          n_grant++;
          if (strict_grant_order) begin
            if (grant_queue_place.size() == 0 || grant_queue_place[0] != node) begin
              fail($sformatf("CreditGrant to core %0d out of queue order", node));
            end else begin
              void'(grant_queue_place.pop_front());
              gq_count[node]--;
              if (gq_count[node] > 0) grant_queue_place.push_back(node);
            end
          end
          // A core with nothing to resend gives the credit back, and now and
          // then a waiting core returns it and later resends without a grant.
          begin
            int waiting;
            waiting = -1;
            for (int k = 0; k < MAX_REQUESTS; k++) begin
              if (r_state[k] == R_RETRIED && r_core[k] == node && !r_plain[k]) waiting = k;
            end
            if (waiting < 0) begin
              credit_return_queue.push_back(node);
              n_credit_return++;
            end else if (!strict_grant_order && chance(10)) begin
              credit_return_queue.push_back(node);
              n_credit_return++;
              r_plain[waiting] = 1;
            end else begin
              credits[node]++;
            end
          end
        end
        `BHN_RSP_COMP, `BHN_RSP_COMP_DBID: begin
          r = tag;
          if (r_err_expect[r] != 0) begin
            if (op != `BHN_RSP_COMP || rsp_trk_flit[`BHN_RSP_STATUS] != 2'(r_err_expect[r]))
              fail("error answer differs");
            r_state[r] = R_FREE;
            busy[r_core[r]][r_line[r]] = 0;
            outstanding[r_core[r]]--;
          end else if (r_state[r] != R_ACTIVE) begin
            fail($sformatf("completion for request %0d that is not active", r));
          end else if (node != r_core[r]) begin
            fail("completion to the wrong core");
          end else if (rsp_trk_flit[`BHN_RSP_ADDR] != r_addr[r]) begin
            fail("completion address differs");
          end else if (op == `BHN_RSP_COMP_DBID) begin
            if (r_expect[r] != X_DBID) fail("CompDBID not expected");
            if (rsp_trk_flit[`BHN_RSP_DBID] != r_tracker[r]) fail("CompDBID dbid differs");
            r_final[r] = 1;
            n_dbid++;
            write_data_out[r] = 1;
            write_data_due[r] = cycle + 2 + $urandom_range(12);
          end else begin
            if (!(r_expect[r] == X_COMP || (r_expect[r] == X_SNOOP && is_dataless(r_class[r]))))
              fail($sformatf("Comp not expected for request %0d", r));
            if (rsp_trk_flit[`BHN_RSP_STATUS] != 2'(r_status[r])) fail("Comp status differs");
            if (rsp_trk_flit[`BHN_RSP_STATE] != 2'(r_cache_state[r])) fail("Comp state differs");
            r_final[r] = 1;
            if (r_tx_failed[r]) begin
              // After a lost conflict the core keeps what it holds.
            end else if (is_dataless(r_class[r])) begin
              if (r_status[r] == `BHN_ST_OK) begin
                if (r_class[r] != `BHN_RC_TX_REG_READ) cache[r_core[r]][r_line[r]] = C_E;
                ack_due[r] = cycle + 1 + $urandom_range(ack_delay_max);
                ack_out[r] = 1;
              end else begin
                cache[r_core[r]][r_line[r]] = C_I;
              end
            end else if (r_class[r] == `BHN_RC_WRITE_BACK) begin
              cache[r_core[r]][r_line[r]] = C_I;
            end
            maybe_finish(r);
          end
        end
        default: fail($sformatf("unknown response opcode %0h", op));
      endcase
    end

    // Completion of reads with data
    for (int k = 0; k < MAX_REQUESTS; k++) begin
      if (r_state[k] == R_ACTIVE) maybe_finish(k);
    end

    // Errors
    if (err_valid) begin
      // Events of one cycle may be logged in any order.
      int hit;
      hit = -1;
      for (int k = 0; k < expected_err_code.size(); k++) begin
        if (hit < 0 && err_code == 4'(expected_err_code[k]) && err_node == 6'(expected_err_node[k]) &&
            err_chan == 2'(expected_err_chan[k]))
          hit = k;
      end
      if (hit < 0) begin
        fail($sformatf(
             "unexpected error event code %0h node %0d chan %0d", err_code, err_node, err_chan));
      end else begin
        expected_err_code.delete(hit);
        expected_err_node.delete(hit);
        expected_err_chan.delete(hit);
      end
    end

    if (cnt_fill) n_fill_pulses++;
    if (cnt_retry) n_retry_pulses++;

    // Ways locked until CompAck
    for (int k = 0; k < MAX_REQUESTS; k++) begin
      if (r_state[k] == R_ACTIVE && r_locked[k] && r_need_ack[k] && !r_ack_sent[k] &&
          cycle > r_d3_cycle[k]) begin
        bit seen;
        seen = 0;
        for (int tt = 0; tt < TRACKERS; tt++) begin
          if (lock_valid[tt] && lock_set[tt*SET_W+:SET_W] == SET_W'(r_lock_set[k]) &&
              lock_way[tt*WAY_W+:WAY_W] == WAY_W'(r_lock_way[k]))
            seen = 1;
        end
        for (int a = 0; a < ACK_ENTRIES; a++) begin
          if (alock_valid[a] && alock_set[a*SET_W+:SET_W] == SET_W'(r_lock_set[k]) &&
              alock_way[a*WAY_W+:WAY_W] == WAY_W'(r_lock_way[k]))
            seen = 1;
        end
        if (!seen) fail($sformatf("way of request %0d unlocked before its CompAck", k));
      end
    end
    if (&alock_valid) n_ack_full++;
  endtask

  // ==========================================================================
  // Run helpers
  // ==========================================================================
  task automatic step();
    @(negedge clk);
    drive();
    #2;
    observe();
    cycle++;
  endtask

  function automatic bit quiet();
    for (int k = 0; k < MAX_REQUESTS; k++) begin
      if (r_state[k] != R_FREE && r_state[k] != R_DONE) return 0;
    end
    return (tracker_request_slot < 0) && (credit_return_queue.size() == 0) && (present_queue.size() == 0);
  endfunction

  task automatic drain(int limit);
    int start;
    start = cycle;
    while (!quiet()) begin
      step();
      if (cycle - start > limit) begin
        fail("watchdog: traffic did not drain");
        for (int k = 0; k < MAX_REQUESTS; k++) begin
          if (r_state[k] != R_FREE && r_state[k] != R_DONE)
            $display(
                "  pending request %0d core %0d line %0d class %0d state %0d expect %0d trk %0d final %0d ack %0d",
                k,
                r_core[k],
                r_line[k],
                r_class[k],
                r_state[k],
                r_expect[k],
                r_tracker[k],
                r_final[k],
                r_ack_sent[k]
            );
        end
        return;
      end
    end
    // A tracker whose early data was dropped frees only after that read
    // returns, which an eviction write can hold back.
    while (reads_out() && (cycle - start <= limit)) step();
    repeat (12) step();
  endtask

  function automatic bit reads_out();
    for (int t = 0; t < TRACKERS; t++) begin
      if (rd_out[t]) return 1;
    end
    return 0;
  endfunction

  task automatic check_idle();
    if (lock_valid != '0) fail("tracker locks left after drain");
    if (alock_valid != '0) fail("ack table entries left after drain");
    for (int w = 0; w < WBB_LINES; w++) begin
      if (wbl_busy[w]) fail($sformatf("write-back line %0d never returned", w));
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (owed[c] != 0) fail($sformatf("core %0d still owed %0d grants", c, owed[c]));
      if (credits[c] != 0) fail($sformatf("core %0d holds %0d unused credits", c, credits[c]));
    end
    if (u_dut.free_count != PLACES) fail("places not all free after drain");
    if (u_dut.queue_count != 0) fail("request queue not empty after drain");
    if (u_dut.res_total != 0) fail("reservations left after drain");
  endtask

  // ==========================================================================
  // Fill, retry and grant order
  // ==========================================================================
  task automatic fill_and_retry();
    int extra;
    int want;
    int saved_replay;
    int saved_evict;
    saved_replay = p_replay;
    saved_evict = p_evict;
    p_replay = 0;
    p_evict = 0;
    strict_grant_order = 1;
    hold_issue = 1;
    gen_enable = 0;
    // One read per tracker
    want = (TRACKERS < NUM_CORES * LINES) ? TRACKERS : NUM_CORES * LINES;
    for (int k = 0; k < want; k++) begin
      int r;
      while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
      r = free_slot();
      new_request((k / LINES) % NUM_CORES, k % LINES, `BHN_RC_READ_SHARED);
      r_batch[r] = 1;
      step();
    end
    while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
    repeat (4) step();
    // With every tracker busy, these are retried and owed grants in order.
    extra = 2 * NUM_CORES + RQ_ENTRIES;
    for (int k = 0; k < extra; k++) begin
      int c;
      int l;
      c = $urandom_range(NUM_CORES - 1);
      l = $urandom_range(LINES - 1);
      if (busy[c][l]) continue;
      while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
      new_request(c, l, `BHN_RC_READ_UNIQUE);
      step();
    end
    while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
    repeat (10) step();
    if (want == TRACKERS && n_retry == 0) fail("no RetryAck with every tracker busy");
    hold_issue = 0;
    drain(20000);
    strict_grant_order = 0;
    p_replay = saved_replay;
    p_evict = saved_evict;
    if (grant_queue_place.size() != 0) fail("grants still owed after the fill test");
  endtask

  // ==========================================================================
  // Early read overtaken by eviction
  // ==========================================================================
  // A read of V launches its memory read at allocation. V is then evicted
  // from a dirty owner before the read's lookup, so the early data is stale
  // and the request must read memory again after the eviction ends.
  task automatic evict_race(bit read_done_first);
    int v;
    int owner;
    int reader;
    int reads_before;
    int start;
    bit launched;
    int saved_replay;
    saved_replay = p_replay;
    p_replay = 0;
    gen_enable = 0;
    v = LINES - 1;
    owner = 0;
    reader = 1 % NUM_CORES;
    dir_state[v] = 2;
    dir_owner[v] = owner;
    dir_sharers[v] = NUM_CORES'(1) << owner;
    cache[owner][v] = C_M;
    cache_version[owner][v] = next_version++;
    reads_before = n_line_reads[v];
    hold_issue = 1;
    new_request(reader, v, `BHN_RC_READ_SHARED);
    start = cycle;
    launched = 0;
    while (!launched && cycle - start < 200) begin
      step();
      for (int t = 0; t < TRACKERS; t++) begin
        if (rd_line_index[t] == v && (read_done_first ? (!rd_out[t] && lb_line_index[t] == v) : rd_out[t]))
          launched = (n_line_reads[v] > reads_before);
      end
    end
    if (!launched) fail("early read of the evicted line never launched");
    force_victim = v;
    repeat (3) step();
    if (force_victim >= 0) fail("directed eviction was not inserted");
    hold_issue = 0;
    drain(5000);
    if (n_line_reads[v] < reads_before + 2)
      fail("stale early read was not repeated after the eviction");
    if (cache[reader][v] != C_E) fail("reader did not receive the evicted line");
    p_replay = saved_replay;
    n_evict_early++;
  endtask

  // ==========================================================================
  // Eviction behind a held line
  // ==========================================================================
  // An Upgrade that fails holds no way, so its line can be evicted while its
  // Comp waits for the response port. A read parked behind it must then wait
  // for the eviction to end, not only for the Upgrade to retire.
  task automatic shadow_race();
    int v;
    int w;
    int x;
    int a;
    int b;
    int c;
    int d;
    int request_b;
    int request_c;
    int saved_replay;
    int shadow_before;
    int redirect_before;
    saved_replay = p_replay;
    p_replay = 0;
    gen_enable = 0;
    shadow_before = cov_shadow;
    redirect_before = cov_redirect_evb;
    v = 0;
    w = 1;
    x = 2;
    a = 0;
    b = 1 % NUM_CORES;
    c = 2 % NUM_CORES;
    d = 3 % NUM_CORES;
    // Line v is shared by a, and b and d still think they hold v and w.
    dir_state[v] = 1;
    dir_sharers[v] = NUM_CORES'(1) << a;
    cache[a][v] = C_S;
    cache[b][v] = C_S;
    cache[c][v] = C_I;
    dir_state[w] = 0;
    dir_sharers[w] = '0;
    cache[d][w] = C_S;
    dir_state[x] = 0;
    dir_sharers[x] = '0;
    cache[d][x] = C_S;
    hold_rsp = 1;
    // The first two failing Upgrades fill the response and completion
    // registers.
    new_request(d, w, `BHN_RC_UPGRADE);
    repeat (12) step();
    new_request(d, x, `BHN_RC_UPGRADE);
    repeat (12) step();
    request_b = free_slot();
    new_request(b, v, `BHN_RC_UPGRADE);
    repeat (12) step();
    request_c = free_slot();
    new_request(c, v, `BHN_RC_READ_SHARED);
    repeat (12) step();
    if (r_expect[request_b] != X_COMP || r_status[request_b] != `BHN_ST_FAIL)
      fail("setup: Upgrade did not fail");
    force_victim = v;
    repeat (4) step();
    hold_rsp = 0;
    drain(3000);
    if (cov_shadow == shadow_before) fail("eviction of a line held past its lookup was not seen");
    if (cov_redirect_evb == redirect_before) fail("parked read was not moved behind the eviction");
    if (cache[c][v] == C_I) fail("parked read never completed");
    p_replay = saved_replay;
  endtask

  // ==========================================================================
  // Read miss latency
  // ==========================================================================
  // The memory read must leave within 3 cycles of the request, CompData
  // within 3 cycles of the last read beat, and the tracker must be free
  // again within 130 cycles.
  task automatic latency_probe();
    int saved[6];
    int t_free;
    int t_start;
    int l;
    saved[0] = p_issue_stall;
    saved[1] = p_ready_stall;
    saved[2] = mem_latency_min;
    saved[3] = mem_latency_max;
    saved[4] = p_mem_err;
    saved[5] = p_replay;
    p_issue_stall = 0;
    p_ready_stall = 0;
    mem_latency_min = 120;
    mem_latency_max = 120;
    p_mem_err = 0;
    p_replay = 0;
    gen_enable = 0;
    l = -1;
    for (int k = 0; k < LINES; k++) begin
      if (l < 0 && dir_state[k] == 0) l = k;
    end
    if (l < 0) begin
      l = 0;
      dir_state[0] = 0;
      dir_sharers[0] = '0;
      for (int c = 0; c < NUM_CORES; c++) cache[c][0] = C_I;
    end
    new_request(0, l, `BHN_RC_READ_SHARED);
    t_free = -1;
    t_start = cycle;
    t_accept_last = -1;
    while (t_free < 0 && cycle < t_start + 500) begin
      step();
      if (t_accept_last >= 0 && t_snd_last > t_accept_last && u_dut.free_count == PLACES)
        t_free = cycle;
    end
    $display(
        "latency: request to read %0d cycles, read data to CompData %0d cycles, tracker held %0d cycles",
        t_mrd_last - t_accept_last, t_snd_last - t_mrd_done_last, t_free - t_accept_last);
    if (t_mrd_last - t_accept_last > 3)
      fail("memory read left more than 3 cycles after the request");
    if (t_snd_last - t_mrd_done_last > 3)
      fail("CompData left more than 3 cycles after the read data");
    if (t_free < 0 || t_free - t_accept_last > 130)
      fail("clean read miss held its tracker over 130 cycles");
    drain(2000);
    p_issue_stall = saved[0];
    p_ready_stall = saved[1];
    mem_latency_min = saved[2];
    mem_latency_max = saved[3];
    p_mem_err = saved[4];
    p_replay = saved[5];
  endtask

  // ==========================================================================
  // Losing read after early read
  // ==========================================================================
  // The read of an idle line starts its memory read at allocation. The
  // lookup then fails, so the data must be dropped, the core answered Comp
  // FAIL without CompData, and the tracker kept until the read returns.
  task automatic tx_lose_early(bit read_done_first);
    int l;
    int r;
    int c;
    int start;
    int fails_before;
    bit launched;
    int saved_replay;
    saved_replay = p_replay;
    p_replay = 0;
    gen_enable = 0;
    fails_before = n_tx_fail_early;
    l = -1;
    c = 2 % NUM_CORES;
    for (int k = 0; k < LINES; k++) begin
      if (l < 0 && dir_state[k] == 0 && cache[c][k] == C_I && !busy[c][k]) l = k;
    end
    if (l < 0) begin
      fail("no idle line for the transactional loss test");
      return;
    end
    hold_issue = 1;
    r = free_slot();
    new_request(c, l, read_done_first ? `BHN_RC_TX_READ_UN : `BHN_RC_TX_READ_SH);
    r_tx_lose[r] = 1;
    start = cycle;
    launched = 0;
    while (!launched && cycle - start < 300) begin
      step();
      for (int t = 0; t < TRACKERS; t++) begin
        if (rd_line_index[t] == l && (read_done_first ? (!rd_out[t] && lb_line_index[t] == l) : rd_out[t]))
          launched = 1;
      end
    end
    if (!launched) fail("early read of the transactional request never launched");
    hold_issue = 0;
    drain(5000);
    if (n_tx_fail_early == fails_before) fail("transactional loss after an early read not seen");
    if (cache[c][l] != C_I) fail("core installed a line whose transactional read failed");
    if (u_dut.free_count != PLACES) fail("tracker of the failed read not freed");
    p_replay = saved_replay;
  endtask

  // ==========================================================================
  // Directed: every place taken
  // ==========================================================================
  // With the pipeline held, reads fill every tracker and then the request
  // queue. The next read must be retried, and once the pipeline runs again
  // its granted resend must take a freed place and complete.
  task automatic queue_full_test();
    int n;
    int retries_before;
    int queued_before;
    int saved_replay;
    saved_replay = p_replay;
    p_replay = 0;
    gen_enable = 0;
    hold_issue = 1;
    // The cores resend every retried read with its grant in this test.
    strict_grant_order = 1;
    n = 0;
    for (int c = 0; c < NUM_CORES && n < PLACES; c++) begin
      for (int l = 0; l < LINES && n < PLACES; l++) begin
        if (!busy[c][l] && cache[c][l] == C_I) begin
          while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
          new_request(c, l, `BHN_RC_READ_SHARED);
          n++;
        end
      end
    end
    while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
    repeat (4) step();
    if (n == PLACES) begin
      if (u_dut.queue_count != RQ_ENTRIES) fail("request queue not full with every place taken");
      if (u_dut.free_count != 0) fail("free places left with every place taken");
    end else begin
      fail("not enough idle lines to take every place");
    end
    retries_before = n_retry;
    queued_before  = cov_granted_admit;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int l = 0; l < LINES; l++) begin
        if (n < PLACES + 1 && !busy[c][l]) begin
          new_request(c, l, `BHN_RC_READ_UNIQUE);
          n++;
        end
      end
    end
    while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
    repeat (8) step();
    if (n_retry == retries_before) fail("no RetryAck with every place taken");
    hold_issue = 0;
    drain(20000);
    strict_grant_order = 0;
    if (cov_granted_admit == queued_before) fail("granted resend did not take its reserved place");
    p_replay = saved_replay;
  endtask

  // ==========================================================================
  // Place frees behind a RetryAck
  // ==========================================================================
  // RSP is held while every place is taken and two more reads are retried.
  // The first RetryAck waits in the output register and the second in the
  // answer queue. Trackers then free places, and no grant may be decided
  // while a RetryAck waits, so on RSP each RetryAck comes before its grant.
  task automatic retry_held_test();
    int n;
    int start;
    bit early;
    gen_enable = 0;
    hold_issue = 1;
    n = 0;
    for (int c = 0; c < NUM_CORES && n < PLACES + 2; c++) begin
      for (int l = 0; l < LINES && n < PLACES + 2; l++) begin
        if (!busy[c][l] && cache[c][l] == C_I) begin
          while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
          if (n == PLACES) hold_rsp = 1;
          new_request(c, l, `BHN_RC_READ_SHARED);
          n++;
        end
      end
    end
    while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
    repeat (4) step();
    if (n != PLACES + 2) fail("not enough idle lines for the held RetryAck test");
    if (u_dut.u_alloc.ans_valid == 0) fail("no RetryAck waiting behind the held RSP");
    hold_issue = 0;
    start = cycle;
    early = 0;
    while (u_dut.free_count == 0 && cycle - start < 2000) begin
      step();
      if (u_dut.u_alloc.grant_fire && u_dut.u_alloc.ans_valid) early = 1;
    end
    repeat (20) begin
      step();
      if (u_dut.u_alloc.grant_fire && u_dut.u_alloc.ans_valid) early = 1;
    end
    if (u_dut.u_alloc.ans_valid == 0) fail("RetryAck left while RSP was held");
    if (u_dut.free_count == 0) fail("no place freed while the RetryAck waited");
    if (early) fail("grant decided while its RetryAck still waited");
    hold_rsp = 0;
    drain(20000);
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================
  // Reset lands with requests queued, in the pipeline and waiting on memory.
  // In the first cycle after reset every output must be idle and every place
  // free, and traffic must then run as from power-up.
  task automatic reset_midway();
    gen_enable = 1;
    repeat (300) step();
    gen_enable = 0;
    @(negedge clk);
    rst_n = 1'b0;
    init_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Counter pulses of work cut off by the reset are never sent.
    n_fill_pulses = n_fill;
    n_retry_pulses = n_retry;
    #2;
    if (iss_valid || mrd_valid || snp_cmd_valid || snd_valid || rsp_trk_valid || wbl_req_valid ||
        steer_valid || wbl_rel_valid || err_valid || cnt_fill || cnt_retry)
      fail("an output is active in the first cycle after reset");
    if (!trk_req_ready || !crt_ready) fail("request or credit return refused after reset");
    if (lock_valid != '0 || alock_valid != '0) fail("ways locked after reset");
    if (u_dut.free_count != PLACES || u_dut.res_total != 0) fail("places not free after reset");
    // Request right after reset
    new_request(0, 0, `BHN_RC_READ_SHARED);
    drive();
    #2;
    observe();
    cycle++;
    gen_enable = 1;
    repeat (500) step();
    gen_enable = 0;
    drain(50000);
    check_idle();
  endtask

  // ==========================================================================
  // Directed: answers without a tracker
  // ==========================================================================
  task automatic error_cases();
    int r;
    gen_enable = 0;
    // Grant without a reservation
    r = free_slot();
    new_request(0, 0, `BHN_RC_READ_SHARED);
    r_granted[r] = 1;
    r_err_expect[r] = `BHN_ST_ERR;
    expected_err_code.push_back(`BHN_ERR_BAD_CREDIT);
    expected_err_node.push_back(0);
    expected_err_chan.push_back(0);
    while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
    repeat (6) step();
    // Class never sent on REQ
    r = free_slot();
    new_request(1 % NUM_CORES, 1, `BHN_RC_DMA_WRITE);
    r_err_expect[r] = `BHN_ST_NOTSUP;
    expected_err_code.push_back(`BHN_ERR_NOT_SUPPORT);
    expected_err_node.push_back(1 % NUM_CORES);
    expected_err_chan.push_back(0);
    while (tracker_request_slot >= 0 || present_queue.size() > 0) step();
    repeat (6) step();
    // Credit return with nothing reserved
    credit_return_queue.push_back(2 % NUM_CORES);
    expected_err_code.push_back(`BHN_ERR_BAD_CREDIT);
    expected_err_node.push_back(2 % NUM_CORES);
    expected_err_chan.push_back(0);
    repeat (6) step();
    // CompAck that matches nothing
    @(negedge clk);
    drive();
    cack_valid = 1'b1;
    cack_src   = CORE_W'(3 % NUM_CORES);
    cack_line  = line_addr(2) [`BHN_ADDR_W-1:6];
    expected_err_code.push_back(`BHN_ERR_UNEXP_RSP);
    expected_err_node.push_back(3 % NUM_CORES);
    expected_err_chan.push_back(1);
    #2;
    observe();
    cycle++;
    repeat (10) step();
    if (expected_err_code.size() != 0) fail("expected error events missing");

    // Every source raises an event in each of two cycles, and none is lost.
    for (int k = 0; k < 2; k++) begin
      r = free_slot();
      new_request(k % NUM_CORES, 2 + k, `BHN_RC_DMA_WRITE);
      r_err_expect[r] = `BHN_ST_NOTSUP;
      expected_err_code.push_back(`BHN_ERR_NOT_SUPPORT);
      expected_err_node.push_back(k % NUM_CORES);
      expected_err_chan.push_back(0);
      credit_return_queue.push_back((2 + k) % NUM_CORES);
      expected_err_code.push_back(`BHN_ERR_BAD_CREDIT);
      expected_err_node.push_back((2 + k) % NUM_CORES);
      expected_err_chan.push_back(0);
    end
    for (int k = 0; k < 2; k++) begin
      @(negedge clk);
      drive();
      cack_valid = 1'b1;
      cack_src   = CORE_W'((3 + k) % NUM_CORES);
      cack_line  = line_addr(3) [`BHN_ADDR_W-1:6];
      expected_err_code.push_back(`BHN_ERR_UNEXP_RSP);
      expected_err_node.push_back((3 + k) % NUM_CORES);
      expected_err_chan.push_back(1);
      #2;
      observe();
      cycle++;
    end
    while (tracker_request_slot >= 0 || present_queue.size() > 0 || credit_return_queue.size() > 0)
      step();
    repeat (10) step();
    if (expected_err_code.size() != 0)
      fail("error events lost when several sources fired together");
  endtask

  // ==========================================================================
  // Sequencer path coverage
  // ==========================================================================
  always @(negedge clk) begin
    if (rst_n && u_dut.u_retire.late_valid_reg) cov_late_ack++;
  end

  for (genvar e = 0; e < TRACKERS; e++) begin : g_cov
    logic parked_prev;
    logic ready_prev;
    logic in_pipe_prev;
    logic [1:0] kind_prev;
    logic shadow_prev;
    logic acked_prev;
    always @(negedge clk) begin
      if (rst_n) begin
        if (u_dut.g_entry[e].u_entry.parked) begin
          if (!parked_prev) begin
            case (u_dut.g_entry[e].u_entry.wait_kind)
              2'd0: cov_park_trk++;
              2'd1: cov_park_ack++;
              default: cov_park_evb++;
            endcase
            if (ready_prev) cov_ready_to_park++;
            if (in_pipe_prev) cov_pipe_to_park++;
          end else if (kind_prev == 2'd0 && u_dut.g_entry[e].u_entry.wait_kind == 2'd1) begin
            cov_redirect_ack++;
          end else if (kind_prev == 2'd0 && u_dut.g_entry[e].u_entry.wait_kind == 2'd2) begin
            cov_redirect_evb++;
          end
        end
        if (u_dut.g_entry[e].u_entry.parked &&
            u_dut.g_entry[e].u_entry.wait_kind == 2'd1 &&
            !u_dut.ack_valid[u_dut.g_entry[e].u_entry.wait_id])
          cov_ack_gone++;
        if (u_dut.g_entry[e].u_entry.shadow_valid_reg && !shadow_prev) cov_shadow++;
        if (u_dut.g_entry[e].u_entry.acked_reg && !acked_prev) cov_acked_early++;
      end
      parked_prev <= u_dut.g_entry[e].u_entry.parked;
      ready_prev <= u_dut.g_entry[e].u_entry.req_iss;
      in_pipe_prev <= u_dut.g_entry[e].u_entry.in_pipe;
      kind_prev <= u_dut.g_entry[e].u_entry.wait_kind;
      shadow_prev <= u_dut.g_entry[e].u_entry.shadow_valid_reg;
      acked_prev <= u_dut.g_entry[e].u_entry.acked_reg;
    end
  end

  // ==========================================================================
  // Model reset
  // ==========================================================================
  task automatic init_model();
    for (int l = 0; l < LINES; l++) begin
      n_line_reads[l] = 0;
      dir_state[l] = 0;
      dir_owner[l] = 0;
      dir_sharers[l] = '0;
      mem_version[l] = 0;
      evb_write_pending[l] = 0;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int l = 0; l < LINES; l++) begin
        cache[c][l] = C_I;
        busy[c][l]  = 0;
      end
      owed[c] = 0;
      credits[c] = 0;
      outstanding[c] = 0;
      gq_count[c] = 0;
    end
    for (int k = 0; k < MAX_REQUESTS; k++) begin
      r_state[k] = R_FREE;
      write_data_out[k] = 0;
      ack_out[k] = 0;
    end
    for (int k = 0; k < 256; k++) steer_seen[k] = 0;
    tracker_request_slot = -1;
    present_queue.delete();
    credit_return_queue.delete();
    grant_queue_place.delete();
    admitted.delete();
    expected_err_code.delete();
    expected_err_node.delete();
    expected_err_chan.delete();
    for (int t = 0; t < TRACKERS; t++) begin
      tracker_owner[t] = 0;
      rd_out[t] = 0;
      snoop_out[t] = 0;
      send_out[t] = 0;
      lb_line_index[t] = -1;
    end
    for (int e = 0; e < EVB_ENTRIES; e++) evb_live[e] = 0;
    for (int w = 0; w < WBB_LINES; w++) wbl_busy[w] = 0;
    for (int k = 0; k < 4; k++) pipe_valid[k] = 0;
    issue_taken = 0;
    trk_req_valid = 0;
    trk_req_class = '0;
    trk_req_src = '0;
    trk_req_tag = '0;
    trk_req_addr = '0;
    trk_req_granted = 0;
    crt_valid = 0;
    crt_src = '0;
    cack_valid = 0;
    cack_src = '0;
    cack_line = '0;
    d3_valid = 0;
    d3_id = '0;
    d3_replay = 0;
    evb_new_valid = 0;
    evb_end_valid = 0;
    evb_new_id = '0;
    evb_end_id = '0;
    evb_new_line = '0;
    snp_done_valid = 0;
    snp_done_id = '0;
    snp_done_fwd = 0;
    snp_done_dirty = 0;
    mrd_done_valid = 0;
    mrd_done_id = '0;
    mrd_done_err = 0;
    snd_done_valid = 0;
    snd_done_id = '0;
    dat_done_valid = 0;
    dat_done_tag = '0;
    iss_ready = 0;
    mrd_ready = 0;
    snp_cmd_ready = 0;
    snd_ready = 0;
    rsp_trk_ready = 0;
    wbl_req_ready = 0;
    wbl_idx = '0;
    blk_set_valid = '0;
    blk_set = '0;
    blk_bank_valid = 0;
    blk_bank = '0;
    evb_valid = '0;
    evb_line = '0;

  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  int run_cycles = 4000;
  int seed_note = 0;

  initial begin
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("evict=%d", p_evict));
    void'($value$plusargs("replay=%d", p_replay));
    void'($value$plusargs("stall=%d", p_ready_stall));
    void'($value$plusargs("issue_stall=%d", p_issue_stall));
    void'($value$plusargs("ack_delay=%d", ack_delay_max));
    void'($value$plusargs("mem_max=%d", mem_latency_max));
    void'($value$plusargs("load=%d", p_new_req));
    void'($value$plusargs("evb_drop=%d", evb_drop_at_end));
    if (evb_drop_at_end < 0) evb_drop_at_end = $urandom_range(1);
    init_model();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    phase = 1;
    fill_and_retry();
    check_idle();
    $display("fill test: %0d allocated, %0d retried, %0d grants", n_alloc, n_retry, n_grant);

    phase = 2;
    latency_probe();
    evict_race(0);
    evict_race(1);
    shadow_race();
    tx_lose_early(0);
    tx_lose_early(1);
    check_idle();
    queue_full_test();
    check_idle();
    retry_held_test();
    check_idle();
    $display("request queue: full for %0d cycles, %0d allocations from it", cov_queue_full,
             cov_queue_alloc);
    $display("eviction race: passed both orders and behind a failed Upgrade");

    phase = 3;
    gen_enable = 1;
    repeat (run_cycles) step();
    gen_enable = 0;
    drain(50000);
    check_idle();

    phase = 4;
    error_cases();

    phase = 5;
    reset_midway();

    if (n_fill_pulses != n_fill)
      fail($sformatf("fill counter %0d, model %0d", n_fill_pulses, n_fill));
    if (n_retry_pulses != n_retry)
      fail($sformatf("retry counter %0d, model %0d", n_retry_pulses, n_retry));
    if (n_replay == 0 && p_replay > 0) fail("no replay was exercised");
    if (n_evict == 0 && p_evict > 0) fail("no eviction was exercised");
    if (n_retry == 0) fail("no RetryAck was exercised");
    if (n_tx_data == 0 || n_tx_reg_ok == 0 || n_tx_fail == 0)
      fail("a transactional class outcome was not exercised");
    if (cov_queue_full == 0 || cov_queue_alloc == 0 || cov_granted_to_queue == 0)
      fail("the request queue was not filled, drained and granted into");

    $display("cycles %0d done %0d alloc %0d retry %0d grant %0d crt %0d fill %0d fwd %0d dbid %0d",
             cycle, n_done, n_alloc, n_retry, n_grant, n_credit_return, n_fill, n_fwd, n_dbid);
    $display(
        "replay %0d evict %0d evict_early_read %0d stale_dirty %0d upg_fail %0d mem_err %0d ack_full_cycles %0d",
        n_replay, n_evict, n_evict_early, n_stale_drop, n_upgrade_fail, n_mem_err, n_ack_full);
    $display(
        "coverage: park trk %0d ack %0d evb %0d, ready->park %0d, pipe->park %0d, redirect ack %0d evb %0d",
        cov_park_trk, cov_park_ack, cov_park_evb, cov_ready_to_park, cov_pipe_to_park,
        cov_redirect_ack, cov_redirect_evb);
    $display("transactional: data %0d, registrations granted %0d, lost %0d (after early read %0d)",
             n_tx_data, n_tx_reg_ok, n_tx_fail, n_tx_fail_early);
    $display(
        "coverage: eviction shadow %0d, CompAck before retire %0d, CompAck during retire %0d, ack entry ended at allocation %0d",
        cov_shadow, cov_acked_early, cov_late_ack, cov_ack_gone);
    if (cov_park_trk == 0 || cov_park_ack == 0 || cov_park_evb == 0 || cov_ready_to_park == 0 ||
        cov_redirect_ack == 0 || cov_acked_early == 0)
      fail("a required sequencer path was not exercised");
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 400000);
    $error("watchdog: simulation cycle limit");
    $finish;
  end

endmodule
