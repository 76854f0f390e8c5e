// ============================================================================
// tb_tx.sv : transaction engine against a transaction table model
// ============================================================================
`include "bhn_defs.vh"

module tb_tx #(
    parameter NUM_CORES     = 64,
    parameter RANDOM_CYCLES = 30000
);

  localparam int CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int CNT_INC_W = $clog2(NUM_CORES + 1);

  `include "tx_clock.svh"

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                           txc_valid = 1'b0;
  logic                           txc_ready;
  logic [      `BHN_REQ_OP_W-1:0] txc_op = '0;
  logic [             CORE_W-1:0] txc_src = '0;
  logic [          NUM_CORES-1:0] txc_src_hot;
  logic [         `BHN_TAG_W-1:0] txc_tag = '0;
  logic [        `BHN_ADDR_W-1:0] txc_addr = '0;
  logic                           aack_valid = 1'b0;
  logic [             CORE_W-1:0] aack_src = '0;
  logic                           rsp_txe_valid;
  logic                           rsp_txe_ready = 1'b1;
  logic [         `BHN_RSP_W-1:0] rsp_txe_flit;
  logic                           snp_abt_valid;
  logic                           snp_abt_ready = 1'b1;
  logic [         `BHN_SNP_W-1:0] snp_abt_flit;
  logic [        4*NUM_CORES-1:0] live_map;
  logic [        4*NUM_CORES-1:0] dead_map;
  logic [`BHN_TS_W*NUM_CORES-1:0] start_ts;
  logic                           abr_valid = 1'b0;
  logic [          NUM_CORES-1:0] abr_cores = '0;
  logic [        2*NUM_CORES-1:0] abr_epochs = '0;
  logic [       `BHN_CAUSE_W-1:0] abr_cause = '0;
  logic [          NUM_CORES-1:0] abr_false = '0;
  logic                           scrub_pass_end = 1'b0;
  logic                           scrub_parity = 1'b0;
  logic                           tx_held;
  logic [          CNT_INC_W-1:0] cnt_abort_conflict;
  logic [          CNT_INC_W-1:0] cnt_abort_capacity;
  logic [          CNT_INC_W-1:0] cnt_abort_other;
  logic [          CNT_INC_W-1:0] cnt_false_conflict;
  logic [                    1:0] err_valid;
  logic [                    7:0] err_code;
  logic [                   11:0] err_node;
  logic [                    3:0] err_chan;
  logic [                   95:0] err_addr;

  // Ingress registers the source in both forms
  assign txc_src_hot = NUM_CORES'(1) << txc_src;

  bhn_tx_engine #(
      .NUM_CORES(NUM_CORES),
      .SETS     (64)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .txc_valid         (txc_valid),
      .txc_ready         (txc_ready),
      .txc_op            (txc_op),
      .txc_src           (txc_src),
      .txc_src_hot       (txc_src_hot),
      .txc_tag           (txc_tag),
      .txc_addr          (txc_addr),
      .aack_valid        (aack_valid),
      .aack_src          (aack_src),
      .rsp_txe_valid     (rsp_txe_valid),
      .rsp_txe_ready     (rsp_txe_ready),
      .rsp_txe_flit      (rsp_txe_flit),
      .snp_abt_valid     (snp_abt_valid),
      .snp_abt_ready     (snp_abt_ready),
      .snp_abt_flit      (snp_abt_flit),
      .live_map          (live_map),
      .dead_map          (dead_map),
      .start_ts          (start_ts),
      .abr_valid         (abr_valid),
      .abr_cores         (abr_cores),
      .abr_epochs        (abr_epochs),
      .abr_cause         (abr_cause),
      .abr_false         (abr_false),
      .scrub_pass_end    (scrub_pass_end),
      .scrub_parity      (scrub_parity),
      .tx_held           (tx_held),
      .cnt_abort_conflict(cnt_abort_conflict),
      .cnt_abort_capacity(cnt_abort_capacity),
      .cnt_abort_other   (cnt_abort_other),
      .cnt_false_conflict(cnt_false_conflict),
      .err_valid         (err_valid),
      .err_code          (err_code),
      .err_node          (err_node),
      .err_chan          (err_chan),
      .err_addr          (err_addr)
  );

  // ==========================================================================
  // Transaction table model
  // ==========================================================================
  // Written from the transition table of the Interface Specification,
  // section 9.1, with the timing rules of the engine's interface. A request
  // and an abort request for one core in one cycle apply in that order. The
  // engine registers AbortAck, so an AbortAck acts one cycle after it is
  // presented.
  typedef enum int {
    IDLE,
    ACTIVE,
    COMMITTING,
    ABORTING,
    HELD
  } state_t;

  typedef struct {
    bit [7:0]  tag;
    bit [1:0]  status;
    bit [47:0] addr;
    longint    earliest;
    int        waited;
  } answer_t;

  typedef struct {
    bit [3:0]  code;
    bit [5:0]  node;
    bit [1:0]  chan;
    bit [47:0] addr;
    longint    at;
  } error_t;

  state_t         m_state        [NUM_CORES];
  bit      [ 1:0] m_epoch        [NUM_CORES];
  bit      [31:0] m_timestamp    [NUM_CORES];
  bit      [ 7:0] m_deferred_tag [NUM_CORES];
  bit      [47:0] m_deferred_addr[NUM_CORES];
  longint         m_commit_at    [NUM_CORES];
  bit             m_wait         [NUM_CORES];
  bit      [ 3:0] m_wait_cause   [NUM_CORES];
  bit      [ 1:0] m_wait_epoch   [NUM_CORES];
  longint         m_wait_at      [NUM_CORES];
  int             m_wait_ready   [NUM_CORES];
  bit             m_owed         [NUM_CORES];
  bit             m_aborted      [NUM_CORES] [4];
  bit             m_dirty        [NUM_CORES] [4];
  bit             m_charged      [NUM_CORES] [4];
  bit             m_parity       [NUM_CORES] [4];
  longint         m_charge_at    [NUM_CORES] [4];
  answer_t        m_answers      [NUM_CORES] [$];
  error_t         m_errors       [        2] [$];

  longint         latency_due    [        $];
  bit             ack_late_valid;
  int             ack_late_src;
  bit             txc_ready_seen;
  bit             auto_ack = 1;

  longint expected_conflict, expected_capacity, expected_other, expected_false;
  longint got_conflict, got_capacity, got_other, got_false;

  // Table rows exercised
  localparam int ROW_IDLE_BEGIN_CLEAN = 0;
  localparam int ROW_IDLE_BEGIN_DIRTY = 1;
  localparam int ROW_IDLE_COMMIT = 2;
  localparam int ROW_IDLE_ABORT = 3;
  localparam int ROW_ACTIVE_COMMIT = 4;
  localparam int ROW_ACTIVE_SLICE_ABORT = 5;
  localparam int ROW_ACTIVE_ABORT = 6;
  localparam int ROW_ACTIVE_BEGIN = 7;
  localparam int ROW_COMMIT_DONE = 8;
  localparam int ROW_COMMIT_ABORTED = 9;
  localparam int ROW_COMMIT_REQ = 10;
  localparam int ROW_ABORTING_ACK = 11;
  localparam int ROW_ABORTING_BEGIN = 12;
  localparam int ROW_ABORTING_COMMIT = 13;
  localparam int ROW_ABORTING_ABORT = 14;
  localparam int ROW_HELD_ACK = 15;
  localparam int ROW_HELD_RELEASE = 16;
  localparam int ROW_HELD_REQ = 17;
  localparam int ROW_ACK_NOT_OWED = 18;
  localparam int ROW_RACE_0 = 19;
  localparam int ROW_RACE_1 = 20;
  localparam int ROW_RACE_2 = 21;
  localparam int ROW_ABORT_NO_EFFECT = 22;
  localparam int ROW_MULTICAST = 23;
  localparam int ROW_LATENCY = 24;
  localparam int ROWS = 25;
  int row_hits[ROWS];

  task automatic model_reset();
    for (int c = 0; c < NUM_CORES; c++) begin
      m_state[c] = IDLE;
      m_epoch[c] = 0;
      m_timestamp[c] = 0;
      m_wait[c] = 0;
      m_owed[c] = 0;
      m_commit_at[c] = 0;
      m_answers[c].delete();
      for (int e = 0; e < 4; e++) begin
        m_aborted[c][e] = 0;
        m_dirty[c][e] = 0;
        m_charged[c][e] = 0;
        m_parity[c][e] = 0;
        m_charge_at[c][e] = 0;
      end
    end
    m_errors[0].delete();
    m_errors[1].delete();
  endtask

  function automatic bit model_owes(int c);
    return m_wait[c] || m_owed[c];
  endfunction

  function automatic bit live_state(state_t state);
    return (state == ACTIVE) || (state == COMMITTING);
  endfunction

  task automatic push_answer(int c, bit [7:0] tag, bit [1:0] status, bit [47:0] addr,
                             longint earliest);
    answer_t answer;
    answer.tag = tag;
    answer.status = status;
    answer.addr = addr;
    answer.earliest = earliest;
    answer.waited = 0;
    m_answers[c].push_back(answer);
  endtask

  task automatic push_error(bit [3:0] code, int node, bit [1:0] chan, bit [47:0] addr);
    error_t entry;
    entry.code = code;
    entry.node = node[5:0];
    entry.chan = chan;
    entry.addr = addr;
    entry.at   = cycle;
    m_errors[chan].push_back(entry);
  endtask

  task automatic end_epoch(int c, bit aborted);
    m_aborted[c][m_epoch[c]] = aborted;
    m_dirty[c][m_epoch[c]] = 1;
    m_charged[c][m_epoch[c]] = 0;
    m_charge_at[c][m_epoch[c]] = cycle + 4;
    m_epoch[c] = m_epoch[c] + 1;
  endtask

  // One model cycle
  task automatic model_step();
    bit     txc_taken;
    bit     any_wait_before;
    bit     decided_now     [NUM_CORES];
    bit     clean_start     [NUM_CORES];
    bit     owed_start      [NUM_CORES];
    state_t state_start     [NUM_CORES];
    int     aborted_now;
    int     false_now;

    txc_taken = txc_valid && txc_ready;
    any_wait_before = 0;
    aborted_now = 0;
    false_now = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      any_wait_before |= m_wait[c];
      clean_start[c] = !m_dirty[c][m_epoch[c]];
      owed_start[c]  = model_owes(c);
      state_start[c] = m_state[c];
      decided_now[c] = 0;
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      state_t state;
      bit [1:0] epoch_start;
      state = m_state[c];
      epoch_start = m_epoch[c];

      // AbortAck
      if (ack_late_valid && ack_late_src == c) begin
        if (m_owed[c]) begin
          m_owed[c] = 0;
          if (state == ABORTING) begin
            state = IDLE;
            row_hits[ROW_ABORTING_ACK]++;
          end else begin
            row_hits[ROW_HELD_ACK]++;
          end
        end else begin
          push_error(`BHN_ERR_UNEXP_RSP, c, 2'd1, 48'd0);
          row_hits[ROW_ACK_NOT_OWED]++;
        end
      end

      // TxBegin, Commit, core Abort
      if (txc_taken && txc_src == c) begin
        case (state)
          IDLE: begin
            if (txc_op == `BHN_OP_TX_BEGIN) begin
              m_timestamp[c] = txc_addr[31:0];
              if (clean_start[c]) begin
                state = ACTIVE;
                push_answer(c, txc_tag, `BHN_ST_OK, txc_addr, cycle);
                row_hits[ROW_IDLE_BEGIN_CLEAN]++;
              end else begin
                state = HELD;
                m_deferred_tag[c] = txc_tag;
                m_deferred_addr[c] = txc_addr;
                row_hits[ROW_IDLE_BEGIN_DIRTY]++;
              end
            end else if (txc_op == `BHN_OP_COMMIT) begin
              push_answer(c, txc_tag, `BHN_ST_FAIL, txc_addr, cycle);
              row_hits[ROW_IDLE_COMMIT]++;
            end else begin
              push_answer(c, txc_tag, `BHN_ST_OK, txc_addr, cycle);
              row_hits[ROW_IDLE_ABORT]++;
            end
          end
          ACTIVE: begin
            if (txc_op == `BHN_OP_TX_BEGIN) begin
              push_answer(c, txc_tag, `BHN_ST_ERR, txc_addr, cycle);
              push_error(`BHN_ERR_TX_STATE, c, 2'd0, txc_addr);
              row_hits[ROW_ACTIVE_BEGIN]++;
            end else if (txc_op == `BHN_OP_COMMIT) begin
              state = COMMITTING;
              m_deferred_tag[c] = txc_tag;
              m_deferred_addr[c] = txc_addr;
              m_commit_at[c] = cycle;
              row_hits[ROW_ACTIVE_COMMIT]++;
            end else begin
              state = IDLE;
              end_epoch(c, 1);
              push_answer(c, txc_tag, `BHN_ST_OK, txc_addr, cycle);
              expected_other++;
              row_hits[ROW_ACTIVE_ABORT]++;
            end
          end
          ABORTING: begin
            if (txc_op == `BHN_OP_TX_BEGIN) begin
              m_timestamp[c] = txc_addr[31:0];
              state = HELD;
              m_deferred_tag[c] = txc_tag;
              m_deferred_addr[c] = txc_addr;
              row_hits[ROW_ABORTING_BEGIN]++;
            end else if (txc_op == `BHN_OP_COMMIT) begin
              push_answer(c, txc_tag, `BHN_ST_FAIL, txc_addr, cycle);
              row_hits[ROW_ABORTING_COMMIT]++;
            end else begin
              push_answer(c, txc_tag, `BHN_ST_OK, txc_addr, cycle);
              row_hits[ROW_ABORTING_ABORT]++;
            end
          end
          default: begin
            push_answer(c, txc_tag, `BHN_ST_ERR, txc_addr, cycle);
            push_error(`BHN_ERR_TX_STATE, c, 2'd0, txc_addr);
            row_hits[(state==HELD)?ROW_HELD_REQ : ROW_COMMIT_REQ]++;
          end
        endcase
      end

      // Slice abort request
      if (abr_valid && abr_cores[c]) begin
        if (live_state(
                state_start[c]
            ) && live_state(
                state
            ) && abr_epochs[2*c+:2] == epoch_start) begin
          if (state == COMMITTING) begin
            push_answer(c, m_deferred_tag[c], `BHN_ST_FAIL, m_deferred_addr[c], cycle);
            row_hits[ROW_COMMIT_ABORTED]++;
            case (cycle - m_commit_at[c])
              0: row_hits[ROW_RACE_0]++;
              1: row_hits[ROW_RACE_1]++;
              default: row_hits[ROW_RACE_2]++;
            endcase
          end else begin
            row_hits[ROW_ACTIVE_SLICE_ABORT]++;
          end
          state = ABORTING;
          m_wait[c] = 1;
          m_wait_cause[c] = abr_cause;
          m_wait_epoch[c] = epoch_start;
          m_wait_at[c] = cycle;
          m_wait_ready[c] = 0;
          decided_now[c] = 1;
          end_epoch(c, 1);
          aborted_now++;
          if (abr_false[c]) false_now++;
        end else begin
          row_hits[ROW_ABORT_NO_EFFECT]++;
        end
      end

      // Commit end, TxBegin release
      if (state_start[c] == COMMITTING && state == COMMITTING && cycle - m_commit_at[c] == 2) begin
        state = IDLE;
        end_epoch(c, 0);
        push_answer(c, m_deferred_tag[c], `BHN_ST_OK, m_deferred_addr[c], m_commit_at[c] + 3);
        row_hits[ROW_COMMIT_DONE]++;
      end else if (state_start[c] == HELD && state == HELD && !owed_start[c] && clean_start[c]) begin
        state = ACTIVE;
        push_answer(c, m_deferred_tag[c], `BHN_ST_OK, m_deferred_addr[c], cycle);
        row_hits[ROW_HELD_RELEASE]++;
      end
      m_state[c] = state;
    end

    // Counters
    case (abr_cause)
      `BHN_CAUSE_CONFLICT: expected_conflict += aborted_now;
      `BHN_CAUSE_CAPACITY: expected_capacity += aborted_now;
      default: expected_other += aborted_now;
    endcase
    expected_false += false_now;

    // Epoch charges, then pass end
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int e = 0; e < 4; e++) begin
        if (m_dirty[c][e] && !m_charged[c][e] && m_charge_at[c][e] == cycle) begin
          m_charged[c][e] = 1;
          m_parity[c][e]  = scrub_parity;
        end
        if (scrub_pass_end && m_dirty[c][e] && m_charged[c][e] &&
            m_parity[c][e] != scrub_parity) begin
          m_dirty[c][e] = 0;
        end
      end
    end

    // With nothing waiting, an Abort flit is valid two cycles after its decision
    if (!any_wait_before) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (decided_now[c]) latency_due.push_back(cycle + 2);
      end
    end
  endtask

  // ==========================================================================
  // Checks at each clock edge
  // ==========================================================================
  bit       flit_new = 1'b1;
  bit       delivered       [NUM_CORES];
  bit [7:0] agent_ack_delay [NUM_CORES];
  bit       agent_ack_armed [NUM_CORES];

  task automatic check_outputs();
    bit any_held;
    any_held = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int e = 0; e < 4; e++) begin
        bit expected_live;
        bit expected_dead;
        expected_live = (m_state[c] == ACTIVE) && (m_epoch[c] == e);
        expected_dead = m_aborted[c][e] && !(live_state(m_state[c]) && m_epoch[c] == e);
        if (live_map[4*c+e] !== expected_live)
          fail($sformatf(
               "live_map core %0d epoch %0d is %b, model %b", c, e, live_map[4*c+e], expected_live
               ));
        if (dead_map[4*c+e] !== expected_dead)
          fail($sformatf(
               "dead_map core %0d epoch %0d is %b, model %b", c, e, dead_map[4*c+e], expected_dead
               ));
      end
      if (m_state[c] != IDLE && start_ts[32*c+:32] !== m_timestamp[c])
        fail($sformatf("start_ts core %0d is %h, model %h", c, start_ts[32*c+:32], m_timestamp[c]));
      any_held |= (m_state[c] == HELD);
    end
    if (tx_held !== any_held) fail($sformatf("tx_held %b, model %b", tx_held, any_held));
  endtask

  task automatic check_answers();
    int c;
    answer_t a;
    for (int k = 0; k < NUM_CORES; k++) begin
      if (m_answers[k].size() > 0 && cycle >= m_answers[k][0].earliest && rsp_txe_ready)
        m_answers[k][0].waited++;
      if (m_answers[k].size() > 0 && m_answers[k][0].waited > NUM_CORES + 4)
        fail($sformatf("answer to core %0d waits too long", k));
    end
    if (!(rsp_txe_valid && rsp_txe_ready)) return;
    c = rsp_txe_flit[`BHN_RSP_NODE];
    if (rsp_txe_flit[`BHN_RSP_OP] !== `BHN_RSP_COMP || rsp_txe_flit[`BHN_RSP_STATE] !== 0 ||
        rsp_txe_flit[`BHN_RSP_FWD] !== 0 || rsp_txe_flit[`BHN_RSP_DIRTY] !== 0 ||
        rsp_txe_flit[`BHN_RSP_DBID] !== 0)
      fail($sformatf("malformed Comp flit %h", rsp_txe_flit));
    if (c >= NUM_CORES || m_answers[c].size() == 0) begin
      fail($sformatf("Comp to core %0d that is owed no answer", c));
      return;
    end
    a = m_answers[c].pop_front();
    if (rsp_txe_flit[`BHN_RSP_TAG] !== a.tag || rsp_txe_flit[`BHN_RSP_STATUS] !== a.status ||
        rsp_txe_flit[`BHN_RSP_ADDR] !== '0)
      fail($sformatf(
           "Comp to core %0d tag %h status %0d addr %h, model tag %h status %0d addr %h",
           c,
           rsp_txe_flit[`BHN_RSP_TAG],
           rsp_txe_flit[`BHN_RSP_STATUS],
           rsp_txe_flit[`BHN_RSP_ADDR],
           a.tag,
           a.status,
           a.addr
           ));
    if (cycle < a.earliest) fail($sformatf("Comp to core %0d before its Commit window closed", c));
  endtask

  task automatic check_aborts();
    bit [NUM_CORES-1:0] tgt;
    bit [3:0] cause;
    bit [1:0] epoch;
    int members;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (m_wait[c] && snp_abt_ready) m_wait_ready[c]++;
      if (m_wait[c] && m_wait_ready[c] > NUM_CORES + 3)
        fail($sformatf("Abort of core %0d waits too long", c));
    end
    while (latency_due.size() > 0 && latency_due[0] < cycle) begin
      fail("latency check missed");
      void'(latency_due.pop_front());
    end
    while (latency_due.size() > 0 && latency_due[0] == cycle) begin
      void'(latency_due.pop_front());
      if (!snp_abt_valid) fail("Abort not valid two cycles after its request");
      else row_hits[ROW_LATENCY]++;
    end
    if (!snp_abt_valid) begin
      flit_new = 1;
      return;
    end
    tgt   = snp_abt_flit[`BHN_SNP_TGT];
    cause = snp_abt_flit[`BHN_SNP_CAUSE];
    epoch = snp_abt_flit[`BHN_SNP_EPOCH];
    if (snp_abt_flit[`BHN_SNP_OP] !== `BHN_SNP_ABORT || snp_abt_flit[`BHN_SNP_TAG] !== 0 ||
        snp_abt_flit[`BHN_SNP_RQ_NODE] !== 0 || snp_abt_flit[`BHN_SNP_RQ_TAG] !== 0 ||
        snp_abt_flit[`BHN_SNP_ADDR] !== 0 || tgt == 0)
      fail($sformatf("malformed Abort flit %h", snp_abt_flit));
    if (NUM_CORES < 64 && snp_abt_flit[`BHN_SNP_TGT] >> NUM_CORES != 0)
      fail("Abort names a core beyond NUM_CORES");
    // A new flit carries every waiting core of its cause and epoch decided
    // at least two cycles before
    if (flit_new) begin
      members = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (m_wait[c] && m_wait_cause[c] == cause && m_wait_epoch[c] == epoch &&
            m_wait_at[c] <= cycle - 2 && !tgt[c])
          fail($sformatf("Abort flit leaves out core %0d of its cause and epoch", c));
        members += tgt[c];
      end
      if (members > 1) row_hits[ROW_MULTICAST]++;
    end
    flit_new = snp_abt_ready;
    if (!snp_abt_ready) return;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!tgt[c]) continue;
      if (!m_wait[c] || m_wait_cause[c] != cause || m_wait_epoch[c] != epoch)
        fail($sformatf("Abort to core %0d cause %0d epoch %0d not expected", c, cause, epoch));
      delivered[c] = 1;
    end
  endtask

  // An Abort taken by egress is owed an AbortAck from the next cycle on
  task automatic deliver_aborts();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!delivered[c]) continue;
      delivered[c] = 0;
      m_wait[c] = 0;
      m_owed[c] = 1;
      agent_ack_armed[c] = 1;
      agent_ack_delay[c] = $urandom_range(1, 24);
    end
  endtask

  // An error event is reported within two cycles of its cause
  task automatic check_errors();
    error_t e;
    for (int p = 0; p < 2; p++) begin
      if (m_errors[p].size() > 0 && m_errors[p][0].at + 2 < cycle) begin
        fail($sformatf("error event on port %0d missing", p));
        void'(m_errors[p].pop_front());
      end
      if (!err_valid[p]) continue;
      if (m_errors[p].size() == 0) begin
        fail($sformatf("error event on port %0d not expected", p));
        continue;
      end
      e = m_errors[p].pop_front();
      if (err_code[4*p+:4] !== e.code || err_node[6*p+:6] !== e.node ||
          err_chan[2*p+:2] !== e.chan || err_addr[48*p+:48] !== e.addr)
        fail($sformatf(
             "error port %0d code %h node %0d chan %0d addr %h, model %h %0d %0d %h",
             p,
             err_code[4*p+:4],
             err_node[6*p+:6],
             err_chan[2*p+:2],
             err_addr[48*p+:48],
             e.code,
             e.node,
             e.chan,
             e.addr
             ));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_outputs();
      check_answers();
      check_aborts();
      check_errors();
      if (txc_valid && !txc_ready && m_answers[txc_src].size() == 0)
        fail($sformatf("txc_ready low for core %0d with no answer waiting", txc_src));
      got_conflict += cnt_abort_conflict;
      got_capacity += cnt_abort_capacity;
      got_other += cnt_abort_other;
      got_false += cnt_false_conflict;
      model_step();
      deliver_aborts();
      ack_late_valid = aack_valid;
      ack_late_src   = aack_src;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Inputs change on the falling edge. The random traffic plays cores that
  // mostly follow the rules of section 9.1 and sometimes break them.
  bit       random_on = 0;
  bit       scrub_auto = 1;
  int       scrub_gap_max = 24;
  int       backpressure = 0;
  bit [7:0] next_tag = 0;

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    txc_valid = 0;
    aack_valid = 0;
    abr_valid = 0;
    scrub_pass_end = 0;
    repeat (cycles) @(negedge clk);
    model_reset();
    latency_due.delete();
    ack_late_valid = 0;
    flit_new = 1;
    for (int c = 0; c < NUM_CORES; c++) begin
      agent_ack_armed[c] = 0;
      delivered[c] = 0;
    end
    scrub_parity = 0;
    rst_n = 1;
  endtask

  function automatic bit [4:0] random_op(int c);
    int pick;
    pick = $urandom_range(0, 99);
    case (m_state[c])
      IDLE: return (pick < 80) ? `BHN_OP_TX_BEGIN : (pick < 90) ? `BHN_OP_ABORT : `BHN_OP_COMMIT;
      ACTIVE: return (pick < 55) ? `BHN_OP_COMMIT : (pick < 90) ? `BHN_OP_ABORT : `BHN_OP_TX_BEGIN;
      ABORTING:
      return (pick < 70) ? `BHN_OP_TX_BEGIN : (pick < 85) ? `BHN_OP_ABORT : `BHN_OP_COMMIT;
      default: return (pick < 34) ? `BHN_OP_TX_BEGIN : (pick < 67) ? `BHN_OP_ABORT : `BHN_OP_COMMIT;
    endcase
  endfunction

  // Request channel, held until taken
  always @(negedge clk) begin
    if (random_on && rst_n) begin
      if (!txc_valid || txc_ready_seen) begin
        txc_valid = ($urandom_range(0, 99) < 40);
        txc_src = $urandom_range(0, NUM_CORES - 1);
        txc_op = random_op(txc_src);
        txc_tag = next_tag++;
        txc_addr = {$urandom(), $urandom()};
        if (txc_op == `BHN_OP_ABORT) txc_addr[47:4] = 0;
        if (txc_op == `BHN_OP_COMMIT && $urandom_range(0, 3) != 0) txc_addr = 0;
      end
    end
  end

  always @(posedge clk) txc_ready_seen <= txc_ready;

  // Agents and side inputs
  int scrub_count = 0;
  int scrub_next = 8;
  always @(negedge clk) begin
    if (rst_n) begin
      // AbortAck is driven here only while the agents or random traffic run.
      if (auto_ack || random_on) aack_valid = 0;
      for (int k = 0; k < NUM_CORES; k++) begin
        int c;
        c = (k + cycle) % NUM_CORES;
        if (agent_ack_armed[c] && agent_ack_delay[c] != 0) agent_ack_delay[c]--;
      end
      if (auto_ack) begin
        for (int k = 0; k < NUM_CORES; k++) begin
          int c;
          c = (k + cycle) % NUM_CORES;
          if (agent_ack_armed[c] && agent_ack_delay[c] == 0) begin
            agent_ack_armed[c] = 0;
            aack_valid = 1;
            aack_src = c;
            break;
          end
        end
      end
      if (random_on) begin
        if (!aack_valid && $urandom_range(0, 199) == 0) begin
          int c;
          c = $urandom_range(0, NUM_CORES - 1);
          if (!m_owed[c] && !agent_ack_armed[c]) begin
            aack_valid = 1;
            aack_src   = c;
          end
        end

        // Abort requests
        abr_valid = ($urandom_range(0, 99) < 12);
        abr_cores = '0;
        abr_false = '0;
        for (int n = $urandom_range(1, 3); n > 0; n--) begin
          int c;
          c = $urandom_range(0, NUM_CORES - 1);
          abr_cores[c] = 1;
          abr_false[c] = $urandom_range(0, 3) == 0;
        end
        if ($urandom_range(0, 9) == 0) abr_cores = abr_cores | {$urandom(), $urandom()};
        for (int c = 0; c < NUM_CORES; c++)
        abr_epochs[2*c+:2] = ($urandom_range(0, 9) < 8) ? m_epoch[c] : $urandom_range(0, 3);
        abr_cause = $urandom_range(1, 4);

        // Backpressure phases
        rsp_txe_ready = (backpressure == 0) || ($urandom_range(0, 99) >= backpressure);
        snp_abt_ready = (backpressure == 0) || ($urandom_range(0, 99) >= backpressure);
      end

      // Scrub passes
      if (scrub_pass_end) scrub_parity = !scrub_parity;
      scrub_pass_end = 0;
      if (scrub_auto) begin
        scrub_count++;
        if (scrub_count >= scrub_next) begin
          scrub_pass_end = 1;
          scrub_count = 0;
          scrub_next = $urandom_range(2, scrub_gap_max);
        end
      end
    end
  end

  // ==========================================================================
  // Directed steps
  // ==========================================================================
  task automatic send(int c, bit [4:0] op, bit [47:0] addr = 48'h0);
    @(negedge clk);
    txc_valid = 1;
    txc_src = c;
    txc_op = op;
    txc_tag = next_tag++;
    txc_addr = addr;
    @(posedge clk);
    while (!txc_ready) @(posedge clk);
    @(negedge clk);
    txc_valid = 0;
  endtask

  task automatic abort_request(int c, bit [1:0] epoch, bit [3:0] cause, bit is_false = 0);
    @(negedge clk);
    abr_valid = 1;
    abr_cores = '0;
    abr_cores[c] = 1;
    abr_epochs = '0;
    abr_epochs[2*c+:2] = epoch;
    abr_cause = cause;
    abr_false = '0;
    abr_false[c] = is_false;
    @(negedge clk);
    abr_valid = 0;
  endtask

  task automatic ack(int c);
    @(negedge clk);
    aack_valid = 1;
    aack_src = c;
    agent_ack_armed[c] = 0;
    @(negedge clk);
    aack_valid = 0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Every table row
  task automatic table_rows(int c);
    auto_ack = 0;
    send(c, `BHN_OP_COMMIT);
    send(c, `BHN_OP_ABORT, 48'h5);
    send(c, `BHN_OP_TX_BEGIN, 48'h1234_0000_0100);
    idle(2);
    send(c, `BHN_OP_TX_BEGIN, 48'h0000_0000_0200);
    send(c, `BHN_OP_COMMIT);
    send(c, `BHN_OP_TX_BEGIN);
    idle(6);
    send(c, `BHN_OP_TX_BEGIN, 48'h0000_0000_0300);
    idle(2);
    send(c, `BHN_OP_ABORT, 48'h5);
    send(c, `BHN_OP_TX_BEGIN, 48'h0000_0000_0400);
    idle(2);
    abort_request(c, m_epoch[c], `BHN_CAUSE_CONFLICT);
    idle(4);
    send(c, `BHN_OP_COMMIT);
    send(c, `BHN_OP_ABORT, 48'h6);
    send(c, `BHN_OP_TX_BEGIN, 48'h0000_0000_0500);
    idle(2);
    send(c, `BHN_OP_COMMIT);
    ack(c);
    idle(80);
    ack(c);
    auto_ack = 1;
  endtask

  task automatic wait_state(int c, state_t state, int limit);
    for (int k = 0; k < limit && m_state[c] != state; k++) idle(1);
    if (m_state[c] != state)
      fail($sformatf("core %0d never reached state %s, in %s", c, state.name(), m_state[c].name()));
  endtask

  // Commit raced by abort
  task automatic commit_race(int c, int k);
    bit [1:0] epoch;
    send(c, `BHN_OP_TX_BEGIN, 48'h10 + k);
    wait_state(c, ACTIVE, 200);
    idle(1);
    epoch = m_epoch[c];
    @(negedge clk);
    txc_valid = 1;
    txc_src = c;
    txc_op = `BHN_OP_COMMIT;
    txc_tag = next_tag++;
    txc_addr = 0;
    if (k == 0) begin
      abr_valid = 1;
      abr_cores = '0;
      abr_cores[c] = 1;
      abr_epochs = '0;
      abr_epochs[2*c+:2] = epoch;
      abr_cause = `BHN_CAUSE_CONFLICT;
      abr_false = '0;
    end
    @(negedge clk);
    txc_valid = 0;
    abr_valid = 0;
    if (k > 0) begin
      repeat (k - 1) @(negedge clk);
      abort_request(c, epoch, `BHN_CAUSE_CONFLICT);
    end
    idle(40);
  endtask

  // Repeated and stale aborts
  task automatic repeated_aborts(int c);
    bit [1:0] epoch;
    send(c, `BHN_OP_TX_BEGIN, 48'h77);
    wait_state(c, ACTIVE, 200);
    idle(1);
    epoch = m_epoch[c];
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      abr_valid = 1;
      abr_cores = '0;
      abr_cores[c] = 1;
      abr_epochs = '0;
      abr_epochs[2*c+:2] = epoch;
      abr_cause = (k % 2) ? `BHN_CAUSE_CAPACITY : `BHN_CAUSE_CONFLICT;
    end
    @(negedge clk);
    abr_valid = 0;
    idle(40);
  endtask

  // Multicast of several cores
  task automatic multicast();
    bit [NUM_CORES-1:0] cores;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (m_state[c] == IDLE) send(c, `BHN_OP_TX_BEGIN, c);
    end
    idle(8);
    cores = '0;
    for (int c = 0; c < NUM_CORES; c++) cores[c] = (m_state[c] == ACTIVE);
    @(negedge clk);
    abr_valid = 1;
    abr_cores = cores & {(NUM_CORES / 2) {2'b01}};
    for (int c = 0; c < NUM_CORES; c++) abr_epochs[2*c+:2] = m_epoch[c];
    abr_cause = `BHN_CAUSE_CONFLICT;
    abr_false = {NUM_CORES{1'b1}};
    @(negedge clk);
    abr_cores = cores & {(NUM_CORES / 2) {2'b10}};
    abr_cause = `BHN_CAUSE_DMA;
    abr_false = '0;
    @(negedge clk);
    abr_valid = 0;
    idle(60);
  endtask

  // TxBegin held for both causes
  task automatic held_begin(int c);
    wait_state(c, IDLE, 200);
    send(c, `BHN_OP_TX_BEGIN, 48'h900);
    wait_state(c, ACTIVE, 200);
    idle(1);
    auto_ack   = 0;
    scrub_auto = 0;
    abort_request(c, m_epoch[c], `BHN_CAUSE_CAPACITY);
    idle(3);
    agent_ack_armed[c] = 0;
    send(c, `BHN_OP_TX_BEGIN, 48'h901);
    idle(10);
    if (m_state[c] != HELD) fail("TxBegin after a slice abort not held");
    ack(c);
    auto_ack = 1;
    idle(6);
    // Four short transactions come back to an epoch that is still dirty.
    scrub_auto = 1;
    idle(120);
    scrub_auto = 0;
    for (int k = 0; k < 4; k++) begin
      wait_state(c, ACTIVE, 20);
      send(c, `BHN_OP_ABORT, 48'h5);
      send(c, `BHN_OP_TX_BEGIN, 48'h910 + k);
      idle(2);
    end
    idle(20);
    if (m_state[c] != HELD) fail("TxBegin on a dirty epoch not held");
    scrub_auto = 1;
    idle(120);
    if (m_state[c] != ACTIVE) fail("held TxBegin not released after two passes");
  endtask

  // Early AbortAck not owed
  task automatic early_ack(int c);
    wait_state(c, IDLE, 200);
    send(c, `BHN_OP_TX_BEGIN, 48'h444);
    wait_state(c, ACTIVE, 200);
    idle(1);
    auto_ack = 0;
    @(negedge clk);
    snp_abt_ready = 0;
    abort_request(c, m_epoch[c], `BHN_CAUSE_ATOMIC);
    ack(c);
    idle(3);
    ack(c);
    if (m_state[c] != ABORTING) fail("AbortAck accepted before its Abort left");
    @(negedge clk);
    snp_abt_ready = 1;
    idle(3);
    ack(c);
    idle(2);
    if (m_state[c] != IDLE) fail("AbortAck not accepted after its Abort left");
    auto_ack = 1;
  endtask

  // Answers behind stalled egress
  task automatic rsp_backpressure();
    @(negedge clk);
    rsp_txe_ready = 0;
    for (int c = 0; c < NUM_CORES; c++) send(c, `BHN_OP_ABORT, 48'h5);
    @(negedge clk);
    txc_valid = 1;
    txc_src = 0;
    txc_op = `BHN_OP_COMMIT;
    txc_tag = next_tag++;
    txc_addr = 0;
    for (int k = 0; k < 20; k++) begin
      @(posedge clk);
      if (txc_ready) break;
    end
    @(negedge clk);
    txc_valid = 0;
    rsp_txe_ready = 1;
    idle(NUM_CORES + 20);
  endtask

  task automatic drain();
    random_on = 0;
    @(negedge clk);
    txc_valid = 0;
    abr_valid = 0;
    rsp_txe_ready = 1;
    snp_abt_ready = 1;
    for (int k = 0; k < 400; k++) begin
      @(negedge clk);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (agent_ack_armed[c] && agent_ack_delay[c] == 0) begin
          agent_ack_armed[c] = 0;
          aack_valid = 1;
          aack_src = c;
          break;
        end
      end
    end
    idle(10);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (m_answers[c].size() != 0)
        fail($sformatf("core %0d still owed %0d answers", c, m_answers[c].size()));
      if (m_wait[c]) fail($sformatf("core %0d still owed an Abort", c));
    end
    if (m_errors[0].size() + m_errors[1].size() != 0) fail("error events missing");
    if (got_conflict != expected_conflict || got_capacity != expected_capacity ||
        got_other != expected_other || got_false != expected_false)
      fail($sformatf(
           "counters %0d %0d %0d %0d, model %0d %0d %0d %0d",
           got_conflict,
           got_capacity,
           got_other,
           got_false,
           expected_conflict,
           expected_capacity,
           expected_other,
           expected_false
           ));
  endtask

  task automatic clear_counts();
    expected_conflict = 0;
    expected_capacity = 0;
    expected_other = 0;
    expected_false = 0;
    got_conflict = 0;
    got_capacity = 0;
    got_other = 0;
    got_false = 0;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    clear_counts();
    model_reset();
    do_reset(4);
    idle(4);

    table_rows(0);
    table_rows(NUM_CORES - 1);
    for (int k = 0; k < 4; k++) commit_race(1, k);
    repeated_aborts(2);
    multicast();
    held_begin(NUM_CORES / 2);
    early_ack(NUM_CORES - 1);
    drain();
    rsp_backpressure();
    drain();

    // Random traffic phases
    random_on = 1;
    idle(RANDOM_CYCLES / 3);
    backpressure = 40;
    idle(RANDOM_CYCLES / 6);
    // Slow passes hold many TxBegins
    backpressure  = 0;
    scrub_gap_max = 400;
    idle(RANDOM_CYCLES / 6);
    scrub_gap_max = 24;
    do_reset(3);
    clear_counts();
    random_on = 1;
    @(negedge clk);
    idle(RANDOM_CYCLES / 3);
    drain();

    for (int r = 0; r < ROWS; r++) begin
      if (row_hits[r] == 0) fail($sformatf("table row %0d never exercised", r));
    end
    $display("rows exercised: %p", row_hits);
    if (errors == 0) $display("PASS tb_tx NUM_CORES=%0d", NUM_CORES);
    else $error("FAIL tb_tx NUM_CORES=%0d: %0d errors", NUM_CORES, errors);
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $error("FAIL tb_tx: watchdog");
    $finish;
  end

endmodule
