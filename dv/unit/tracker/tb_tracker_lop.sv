// ============================================================================
// tb_tracker_lop.sv : tracker far atomics and DMA requests testbench
// ============================================================================
`include "bhn_defs.vh"

// The model keeps its bookkeeping in int and compares it with the sized
// protocol constants, so width warnings are turned off for this file.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_tracker_lop;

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
  parameter WBB_LINES = 4;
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
  // One line per place
  localparam LINES = (TRACKERS + RQ_ENTRIES + 2 > 8) ? TRACKERS + RQ_ENTRIES + 2 : 8;
  localparam MAX_REQUESTS = 256;

  // Request kinds
  localparam int K_READ = 0;
  localparam int K_ATOMIC = 1;
  localparam int K_DMA_READ = 2;
  localparam int K_DMA_WRITE = 3;

  // Directory states
  localparam int D_I = 0;
  localparam int D_S = 1;
  localparam int D_E = 2;

  // Write-back line states
  localparam int W_FREE = 0;
  localparam int W_HELD = 1;
  localparam int W_COMMIT = 2;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic trk_req_valid = 1'b0, trk_req_ready, trk_req_granted = 1'b0;
  logic [`BHN_RC_W-1:0] trk_req_class = '0;
  logic [CORE_W-1:0] trk_req_src = '0;
  logic [`BHN_TAG_W-1:0] trk_req_tag = '0;
  logic [`BHN_ADDR_W-1:0] trk_req_addr = '0;
  logic [2:0] trk_req_atomic_op = '0;
  logic dma_req_valid = 1'b0, dma_req_ready, dma_req_write = 1'b0, dma_req_full = 1'b0;
  logic [DMA_W-1:0] dma_req_entry = '0;
  logic [`BHN_ADDR_W-1:0] dma_req_addr = '0;
  logic crt_ready;
  logic cack_valid = 1'b0;
  logic [CORE_W-1:0] cack_src = '0;
  logic [LINE_W-1:0] cack_line = '0;
  logic rsp_trk_valid, rsp_trk_ready = 1'b1;
  logic [`BHN_RSP_W-1:0] rsp_trk_flit;
  logic iss_valid, iss_ready = 1'b0;
  logic [TRK_W-1:0] iss_id;
  logic [`BHN_RC_W-1:0] iss_class;
  logic [CORE_W-1:0] iss_src;
  logic [`BHN_ADDR_W-1:0] iss_addr;
  logic d3_valid = 1'b0, d3_fail = 1'b0, d3_snp_valid = 1'b0, d3_need_wbl = 1'b0;
  logic d3_need_ack = 1'b0, d3_replay = 1'b0;
  logic [TRK_W-1:0] d3_id = '0;
  logic [2:0] d3_snp_op = '0;
  logic [NUM_CORES-1:0] d3_snp_tgt = '0;
  logic [1:0] d3_grant = '0, d3_status = '0;
  logic [TRACKERS-1:0] lock_valid;
  logic [TRACKERS*SET_W-1:0] lock_set;
  logic [TRACKERS*WAY_W-1:0] lock_way;
  logic [ACK_ENTRIES-1:0] alock_valid;
  logic [ACK_ENTRIES*SET_W-1:0] alock_set;
  logic [ACK_ENTRIES*WAY_W-1:0] alock_way;
  logic snp_cmd_valid, snp_cmd_ready = 1'b0, snp_cmd_dirty_ok;
  logic [TRK_W-1:0] snp_cmd_id;
  logic [2:0] snp_cmd_op;
  logic [NUM_CORES-1:0] snp_cmd_tgt;
  logic [`BHN_ADDR_W-1:0] snp_cmd_addr;
  logic [CORE_W-1:0] snp_cmd_rq_node;
  logic [`BHN_TAG_W-1:0] snp_cmd_rq_tag;
  logic snp_done_valid = 1'b0, snp_done_fwd = 1'b0, snp_done_dirty = 1'b0;
  logic [TRK_W-1:0] snp_done_id = '0;
  logic mrd_valid, mrd_ready = 1'b0, mrd_done_valid = 1'b0, mrd_done_err = 1'b0;
  logic [TRK_W-1:0] mrd_id, mrd_done_id = '0;
  logic [LINE_W-1:0] mrd_line;
  logic wbl_req_valid, wbl_req_ready = 1'b0, wbl_rel_valid, steer_valid, steer_opnd;
  logic [LINE_W-1:0] wbl_req_line, steer_line;
  logic [WBL_W-1:0] wbl_idx = '0, wbl_rel_idx, steer_wbl;
  logic [`BHN_TAG_W-1:0] steer_tag;
  logic dat_done_valid = 1'b0;
  logic [`BHN_TAG_W-1:0] dat_done_tag = '0;
  logic snd_valid, snd_ready = 1'b0, snd_done_valid = 1'b0;
  logic [TRK_W-1:0] snd_id, snd_done_id = '0;
  logic [CORE_W-1:0] snd_node;
  logic [`BHN_TAG_W-1:0] snd_tag;
  logic [1:0] snd_state, snd_status;
  logic lop_valid, lop_ready = 1'b0, lop_err, lop_done_valid = 1'b0;
  logic [TRK_W-1:0] lop_id, lop_done_id = '0;
  logic [1:0] lop_kind;
  logic [2:0] lop_aop, lop_word;
  logic [CORE_W-1:0] lop_node;
  logic [`BHN_TAG_W-1:0] lop_tag;
  logic [WBL_W-1:0] lop_wbl;
  logic err_valid;
  logic [3:0] err_code;
  logic [5:0] err_node;
  logic [1:0] err_chan;
  logic [`BHN_ADDR_W-1:0] err_addr;
  logic cnt_fill, cnt_retry;
  logic [EVB_ENTRIES-1:0] evb_valid = '0;
  logic [EVB_ENTRIES*LINE_W-1:0] evb_line = '0;
  logic evb_new_valid = 1'b0, evb_end_valid = 1'b0;
  logic [EVB_W-1:0] evb_new_id = '0, evb_end_id = '0;
  logic [LINE_W-1:0] evb_new_line = '0;

  // Inputs held constant
  wire               crt_valid      = 1'b0;
  wire [CORE_W-1:0]  crt_src        = '0;
  wire [2:0]         blk_set_valid  = 3'b000;
  wire [3*SET_W-1:0] blk_set        = '0;
  wire               blk_bank_valid = 1'b0;
  wire [BANK_W-1:0]  blk_bank       = '0;
  wire [WAY_W-1:0]   d3_way         = '0;
  wire [CORE_W-1:0]  d3_owner       = '0;
  wire               d3_data_mem    = 1'b1;
  wire               d3_data_none   = 1'b0;
  wire               d3_wb_accept   = 1'b0;
  wire               d3_lock        = 1'b0;

  `include "tracker_dut.svh"

  // ==========================================================================
  // Model state
  // ==========================================================================
  int cycle = 0;
  int errors = 0;

  // Knobs
  int p_stall = 20;
  int mem_latency_min = 3;
  int mem_latency_max = 20;
  bit hold_mem = 0;
  bit rsp_always = 0;
  int p_evict = 0;
  int evb_hold_max = 30;

  // Requests
  int r_next = 0;
  int r_kind[MAX_REQUESTS];
  int r_core[MAX_REQUESTS];
  int r_line[MAX_REQUESTS];
  int r_word[MAX_REQUESTS];
  int r_atomic_op[MAX_REQUESTS];
  int r_entry[MAX_REQUESTS];
  bit r_full[MAX_REQUESTS];
  bit r_active[MAX_REQUESTS];
  bit r_mem_err[MAX_REQUESTS];
  bit r_granted[MAX_REQUESTS];
  bit r_done[MAX_REQUESTS];
  int r_trk[MAX_REQUESTS];
  bit r_looked[MAX_REQUESTS];
  bit r_snooped[MAX_REQUESTS];
  bit r_need_wbl[MAX_REQUESTS];
  bit r_snp_done[MAX_REQUESTS];
  bit r_dirty[MAX_REQUESTS];
  bit r_operand_steered[MAX_REQUESTS];
  bit r_dbid[MAX_REQUESTS];
  bit r_operand_in[MAX_REQUESTS];
  bit r_fail[MAX_REQUESTS];
  bit r_raced[MAX_REQUESTS];

  // Directory and memory, by line
  int dir_state[LINES];
  int dir_owner[LINES];
  bit [NUM_CORES-1:0] dir_sharers[LINES];
  bit line_dirty[LINES];
  int mem_version[LINES];
  int latest[LINES];
  int taken_q[LINES][$];
  int looked_q[LINES][$];

  // Eviction buffer stand-in, by entry
  bit evb_open[EVB_ENTRIES];
  int evb_line_index[EVB_ENTRIES];
  int evb_born[EVB_ENTRIES];
  int evb_end_at[EVB_ENTRIES];
  int evb_write_at[EVB_ENTRIES];  // -1 once written, or for a clean victim
  int evb_data[EVB_ENTRIES];
  int evb_shown[EVB_ENTRIES];

  // Presentation queues
  int req_q[$];
  int dma_q[$];
  int retry_q[NUM_CORES][$];
  int dma_request[DMA_ENTRIES];
  int req_current = -1;
  int dma_current = -1;

  // Pipeline stand-in
  int pipe_id[3];
  bit pipe_valid[3];

  // Memory reads by tracker
  bit rd_out[TRACKERS];
  bit rd_served[TRACKERS];
  int read_due[TRACKERS];
  int rd_line[TRACKERS];
  int rd_request[TRACKERS];
  int lb_version[TRACKERS];
  int lb_request[TRACKERS];

  // Write-back lines
  int wbl_state[WBB_LINES];
  int wbl_line_of[WBB_LINES];
  int wbl_due[WBB_LINES];
  int wbl_version[WBB_LINES];
  int wbl_user[WBB_LINES];
  int steer_kind[TRACKERS];  // 0 none, 1 write-back line, 2 operand
  int steer_index[TRACKERS];

  // Delayed answers
  int snp_due[TRACKERS];
  bit snp_out[TRACKERS];
  int write_data_due[TRACKERS];
  bit write_data_out[TRACKERS];
  int send_due[TRACKERS];
  bit send_out[TRACKERS];
  int lop_due[TRACKERS];
  bit lop_out[TRACKERS];
  int ack_due[MAX_REQUESTS];
  bit ack_out[MAX_REQUESTS];
  int dirty_write_data_due[TRACKERS];
  bit dirty_write_data_out[TRACKERS];

  // Events and coverage
  int grant_log[$];  // core number, or NUM_CORES for the DMA port
  int n_fill_pulses = 0;
  int n_retry_pulses = 0;
  int n_fill = 0;
  int n_retry = 0;
  int n_atomic = 0;
  int n_atomic_fail = 0;
  int n_atomic_err = 0;
  int n_dma_read = 0;
  int n_dma_write = 0;
  int n_dma_err = 0;
  int n_dirty = 0;
  int n_dma_refused = 0;
  int n_both_wait = 0;
  int max_atomic_overlap = 0;
  int n_operand_lost = 0;
  int operand_wait = 0;
  int operand_wait_max = 0;
  int wbl_run = 0;
  int wbl_run_max = 0;
  int req_streak = 0;
  int max_req_streak = 0;
  int n_race[3];  // by kind: atomic, DMA read, DMA write
  int n_race_done[3];
  int n_race_dirty = 0;
  int n_evict = 0;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [`BHN_ADDR_W-1:0] line_addr(int l);
    logic [`BHN_ADDR_W-1:0] a;
    a = '0;
    a[9+:SET_W] = l % SETS;
    a[20+:8] = 8'h40 + l;
    return a;
  endfunction

  `include "tracker_helpers.svh"

  function automatic bit is_dma(int r);
    return (r_kind[r] == K_DMA_READ) || (r_kind[r] == K_DMA_WRITE);
  endfunction

  // Request held by a tracker
  function automatic int request_of(int id);
    logic [ `BHN_RC_W-1:0] request_class;
    logic [`BHN_TAG_W-1:0] tag;
    request_class = u_dut.ent_class[id*`BHN_RC_W+:`BHN_RC_W];
    tag = u_dut.ent_tag[id*`BHN_TAG_W+:`BHN_TAG_W];
    if ((request_class == `BHN_RC_DMA_READ) || (request_class == `BHN_RC_DMA_WRITE))
      return dma_request[tag];
    return tag;
  endfunction

  function automatic int free_dma_entry();
    for (int e = 0; e < DMA_ENTRIES; e++) begin
      if (dma_request[e] < 0) return e;
    end
    return -1;
  endfunction

  function automatic int next_version(int l);
    latest[l] = latest[l] + 1;
    return latest[l];
  endfunction

  function automatic bit evb_holds(int l);
    for (int e = 0; e < EVB_ENTRIES; e++) begin
      if (evb_open[e] && evb_line_index[e] == l) return 1;
    end
    return 0;
  endfunction

  // A victim must be present and unlocked, with no write of it in flight.
  function automatic bit victim_ok(int l);
    if (dir_state[l] == D_I || evb_holds(l)) return 0;
    for (int w = 0; w < WBB_LINES; w++) begin
      if (wbl_state[w] != W_FREE && wbl_line_of[w] == l) return 0;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      int held;
      held = line_index_of(u_dut.ent_line[t*LINE_W+:LINE_W]);
      if (u_dut.ent_valid[t] && u_dut.ent_past_d3[t] && held == l) return 0;
    end
    for (int a = 0; a < ACK_ENTRIES; a++) begin
      if (u_dut.alock_valid[a] && line_index_of(u_dut.ack_line[a*LINE_W+:LINE_W]) == l) return 0;
    end
    for (int r = 0; r < MAX_REQUESTS; r++) begin
      if (!r_done[r] && r_looked[r] && r_line[r] == l) return 0;
    end
    return 1;
  endfunction

  // ==========================================================================
  // Request creation
  // ==========================================================================
  function automatic int new_request(int kind, int core, int l);
    int r;
    r = r_next;
    r_next = (r_next + 1) % MAX_REQUESTS;
    if (!r_done[r]) $error("request slot %0d reused before it finished", r);
    r_kind[r] = kind;
    r_core[r] = core;
    r_line[r] = l;
    r_word[r] = $urandom_range(7);
    r_atomic_op[r] = $urandom_range(5);
    r_entry[r] = -1;
    r_full[r] = 1'b0;
    r_active[r] = 1'b0;
    r_mem_err[r] = 1'b0;
    r_granted[r] = 1'b0;
    r_done[r] = 1'b0;
    r_trk[r] = -2;
    r_looked[r] = 1'b0;
    r_snooped[r] = 1'b0;
    r_need_wbl[r] = 1'b0;
    r_snp_done[r] = 1'b0;
    r_dirty[r] = 1'b0;
    r_operand_steered[r] = 1'b0;
    r_dbid[r] = 1'b0;
    r_operand_in[r] = 1'b0;
    r_fail[r] = 1'b0;
    r_raced[r] = 1'b0;
    ack_out[r] = 1'b0;
    return r;
  endfunction

  task automatic core_req(int kind, int core, int l, bit active = 0, bit mem_err = 0);
    int r;
    r = new_request(kind, core, l);
    r_active[r] = active;
    r_mem_err[r] = mem_err;
    req_q.push_back(r);
  endtask

  task automatic dma_req(bit write, bit full, int l, bit mem_err = 0);
    int r;
    r = new_request(write ? K_DMA_WRITE : K_DMA_READ, 0, l);
    r_full[r]    = write && full;
    r_mem_err[r] = mem_err;
    dma_q.push_back(r);
  endtask

  // ==========================================================================
  // Directory decision at D3
  // ==========================================================================
  task automatic decide(int id);
    int r;
    int l;
    bit [NUM_CORES-1:0] holders;
    r = request_of(id);
    l = r_line[r];
    if (r_looked[r]) fail($sformatf("request %0d looked up twice", r));
    r_looked[r] = 1'b1;
    r_trk[r] = id;
    looked_q[l].push_back(r);
    d3_valid     <= 1'b1;
    d3_id        <= id;
    d3_fail      <= 1'b0;
    d3_status    <= `BHN_ST_OK;
    d3_snp_valid <= 1'b0;
    d3_snp_op    <= `BHN_SNP_INV;
    d3_snp_tgt   <= '0;
    d3_need_wbl  <= 1'b0;
    d3_need_ack  <= 1'b0;
    d3_grant     <= `BHN_CS_I;
    holders = (dir_state[l] == D_E) ? (1 << dir_owner[l]) : dir_sharers[l];
    case (r_kind[r])
      K_READ: begin
        d3_need_ack <= 1'b1;
        if (dir_state[l] == D_E && dir_owner[l] != r_core[r]) begin
          // The owner forwards and keeps a shared copy.
          d3_snp_valid <= 1'b1;
          d3_snp_op    <= `BHN_SNP_FWD_SHARED;
          d3_snp_tgt   <= holders;
          d3_need_wbl  <= 1'b1;
          d3_grant     <= `BHN_CS_S;
          r_snooped[r] = 1'b1;
          r_need_wbl[r] = 1'b1;
          r_dirty[r] = line_dirty[l];
          line_dirty[l] = 1'b0;
          dir_state[l] = D_S;
          dir_sharers[l] = holders | (1 << r_core[r]);
        end else if (dir_state[l] == D_I) begin
          d3_grant <= `BHN_CS_E;
          dir_state[l]  = D_E;
          dir_owner[l]  = r_core[r];
          line_dirty[l] = chance(50);
        end else begin
          d3_grant <= `BHN_CS_S;
          if (dir_state[l] == D_S) dir_sharers[l] |= (1 << r_core[r]);
        end
      end
      K_ATOMIC, K_DMA_WRITE, K_DMA_READ: begin
        if (r_kind[r] == K_ATOMIC && r_active[r]) begin
          d3_fail   <= 1'b1;
          d3_status <= `BHN_ST_FAIL;
          r_fail[r] = 1'b1;
        end else if ((r_kind[r] != K_DMA_READ && holders != 0) ||
                     (r_kind[r] == K_DMA_READ && dir_state[l] == D_E)) begin
          d3_snp_valid <= 1'b1;
          d3_snp_tgt   <= holders;
          d3_need_wbl  <= (dir_state[l] == D_E);
          r_snooped[r] = 1'b1;
          r_need_wbl[r] = (dir_state[l] == D_E);
          r_dirty[r] = (dir_state[l] == D_E) && line_dirty[l];
          line_dirty[l] = 1'b0;
          dir_state[l] = D_I;
          dir_sharers[l] = '0;
        end
      end
      default: fail("unknown request kind");
    endcase
  endtask

  // ==========================================================================
  // Eviction buffer stand-in, one cycle
  // ==========================================================================
  function automatic bit line_in_pipe(int l);
    for (int s = 1; s < 3; s++) begin
      if (pipe_valid[s] && r_line[request_of(pipe_id[s])] == l) return 1;
    end
    return 0;
  endfunction

  // A victim is taken only from the lines of atomic and DMA entries that have
  // not passed D3, so every insertion builds the race. The issue slot of the
  // insertion cycle is withheld, as the set interlock of the pipeline does.
  // That interlock also keeps a victim's own lookups out of D1 to D3, so a
  // line in flight is never chosen.
  task automatic eviction(int busy_line);
    int free_entry;
    int pick;
    int l;
    int r;
    bit dirty;
    bit free_line;
    bit ended;
    logic [EVB_ENTRIES-1:0] valid_vec;
    logic [EVB_ENTRIES*LINE_W-1:0] line_vec;

    // Victim data, then entry end
    evb_new_valid <= 1'b0;
    evb_end_valid <= 1'b0;
    ended = 1'b0;
    for (int e = 0; e < EVB_ENTRIES; e++) begin
      if (evb_open[e] && evb_write_at[e] >= 0 && cycle >= evb_write_at[e]) begin
        mem_version[evb_line_index[e]] = evb_data[e];
        evb_write_at[e] = -1;
      end
      if (evb_open[e] && evb_write_at[e] < 0 && cycle >= evb_end_at[e] && !ended) begin
        ended = 1'b1;
        evb_open[e] = 1'b0;
        evb_end_valid <= 1'b1;
        evb_end_id    <= e;
      end
    end

    // New victim
    free_entry = -1;
    for (int e = EVB_ENTRIES - 1; e >= 0; e--) begin
      if (!evb_open[e]) free_entry = e;
    end
    pick = -1;
    if (free_entry >= 0 && p_evict > 0) begin
      for (int t = 0; t < TRACKERS; t++) begin
        if (u_dut.ent_valid[t] && !u_dut.ent_past_d3[t]) begin
          r = request_of(t);
          l = r_line[r];
          if (r_kind[r] != K_READ && l != busy_line) begin
            free_line = victim_ok(l) && !line_in_pipe(l);
            if (free_line && chance(p_evict)) pick = l;
          end
        end
      end
    end
    if (pick >= 0) begin
      l = pick;
      dirty = (dir_state[l] == D_E) && line_dirty[l];
      evb_open[free_entry] = 1'b1;
      evb_line_index[free_entry] = l;
      evb_born[free_entry] = cycle;
      evb_end_at[free_entry] = cycle + 2 + $urandom_range(evb_hold_max);
      evb_write_at[free_entry] = -1;
      if (dirty) begin
        evb_data[free_entry] = next_version(l);
        evb_write_at[free_entry] = cycle + 1 + $urandom_range(evb_end_at[free_entry] - cycle - 2);
      end
      set_line(l, D_I, 0, '0, 0);
      evb_new_valid <= 1'b1;
      evb_new_id    <= free_entry;
      evb_new_line  <= line_addr(l) [`BHN_ADDR_W-1:6];
      iss_ready     <= 1'b0;
      n_evict++;
      for (int t = 0; t < TRACKERS; t++) begin
        if (u_dut.ent_valid[t] && !u_dut.ent_past_d3[t] && r_line[request_of(t)] == l) begin
          r = request_of(t);
          if (r_kind[r] != K_READ) begin
            r_raced[r] = 1'b1;
            n_race[r_kind[r]-1]++;
            if (dirty) n_race_dirty++;
          end
        end
      end
    end

    // Entries become visible the cycle after their insertion.
    valid_vec = '0;
    line_vec  = '0;
    for (int e = 0; e < EVB_ENTRIES; e++) begin
      valid_vec[e] = evb_open[e] && (evb_born[e] < cycle);
      if (valid_vec[e]) evb_shown[e] = evb_line_index[e];
      line_vec[e*LINE_W+:LINE_W] = line_addr(evb_shown[e]) [`BHN_ADDR_W-1:6];
    end
    evb_valid <= valid_vec;
    evb_line  <= line_vec;
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================
  task automatic observe();
    int r;
    int l;
    int id;
    logic [`BHN_RSP_OP_W-1:0] op;
    int node;
    int tag;
    int busy_atomics;

    // REQ and DMA requests taken
    if (trk_req_valid && trk_req_ready) begin
      r = req_current;
      taken_q[r_line[r]].push_back(r);
      req_current = -1;
    end
    if (dma_req_valid && dma_req_ready) begin
      r = dma_current;
      taken_q[r_line[r]].push_back(r);
      dma_current = -1;
      if (trk_req_valid && trk_req_ready) fail("REQ and DMA requests taken in one cycle");
    end

    // REQ goes first at most once while a DMA request with a place waits
    if (!dma_req_valid || dma_req_ready) req_streak = 0;
    else if (trk_req_valid && trk_req_ready && u_dut.u_alloc.dma_room) begin
      req_streak++;
      if (req_streak > max_req_streak) max_req_streak = req_streak;
    end
    if (dma_req_valid && trk_req_valid) n_both_wait++;
    if (u_dut.dma_refuse) n_dma_refused++;

    // Grant queue reservations
    if (u_dut.u_alloc.grant_fire) begin
      grant_log.push_back(u_dut.gq_head_dma ? NUM_CORES : int'(u_dut.u_alloc.gq_queue_place));
    end

    // Pipeline issue
    if (iss_valid && iss_ready) begin
      r = request_of(iss_id);
      if (is_dma(r) && iss_src != 0) fail("DMA request issued with a nonzero source");
      pipe_valid[0] = 1'b1;
      pipe_id[0] = iss_id;
    end

    // Memory reads
    if (mrd_valid && mrd_ready) begin
      id = mrd_id;
      r  = request_of(id);
      if (rd_out[id]) fail($sformatf("second read for tracker %0d while one is out", id));
      if (line_index_of(mrd_line) != r_line[r]) fail("memory read of the wrong line");
      if (r_kind[r] == K_DMA_WRITE && r_full[r]) fail("full DMA write read memory");
      // Only core reads read early, and they drop that data after a dirty snoop.
      if (r_kind[r] != K_READ && !r_looked[r]) fail("atomic or DMA read before its lookup");
      if (r_kind[r] != K_READ && r_snooped[r] && !r_snp_done[r])
        fail("atomic or DMA read before its snoop finished");
      if (r_kind[r] != K_READ && evb_holds(r_line[r]))
        fail($sformatf("request %0d read line %0d before its eviction ended", r, r_line[r]));
      rd_out[id]     = 1'b1;
      rd_served[id]  = 1'b0;
      rd_line[id]    = r_line[r];
      rd_request[id] = r;
      read_due[id]   = cycle + $urandom_range(mem_latency_max, mem_latency_min);
    end

    // Write-back reservations and releases
    if (wbl_req_valid && wbl_req_ready) begin
      if (wbl_state[wbl_idx] != W_FREE) fail("reservation of a busy write-back line");
      wbl_state[wbl_idx]   = W_HELD;
      wbl_line_of[wbl_idx] = line_index_of(wbl_req_line);
    end
    if (wbl_rel_valid) begin
      if (wbl_state[wbl_rel_idx] != W_HELD) fail("release of a line that is not held");
      wbl_state[wbl_rel_idx] = W_FREE;
    end

    // Steering
    if (steer_valid) begin
      id = steer_tag;
      r  = request_of(id);
      if (steer_opnd) begin
        if (r_kind[r] != K_ATOMIC || r_fail[r]) fail("operand steer for a request without one");
        if (r_snooped[r] && !r_snp_done[r]) fail("operand steer before the snoop finished");
        steer_kind[id] = 2;
        r_operand_steered[r] = 1'b1;
      end else begin
        if (!r_need_wbl[r] || r_snp_done[r]) fail("steer of a line that is not a snoop line");
        if (wbl_state[steer_wbl] != W_HELD || wbl_line_of[steer_wbl] != r_line[r])
          fail("steering to a write-back line that is not reserved");
        steer_kind[id]  = 1;
        steer_index[id] = steer_wbl;
      end
    end

    // Snoop commands
    if (snp_cmd_valid && snp_cmd_ready) begin
      id = snp_cmd_id;
      r  = request_of(id);
      if (!r_snooped[r]) fail("snoop for a request whose lookup needed none");
      if (snp_cmd_dirty_ok != r_need_wbl[r]) fail("snoop dirty_ok differs from need_wbl");
      if (r_need_wbl[r] && steer_kind[id] != 1) fail("snoop sent before its line was steered");
      snp_out[id] = 1'b1;
      snp_due[id] = cycle + 3 + $urandom_range(8);
      if (r_dirty[r]) begin
        dirty_write_data_out[id] = 1'b1;
        dirty_write_data_due[id] = snp_due[id] - 2;
      end
    end

    // Responses
    if (rsp_trk_valid && rsp_trk_ready) begin
      op   = rsp_trk_flit[`BHN_RSP_OP];
      node = rsp_trk_flit[`BHN_RSP_NODE];
      tag  = rsp_trk_flit[`BHN_RSP_TAG];
      case (op)
        `BHN_RSP_RETRY_ACK: begin
          r = tag;
          if (is_dma(r) || r_core[r] != node) fail("RetryAck names no core request");
          n_retry++;
          begin
            int found[$];
            found = taken_q[r_line[r]].find_last_index(x) with (x == r);
            if (found.size() == 0) fail("RetryAck for a request never taken");
            else taken_q[r_line[r]].delete(found[0]);
          end
          retry_q[node].push_back(r);
        end
        `BHN_RSP_CRD_GRANT: begin
          if (retry_q[node].size() == 0) fail("CreditGrant to a core owed nothing");
          else begin
            r = retry_q[node].pop_front();
            r_granted[r] = 1'b1;
            req_q.push_front(r);
          end
        end
        `BHN_RSP_COMP_DBID: begin
          r = tag;
          if (r_kind[r] != K_ATOMIC || r_core[r] != node || r_fail[r] || r_done[r] ||
              !r_looked[r] || r_dbid[r])
            fail("CompDBID names no atomic waiting for one");
          else begin
            id = rsp_trk_flit[`BHN_RSP_DBID];
            if (id != r_trk[r]) fail("CompDBID dbid is not the tracker number");
            if (!r_operand_steered[r] || steer_kind[id] != 2)
              fail("CompDBID before the operand steer");
            r_dbid[r] = 1'b1;
            write_data_out[id] = 1'b1;
            write_data_due[id] = cycle + 2 + $urandom_range(6);
          end
        end
        `BHN_RSP_COMP: begin
          r = tag;
          if (r_kind[r] != K_ATOMIC || r_core[r] != node || !r_fail[r] || r_done[r] || !r_looked[r])
            fail("Comp names no failed atomic");
          else begin
            if (rsp_trk_flit[`BHN_RSP_STATUS] != `BHN_ST_FAIL) fail("failed atomic not FAIL");
            r_done[r] = 1'b1;
            n_atomic_fail++;
          end
        end
        default: fail($sformatf("unexpected response opcode %0h", op));
      endcase
    end

    // Data sends for reads
    if (snd_valid && snd_ready) begin
      id = snd_id;
      r  = request_of(id);
      if (r_kind[r] != K_READ) fail("CompData send for a request that is not a read");
      if (snd_tag != r || snd_node != r_core[r]) fail("CompData to the wrong requester");
      if (lb_request[id] != r || lb_version[id] != latest[r_line[r]])
        fail("read returned stale data");
      if (snd_status != `BHN_ST_OK) fail("CompData status of a good read is not OK");
      send_out[id] = 1'b1;
      send_due[id] = cycle + 2;
    end

    // Line operations
    if (lop_valid && lop_ready) begin
      id = lop_id;
      r  = request_of(id);
      l  = r_line[r];
      if (r_trk[r] != id) begin
        fail($sformatf(
             "line operation from tracker %0d (class %0h tag %0d), request %0d of tracker %0d",
             id,
             u_dut.ent_class[id*`BHN_RC_W+:`BHN_RC_W],
             u_dut.ent_tag[id*`BHN_TAG_W+:`BHN_TAG_W],
             r,
             r_trk[r]
             ));
      end
      case (r_kind[r])
        K_ATOMIC: begin
          if (lop_kind != 2'd0) fail("atomic line operation of the wrong kind");
          if (!r_operand_in[r]) fail("atomic line operation before its operand");
          if (lop_aop != r_atomic_op[r] || lop_word != r_word[r])
            fail("atomic operation or word differ");
          if (lop_node != r_core[r] || lop_tag != r) fail("atomic requester differs");
        end
        K_DMA_WRITE: begin
          if (lop_kind != 2'd1) fail("DMA write line operation of the wrong kind");
          if (lop_tag != r_entry[r]) fail("DMA write entry differs");
        end
        K_DMA_READ: begin
          if (lop_kind != 2'd2) fail("DMA read line operation of the wrong kind");
          if (lop_tag != r_entry[r]) fail("DMA read entry differs");
        end
        default: fail("line operation for a read");
      endcase
      if (r_snooped[r] && !r_snp_done[r]) fail("line operation before the snoop finished");
      if (evb_holds(l))
        fail($sformatf("request %0d line operation before the eviction of line %0d ended", r, l));
      if (r_raced[r]) n_race_done[r_kind[r]-1]++;
      if (lop_err != (r_mem_err[r] && !(r_kind[r] == K_DMA_WRITE && r_full[r])))
        fail("line operation error flag differs from the memory read");
      if (!(r_kind[r] == K_DMA_WRITE && r_full[r])) begin
        if (lb_request[id] != r || rd_out[id]) fail("line operation without its memory data");
        else if (lb_version[id] != latest[l]) fail("line operation on stale data");
      end
      if (r_kind[r] != K_DMA_READ && !lop_err) begin
        if (wbl_state[lop_wbl] != W_HELD || wbl_line_of[lop_wbl] != l)
          fail("result line not reserved for the line");
        wbl_state[lop_wbl] = W_COMMIT;
        wbl_version[lop_wbl] = next_version(l);
        wbl_due[lop_wbl] = -1;
        wbl_user[lop_wbl] = id;
      end
      lop_out[id] = 1'b1;
      lop_due[id] = cycle + 2 + $urandom_range(5);
      if (r_mem_err[r]) begin
        if (r_kind[r] == K_ATOMIC) n_atomic_err++;
        else n_dma_err++;
      end
    end

    // Fills
    if (cnt_fill) n_fill_pulses++;
    if (cnt_retry) n_retry_pulses++;
    if (err_valid) fail("unexpected error event");

    // Atomics between lookup and retirement
    busy_atomics = 0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (u_dut.ent_valid[t] && u_dut.ent_past_d3[t] &&
          u_dut.ent_class[t*`BHN_RC_W+:`BHN_RC_W] == `BHN_RC_ATOMIC)
        busy_atomics++;
    end
    if (busy_atomics > max_atomic_overlap) max_atomic_overlap = busy_atomics;
  endtask

  // ==========================================================================
  // Neighbour answers and inputs
  // ==========================================================================
  task automatic respond();
    int r;
    int busy_line;
    bit sent;

    // Pipeline stand-in, three stages
    d3_valid  <= 1'b0;
    d3_replay <= 1'b0;
    busy_line = -1;
    if (pipe_valid[2]) begin
      busy_line = r_line[request_of(pipe_id[2])];
      decide(pipe_id[2]);
    end
    pipe_valid[2] = pipe_valid[1];
    pipe_id[2] = pipe_id[1];
    pipe_valid[1] = pipe_valid[0];
    pipe_id[1] = pipe_id[0];
    pipe_valid[0] = 1'b0;
    iss_ready <= !chance(p_stall);
    eviction(busy_line);

    // A memory read waits while a write-back line of its line is busy.
    mrd_done_valid <= 1'b0;
    sent = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      bit blocked;
      blocked = 1'b0;
      for (int w = 0; w < WBB_LINES; w++) begin
        if (wbl_state[w] != W_FREE && wbl_line_of[w] == rd_line[t]) blocked = 1'b1;
      end
      if (rd_out[t] && !rd_served[t] && blocked) read_due[t] = read_due[t] + 1;
      if (rd_out[t] && !rd_served[t] && !blocked && cycle >= read_due[t] && !hold_mem && !sent) begin
        sent = 1'b1;
        rd_out[t] = 1'b0;
        r = rd_request[t];
        lb_version[t] = mem_version[rd_line[t]];
        lb_request[t] = r;
        mrd_done_valid <= 1'b1;
        mrd_done_id    <= t;
        mrd_done_err   <= r_mem_err[r];
      end
    end
    mrd_ready <= !chance(p_stall);

    // A committed write-back line reaches memory a little later.
    for (int w = 0; w < WBB_LINES; w++) begin
      if (wbl_state[w] == W_COMMIT && wbl_due[w] >= 0 && cycle >= wbl_due[w]) begin
        mem_version[wbl_line_of[w]] = wbl_version[w];
        wbl_state[w] = W_FREE;
      end
    end
    begin
      int free_wbl;
      free_wbl = -1;
      for (int w = WBB_LINES - 1; w >= 0; w--) begin
        if (wbl_state[w] == W_FREE) free_wbl = w;
      end
      wbl_req_ready <= (free_wbl >= 0) && !chance(p_stall);
      wbl_idx       <= (free_wbl >= 0) ? free_wbl : 0;
    end

    // Dirty snoop data lands in its line before the snoop is done.
    snp_done_valid <= 1'b0;
    dat_done_valid <= 1'b0;
    sent = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (dirty_write_data_out[t] && cycle >= dirty_write_data_due[t] && !sent) begin
        sent = 1'b1;
        dirty_write_data_out[t] = 1'b0;
        r = request_of(t);
        dat_done_valid <= 1'b1;
        dat_done_tag   <= t;
        wbl_state[steer_index[t]] = W_COMMIT;
        wbl_due[steer_index[t]] = cycle + 2 + $urandom_range(6);
        wbl_version[steer_index[t]] = next_version(r_line[r]);
        n_dirty++;
      end
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (write_data_out[t] && cycle >= write_data_due[t] && !sent) begin
        sent = 1'b1;
        write_data_out[t] = 1'b0;
        r = request_of(t);
        r_operand_in[r] = 1'b1;
        dat_done_valid <= 1'b1;
        dat_done_tag   <= t;
      end
    end
    sent = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (snp_out[t] && cycle >= snp_due[t] && !dirty_write_data_out[t] && !sent) begin
        sent = 1'b1;
        snp_out[t] = 1'b0;
        r = request_of(t);
        r_snp_done[r] = 1'b1;
        snp_done_valid <= 1'b1;
        snp_done_id    <= t;
        snp_done_fwd   <= (r_kind[r] == K_READ);
        snp_done_dirty <= r_dirty[r];
        if (r_kind[r] == K_READ) begin
          ack_out[r] = 1'b1;
          ack_due[r] = cycle + 3 + $urandom_range(10);
          n_fill++;
        end
      end
    end
    snp_cmd_ready  <= !chance(p_stall);

    // Data sends
    snd_done_valid <= 1'b0;
    sent = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (send_out[t] && cycle >= send_due[t] && !sent) begin
        sent = 1'b1;
        send_out[t] = 1'b0;
        r = request_of(t);
        snd_done_valid <= 1'b1;
        snd_done_id    <= t;
        ack_out[r] = 1'b1;
        ack_due[r] = cycle + 3 + $urandom_range(10);
        n_fill++;
      end
    end
    snd_ready <= !chance(p_stall);

    // Line operations finish
    lop_done_valid <= 1'b0;
    sent = 1'b0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (lop_out[t] && cycle >= lop_due[t] && !sent) begin
        sent = 1'b1;
        lop_out[t] = 1'b0;
        r = request_of(t);
        lop_done_valid <= 1'b1;
        lop_done_id    <= t;
        for (int w = 0; w < WBB_LINES; w++) begin
          if (wbl_state[w] == W_COMMIT && wbl_due[w] < 0 && wbl_user[w] == t)
            wbl_due[w] = cycle + 2 + $urandom_range(6);
        end
        r_done[r] = 1'b1;
        if (r_kind[r] == K_ATOMIC) n_atomic++;
        else if (r_kind[r] == K_DMA_READ) n_dma_read++;
        else n_dma_write++;
        if (is_dma(r)) dma_request[r_entry[r]] = -1;
      end
    end
    lop_ready  <= !chance(p_stall);

    // CompAck from read requesters
    cack_valid <= 1'b0;
    for (int q = 0; q < MAX_REQUESTS; q++) begin
      if (ack_out[q] && cycle >= ack_due[q]) begin
        ack_out[q] = 1'b0;
        r_done[q]  = 1'b1;
        cack_valid <= 1'b1;
        cack_src   <= r_core[q];
        cack_line  <= line_addr(r_line[q]) [`BHN_ADDR_W-1:6];
        break;
      end
    end

    rsp_trk_ready <= rsp_always || !chance(p_stall);

    // REQ head
    if (req_current < 0 && req_q.size() > 0) req_current = req_q.pop_front();
    if (req_current >= 0) begin
      r = req_current;
      trk_req_valid     <= 1'b1;
      trk_req_class     <= (r_kind[r] == K_ATOMIC) ? `BHN_RC_ATOMIC : `BHN_RC_READ_SHARED;
      trk_req_src       <= r_core[r];
      trk_req_tag       <= r;
      trk_req_addr      <= line_addr(r_line[r]) | (r_word[r] << 3);
      trk_req_granted   <= r_granted[r];
      trk_req_atomic_op <= (r_kind[r] == K_ATOMIC) ? r_atomic_op[r] : 3'd0;
    end else begin
      trk_req_valid <= 1'b0;
    end

    // DMA port
    if (dma_current < 0 && dma_q.size() > 0 && free_dma_entry() >= 0) begin
      dma_current = dma_q.pop_front();
      r_entry[dma_current] = free_dma_entry();
      dma_request[r_entry[dma_current]] = dma_current;
    end
    if (dma_current >= 0) begin
      r = dma_current;
      dma_req_valid <= 1'b1;
      dma_req_write <= (r_kind[r] == K_DMA_WRITE);
      dma_req_full  <= r_full[r];
      dma_req_entry <= r_entry[r];
      dma_req_addr  <= line_addr(r_line[r]) | (r_word[r] << 3);
    end else begin
      dma_req_valid <= 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      observe();
      respond();
      cycle++;
    end
  end

  // An operand steer waits at most one cycle behind write-back reservations.
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_send.opnd_any && u_dut.u_send.wbl_fire) n_operand_lost++;
      if (u_dut.u_send.opnd_any && !u_dut.u_send.opnd_fire) operand_wait++;
      else operand_wait = 0;
      if (operand_wait > operand_wait_max) operand_wait_max = operand_wait;
      if (u_dut.u_send.wbl_fire) wbl_run++;
      else wbl_run = 0;
      if (wbl_run > wbl_run_max) wbl_run_max = wbl_run;
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  function automatic bit quiet();
    if (req_q.size() != 0 || dma_q.size() != 0 || req_current >= 0 || dma_current >= 0) return 0;
    for (int c = 0; c < NUM_CORES; c++) if (retry_q[c].size() != 0) return 0;
    if (u_dut.ent_valid != '0 || u_dut.alock_valid != '0) return 0;
    for (int w = 0; w < WBB_LINES; w++) if (wbl_state[w] != W_FREE) return 0;
    for (int e = 0; e < EVB_ENTRIES; e++) if (evb_open[e]) return 0;
    return 1;
  endfunction

  task automatic drain(string name);
    int start;
    start = cycle;
    while (!quiet()) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%s: did not finish", name));
        return;
      end
    end
    repeat (20) @(posedge clk);
    for (int r = 0; r < MAX_REQUESTS; r++) begin
      if (!r_done[r]) fail($sformatf("%s: request %0d never finished", name, r));
      r_done[r] = 1'b1;
    end
    check_lines(name);
  endtask

  // Every line was looked up in the order its requests were taken.
  task automatic check_lines(string name);
    for (int l = 0; l < LINES; l++) begin
      if (taken_q[l].size() != looked_q[l].size()) begin
        fail($sformatf(
             "%s: line %0d taken %0d requests, looked up %0d",
             name,
             l,
             taken_q[l].size(),
             looked_q[l].size()
             ));
      end else begin
        for (int k = 0; k < taken_q[l].size(); k++) begin
          if (taken_q[l][k] != looked_q[l][k])
            fail($sformatf("%s: line %0d request %0d looked up out of order", name, l, k));
        end
      end
      taken_q[l].delete();
      looked_q[l].delete();
    end
  endtask

  task automatic set_line(int l, int state, int owner, bit [NUM_CORES-1:0] sharers, bit dirty);
    dir_state[l]   = state;
    dir_owner[l]   = owner;
    dir_sharers[l] = sharers;
    line_dirty[l]  = dirty;
  endtask

  // Atomics against every holder state
  task automatic atomic_cases();
    for (int k = 0; k < 8; k++) begin
      case (k % 4)
        0: set_line(k, D_I, 0, '0, 0);
        1: set_line(k, D_S, 0, 4'b0110, 0);
        2: set_line(k, D_E, 2, '0, 0);
        default: set_line(k, D_E, 3, '0, 1);
      endcase
      core_req(K_ATOMIC, k % NUM_CORES, k);
    end
    drain("atomics");
    // Requester among the holders
    set_line(0, D_E, 1, '0, 1);
    set_line(1, D_S, 0, 4'b0011, 0);
    core_req(K_ATOMIC, 1, 0);
    core_req(K_ATOMIC, 0, 1);
    drain("atomics on own lines");
  endtask

  task automatic failure_cases();
    // Atomic inside a transaction
    set_line(2, D_E, 3, '0, 1);
    core_req(K_ATOMIC, 1, 2, 1);
    core_req(K_ATOMIC, 2, 3, 1);
    drain("atomic FAIL");
    if (dir_state[2] != D_E) fail("failed atomic changed the directory");
    // Memory read errors
    set_line(4, D_E, 0, '0, 1);
    core_req(K_ATOMIC, 3, 4, 0, 1);
    core_req(K_ATOMIC, 2, 5, 0, 1);
    dma_req(0, 0, 6, 1);
    dma_req(1, 0, 7, 1);
    drain("memory read errors");
  endtask

  task automatic dma_cases();
    set_line(0, D_E, 1, '0, 1);
    set_line(1, D_E, 2, '0, 0);
    set_line(2, D_S, 0, 4'b1010, 0);
    set_line(3, D_I, 0, '0, 0);
    for (int l = 0; l < 4; l++) dma_req(0, 0, l);
    drain("DMA reads");
    set_line(0, D_E, 1, '0, 1);
    set_line(1, D_E, 2, '0, 0);
    set_line(2, D_S, 0, 4'b1010, 0);
    set_line(3, D_I, 0, '0, 0);
    set_line(4, D_E, 3, '0, 1);
    set_line(5, D_S, 0, 4'b0101, 0);
    for (int l = 0; l < 6; l++) dma_req(1, l >= 3, l);
    drain("DMA writes");
  endtask

  // Every tracker and queue place is held by reads whose memory data is
  // held back. Two cores are retried, then the DMA port, then a third core,
  // and the places freed later go to them in that order.
  task automatic dma_full_set();
    int order[$];
    int retries;
    retries = n_retry;
    hold_mem = 1;
    rsp_always = 1;
    for (int k = 0; k < TRACKERS + RQ_ENTRIES; k++) begin
      set_line(k, D_I, 0, '0, 0);
      core_req(K_READ, k % NUM_CORES, k);
    end
    while (req_q.size() != 0 || req_current >= 0) @(posedge clk);
    repeat (10) @(posedge clk);
    core_req(K_ATOMIC, 0, TRACKERS + RQ_ENTRIES);
    repeat (12) @(posedge clk);
    core_req(K_ATOMIC, 1, TRACKERS + RQ_ENTRIES + 1);
    repeat (12) @(posedge clk);
    dma_req(0, 0, 0);
    repeat (12) @(posedge clk);
    if (!u_dut.dma_queued) fail("DMA port not waiting in the grant queue");
    core_req(K_ATOMIC, 2, 1);
    repeat (12) @(posedge clk);
    if (n_retry != retries + 3)
      fail($sformatf("expected three RetryAcks, saw %0d", n_retry - retries));
    grant_log.delete();
    hold_mem = 0;
    drain("DMA behind a full tracker set");
    rsp_always = 0;
    order = '{0, 1, NUM_CORES, 2};
    if (grant_log.size() != 4) fail($sformatf("expected four grants, saw %0d", grant_log.size()));
    else
      for (int k = 0; k < 4; k++)
        if (grant_log[k] != order[k])
          fail($sformatf("grant %0d went to place %0d, not %0d", k, grant_log[k], order[k]));
  endtask

  // Core and DMA on one line
  task automatic same_line_mix();
    set_line(0, D_I, 0, '0, 0);
    for (int k = 0; k < 3; k++) begin
      core_req(K_READ, k % NUM_CORES, 0);
      dma_req(k % 2, k == 1, 0);
      core_req(K_ATOMIC, (k + 1) % NUM_CORES, 0);
      dma_req(0, 0, 0);
    end
    drain("DMA and cores on one line");
  endtask

  task automatic atomics_one_line();
    set_line(5, D_E, 1, '0, 1);
    for (int k = 0; k < 2 * NUM_CORES; k++) core_req(K_ATOMIC, k % NUM_CORES, 5);
    drain("atomics to one line");
  endtask

  task automatic atomics_many_lines();
    max_atomic_overlap = 0;
    for (int k = 0; k < TRACKERS; k++) begin
      set_line(k, D_I, 0, '0, 0);
      core_req(K_ATOMIC, k % NUM_CORES, k);
    end
    drain("atomics to distinct lines");
    if (max_atomic_overlap < 2) fail("atomics to distinct lines never overlapped");
  endtask

  // Atomics and full DMA writes on distinct lines, queued beyond the
  // trackers, so reservations run back to back while operands are steered.
  task automatic steer_contention(int rounds);
    int lost_before;
    lost_before = n_operand_lost;
    for (int round = 0; round < rounds; round++) begin
      for (int k = 0; k < 4; k++) begin
        int l;
        l = (4 * round + k) % LINES;
        set_line(l, D_I, 0, '0, 0);
        if (k % 2 == 0) core_req(K_ATOMIC, $urandom_range(NUM_CORES - 1), l);
        else dma_req(1, 1, l);
      end
      while (req_q.size() > 2 * TRACKERS || dma_q.size() > 2 * DMA_ENTRIES) @(posedge clk);
    end
    drain("operand steers behind reservations");
    if (n_operand_lost == lost_before) fail("an operand steer never met a reservation");
  endtask

  task automatic random_mix(int count);
    for (int k = 0; k < count; k++) begin
      int l;
      int kind;
      l = $urandom_range(LINES - 1);
      kind = $urandom_range(9);
      if (kind < 3) core_req(K_READ, $urandom_range(NUM_CORES - 1), l);
      else if (kind < 6) core_req(K_ATOMIC, $urandom_range(NUM_CORES - 1), l, chance(5), chance(5));
      else dma_req(kind >= 8, chance(50), l, chance(5));
      if (chance(30)) repeat ($urandom_range(8)) @(posedge clk);
      while (req_q.size() > 2 * TRACKERS || dma_q.size() > 2 * DMA_ENTRIES) @(posedge clk);
    end
    drain("random mix");
  endtask

  // Lines of atomic and DMA requests are chosen as victims between
  // allocation and lookup, from an owner that may be dirty or from sharers.
  task automatic eviction_races(int rounds);
    p_evict = 30;
    for (int round = 0; round < rounds; round++) begin
      for (int k = 0; k < 3; k++) begin
        int l;
        int state;
        l = (3 * round + k) % LINES;
        state = $urandom_range(2);
        case (state)
          0: set_line(l, D_E, $urandom_range(NUM_CORES - 1), '0, 1);
          1: set_line(l, D_E, $urandom_range(NUM_CORES - 1), '0, 0);
          default: set_line(l, D_S, 0, 4'b0101 << $urandom_range(1), 0);
        endcase
        case ((round + k) % 3)
          0: core_req(K_ATOMIC, $urandom_range(NUM_CORES - 1), l);
          1: dma_req(0, 0, l);
          default: dma_req(1, chance(50), l);
        endcase
      end
      drain("eviction races");
    end
    p_evict = 0;
  endtask

  task automatic reset_model();
    for (int r = 0; r < MAX_REQUESTS; r++) begin
      r_kind[r]  = -1;
      r_done[r]  = 1'b1;
      r_trk[r]   = -2;
      ack_out[r] = 1'b0;
    end
    for (int l = 0; l < LINES; l++) begin
      set_line(l, D_I, 0, '0, 0);
      mem_version[l] = 0;
      latest[l] = 0;
    end
    for (int t = 0; t < TRACKERS; t++) begin
      rd_out[t] = 0;
      lb_request[t] = -1;
      steer_kind[t] = 0;
      snp_out[t] = 0;
      write_data_out[t] = 0;
      send_out[t] = 0;
      lop_out[t] = 0;
      dirty_write_data_out[t] = 0;
    end
    for (int e = 0; e < EVB_ENTRIES; e++) begin
      evb_open[e]  = 0;
      evb_shown[e] = 0;
    end
    for (int w = 0; w < WBB_LINES; w++) wbl_state[w] = W_FREE;
    for (int e = 0; e < DMA_ENTRIES; e++) dma_request[e] = -1;
    for (int s = 0; s < 3; s++) pipe_valid[s] = 0;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    void'($value$plusargs("stall=%d", p_stall));
    reset_model();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    atomic_cases();
    failure_cases();
    dma_cases();
    dma_full_set();
    same_line_mix();
    atomics_one_line();
    atomics_many_lines();
    steer_contention(40);
    eviction_races(24);
    p_evict = 5;
    random_mix(300);
    p_evict = 0;

    if (n_retry_pulses != n_retry)
      fail($sformatf("retry counter %0d, RetryAcks %0d", n_retry_pulses, n_retry));
    if (n_fill_pulses != n_fill)
      fail($sformatf("fill counter %0d, reads served %0d", n_fill_pulses, n_fill));
    if (n_atomic == 0 || n_atomic_fail == 0 || n_atomic_err == 0)
      fail("an atomic outcome was not seen");
    if (n_dma_read == 0 || n_dma_write == 0 || n_dma_err == 0) fail("a DMA outcome was not seen");
    if (n_dirty == 0 || n_dma_refused == 0 || n_both_wait == 0)
      fail("a sequence was not exercised");
    if (max_req_streak > 1) fail("REQ went first twice while the DMA port waited");
    if (operand_wait_max > 1) fail($sformatf("operand steer waited %0d cycles", operand_wait_max));
    for (int k = 0; k < 3; k++) begin
      if (n_race[k] == 0 || n_race_done[k] == 0)
        fail($sformatf("eviction race never built or finished for request kind %0d", k + 1));
    end
    if (n_race_dirty == 0) fail("eviction race with a dirty victim never built");

    $display("cycles %0d atomics %0d failed %0d read errors %0d", cycle, n_atomic, n_atomic_fail,
             n_atomic_err);
    $display("DMA reads %0d writes %0d read errors %0d refused cycles %0d", n_dma_read,
             n_dma_write, n_dma_err, n_dma_refused);
    $display("dirty snoops %0d, fills %0d, RetryAcks %0d, both waiting %0d cycles", n_dirty,
             n_fill, n_retry, n_both_wait);
    $display("evictions %0d, races atomic %0d DMA read %0d DMA write %0d", n_evict, n_race[0],
             n_race[1], n_race[2]);
    $display("races finished %0d %0d %0d, dirty victims %0d", n_race_done[0], n_race_done[1],
             n_race_done[2], n_race_dirty);
    $display(
        "operand steers behind a reservation %0d cycles, longest wait %0d, longest reservation run %0d",
        n_operand_lost, operand_wait_max, wbl_run_max);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 200000);
    $error("watchdog: simulation cycle limit");
    $finish;
  end

endmodule
