// ============================================================================
// bhn_tests_txd.svh : directed transactional tests
// ============================================================================

// Register reads keep only the fields a check needs
/* verilator lint_off UNUSEDSIGNAL */

// ============================================================================
// Port records
// ============================================================================
// Flits of the transactional flows are recorded at the slice ports, so each
// test checks arrival order, answers and Abort fields without the models.
typedef struct {
  longint      t;
  int          op;
  int          node;
  int          tag;
  logic [47:0] addr;
  logic [1:0]  status;
  logic [1:0]  state;
  logic [3:0]  cause;
  logic [1:0]  epoch;
  logic [63:0] tgt;
} txd_ev_t;

bit      txd_mon_on;
txd_ev_t txd_req_in [$];
txd_ev_t txd_rsp_in [$];
txd_ev_t txd_rsp_out[$];
txd_ev_t txd_snp_out[$];
txd_ev_t txd_dat_out[$];

always @(posedge clk) begin
  if (rst_n && txd_mon_on) begin
    txd_ev_t flit;
    if (s_req_valid) begin
      flit       = '{default: 0};
      flit.t     = cycle;
      flit.op    = int'(s_req_flit[`BHN_REQ_OP]);
      flit.node  = int'(s_req_flit[`BHN_REQ_SRC]);
      flit.tag   = int'(s_req_flit[`BHN_REQ_TAG]);
      flit.addr  = s_req_flit[`BHN_REQ_ADDR];
      flit.cause = flit.addr[3:0];
      txd_req_in.push_back(flit);
    end
    if (s_rsp_valid) begin
      flit      = '{default: 0};
      flit.t    = cycle;
      flit.op   = int'(s_rsp_flit[`BHN_RSP_OP]);
      flit.node = int'(s_rsp_flit[`BHN_RSP_NODE]);
      flit.tag  = int'(s_rsp_flit[`BHN_RSP_TAG]);
      flit.addr = s_rsp_flit[`BHN_RSP_ADDR];
      txd_rsp_in.push_back(flit);
    end
    if (m_rsp_valid) begin
      flit        = '{default: 0};
      flit.t      = cycle;
      flit.op     = int'(m_rsp_flit[`BHN_RSP_OP]);
      flit.node   = int'(m_rsp_flit[`BHN_RSP_NODE]);
      flit.tag    = int'(m_rsp_flit[`BHN_RSP_TAG]);
      flit.addr   = m_rsp_flit[`BHN_RSP_ADDR];
      flit.status = m_rsp_flit[`BHN_RSP_STATUS];
      flit.state  = m_rsp_flit[`BHN_RSP_STATE];
      txd_rsp_out.push_back(flit);
    end
    if (m_snp_valid) begin
      flit       = '{default: 0};
      flit.t     = cycle;
      flit.op    = int'(m_snp_flit[`BHN_SNP_OP]);
      flit.tag   = int'(m_snp_flit[`BHN_SNP_TAG]);
      flit.addr  = m_snp_flit[`BHN_SNP_ADDR];
      flit.cause = m_snp_flit[`BHN_SNP_CAUSE];
      flit.epoch = m_snp_flit[`BHN_SNP_EPOCH];
      flit.tgt   = m_snp_flit[`BHN_SNP_TGT];
      txd_snp_out.push_back(flit);
    end
    if (m_dat_valid && !m_dat_flit[`BHN_DAT_BEAT]) begin
      flit        = '{default: 0};
      flit.t      = cycle;
      flit.op     = int'(m_dat_flit[`BHN_DAT_OP]);
      flit.node   = int'(m_dat_flit[`BHN_DAT_NODE]);
      flit.tag    = int'(m_dat_flit[`BHN_DAT_TAG]);
      flit.status = m_dat_flit[`BHN_DAT_STATUS];
      flit.state  = m_dat_flit[`BHN_DAT_STATE];
      txd_dat_out.push_back(flit);
    end
  end
end

function automatic void txd_clear();
  txd_req_in.delete();
  txd_rsp_in.delete();
  txd_rsp_out.delete();
  txd_snp_out.delete();
  txd_dat_out.delete();
  txd_mon_on = 1'b1;
endfunction

// Port record of the flits of one core or line, for +TXD_DUMP runs
function automatic void txd_dump(string what);
  if (!$test$plusargs("TXD_DUMP")) return;
  $display("TXD_DUMP %s", what);
  foreach (txd_req_in[i])
    $display(
        "  @%0d REQ  in  core %0d op %0h tag %0d addr %h",
        txd_req_in[i].t,
        txd_req_in[i].node,
        txd_req_in[i].op,
        txd_req_in[i].tag,
        txd_req_in[i].addr
    );
  foreach (txd_rsp_in[i])
    $display(
        "  @%0d RSP  in  core %0d op %0h tag %0d addr %h",
        txd_rsp_in[i].t,
        txd_rsp_in[i].node,
        txd_rsp_in[i].op,
        txd_rsp_in[i].tag,
        txd_rsp_in[i].addr
    );
  foreach (txd_rsp_out[i])
    $display(
        "  @%0d RSP  out core %0d op %0h tag %0d status %0d state %0d addr %h",
        txd_rsp_out[i].t,
        txd_rsp_out[i].node,
        txd_rsp_out[i].op,
        txd_rsp_out[i].tag,
        txd_rsp_out[i].status,
        txd_rsp_out[i].state,
        txd_rsp_out[i].addr
    );
  foreach (txd_snp_out[i])
    $display(
        "  @%0d SNP  out tgt %h op %0h tag %0d addr %h cause %0d epoch %0d",
        txd_snp_out[i].t,
        txd_snp_out[i].tgt,
        txd_snp_out[i].op,
        txd_snp_out[i].tag,
        txd_snp_out[i].addr,
        txd_snp_out[i].cause,
        txd_snp_out[i].epoch
    );
  foreach (txd_dat_out[i])
    $display(
        "  @%0d DAT  out core %0d op %0h tag %0d status %0d state %0d",
        txd_dat_out[i].t,
        txd_dat_out[i].node,
        txd_dat_out[i].op,
        txd_dat_out[i].tag,
        txd_dat_out[i].status,
        txd_dat_out[i].state
    );
endfunction

// Quiet with transactions still live, which means every model settled and
// every dirty line sent home written to memory
function automatic bit txd_settled();
  if (!env.mesh.idle() || !env.mem.idle()) return 1'b0;
  if (env.mem.landed < env.mesh.home_lines) return 1'b0;
  foreach (env.cores[i]) if (!env.cores[i].settled()) return 1'b0;
  return 1'b1;
endfunction

task automatic txd_quiet(int limit = 100000);
  longint from;
  int     quiet;
  from  = cycle;
  quiet = 0;
  while (quiet < IDLE_QUIET) begin
    @(posedge clk);
    if (txd_settled()) quiet++;
    else quiet = 0;
    if (wd_fired || (env.sb.errors > env.sb.max_errors)) break;
    if (cycle - from > longint'(limit)) begin
      env.sb.error($sformatf("not settled after %0d cycles\n%s", limit, env.pending_text()));
      break;
    end
  end
endtask

function automatic bit txd_no_line(int opcode);
  return (opcode == int'(`BHN_OP_TX_BEGIN)) || (opcode == int'(`BHN_OP_COMMIT)) ||
      (opcode == int'(`BHN_OP_ABORT)) || (opcode == int'(`BHN_OP_CREDIT_RET));
endfunction

// First REQ of a core with this opcode (and line, for requests that name one)
function automatic int txd_find_req(int core, logic [4:0] opcode, line_t line, int nth = 0);
  int n;
  n = 0;
  foreach (txd_req_in[i]) begin
    if ((txd_req_in[i].node == core) && (txd_req_in[i].op == int'(opcode)) &&
        (txd_no_line(int'(opcode)) || (txd_req_in[i].addr[47:6] == line))) begin
      if (n == nth) return i;
      n++;
    end
  end
  return -1;
endfunction

function automatic longint txd_req_time(int core, logic [4:0] opcode, line_t line, int nth = 0);
  int i;
  i = txd_find_req(core, opcode, line, nth);
  return (i < 0) ? -1 : txd_req_in[i].t;
endfunction

// Status of the Comp that answers a recorded REQ, or -1 when none came
function automatic int txd_answer(int req_index, output longint answered);
  answered = -1;
  if (req_index < 0) return -1;
  foreach (txd_rsp_out[i]) begin
    if ((txd_rsp_out[i].t > txd_req_in[req_index].t) &&
        (txd_rsp_out[i].node == txd_req_in[req_index].node) &&
        (txd_rsp_out[i].tag == txd_req_in[req_index].tag) &&
        (txd_rsp_out[i].op == int'(`BHN_RSP_COMP))) begin
      answered = txd_rsp_out[i].t;
      return int'(txd_rsp_out[i].status);
    end
  end
  return -1;
endfunction

function automatic int txd_comp_status(int core, logic [4:0] opcode, line_t line, int nth = 0);
  longint answered;
  return txd_answer(txd_find_req(core, opcode, line, nth), answered);
endfunction

// Abort flits that name a core
function automatic int txd_aborts_to(int core, output txd_ev_t first);
  int n;
  n     = 0;
  first = '{default: 0};
  foreach (txd_snp_out[i]) begin
    if ((txd_snp_out[i].op == int'(`BHN_SNP_ABORT)) && txd_snp_out[i].tgt[core]) begin
      if (n == 0) first = txd_snp_out[i];
      n++;
    end
  end
  return n;
endfunction

function automatic int txd_abort_count();
  int n;
  n = 0;
  foreach (txd_snp_out[i]) if (txd_snp_out[i].op == int'(`BHN_SNP_ABORT)) n++;
  return n;
endfunction

// Snoops of one line to a core. Home tags of 128 and up are back-invalidations.
function automatic int txd_snoops_to(int core, line_t line, int opcode, bit evict_only = 1'b0);
  int n;
  n = 0;
  foreach (txd_snp_out[i]) begin
    if ((txd_snp_out[i].op == opcode) && txd_snp_out[i].tgt[core] &&
        (txd_snp_out[i].addr[47:6] == line) && (!evict_only || (txd_snp_out[i].tag >= 128)))
      n++;
  end
  return n;
endfunction

// A snoop of the line reached the core before a given cycle
function automatic bit txd_snooped_before(int core, line_t line, longint cutoff);
  foreach (txd_snp_out[i]) begin
    if ((txd_snp_out[i].op != int'(`BHN_SNP_ABORT)) && txd_snp_out[i].tgt[core] &&
        (txd_snp_out[i].addr[47:6] == line) && (txd_snp_out[i].t < cutoff))
      return 1'b1;
  end
  return 1'b0;
endfunction

function automatic int txd_any_snoops_to(int core, line_t line);
  return txd_snoops_to(core, line, int'(`BHN_SNP_INV)) +
      txd_snoops_to(core, line, int'(`BHN_SNP_FWD_SHARED)) +
      txd_snoops_to(core, line, int'(`BHN_SNP_FWD_UNIQUE));
endfunction

function automatic longint txd_rsp_time(int core, logic [3:0] opcode);
  foreach (txd_rsp_in[i])
    if ((txd_rsp_in[i].node == core) && (txd_rsp_in[i].op == int'(opcode))) return txd_rsp_in[i].t;
  return -1;
endfunction

// CompData sent by the slice itself to a core
function automatic int txd_slice_data_to(int core);
  int n;
  n = 0;
  foreach (txd_dat_out[i])
    if ((txd_dat_out[i].op == int'(`BHN_DAT_COMP_DATA)) && (txd_dat_out[i].node == core)) n++;
  return n;
endfunction

// RetryAck for a request that needs no tracker
function automatic int txd_bad_retries();
  int n;
  n = 0;
  foreach (txd_rsp_out[i]) begin
    if (txd_rsp_out[i].op != int'(`BHN_RSP_RETRY_ACK)) continue;
    for (int k = txd_req_in.size() - 1; k >= 0; k--) begin
      if ((txd_req_in[k].t < txd_rsp_out[i].t) && (txd_req_in[k].node == txd_rsp_out[i].node) &&
          (txd_req_in[k].tag == txd_rsp_out[i].tag)) begin
        if (txd_no_line(txd_req_in[k].op) || (txd_req_in[k].op == int'(`BHN_OP_EVICT))) begin
          n++;
          env.sb.error($sformatf(
                       "RetryAck at %0d to core %0d for opcode %0h, which needs no tracker",
                       txd_rsp_out[i].t,
                       txd_rsp_out[i].node,
                       txd_req_in[k].op
                       ));
        end
        break;
      end
    end
  end
  return n;
endfunction

// ============================================================================
// Reference rules
// ============================================================================
// Older-wins order takes the lower timestamp modulo 2^32, then the lower core
function automatic bit txd_older(int core_a, logic [31:0] ts_a, int core_b, logic [31:0] ts_b);
  int signed diff;
  diff = int'(ts_b - ts_a);
  if (ts_a == ts_b) return core_a < core_b;
  return diff > 0;
endfunction

// ============================================================================
// Counters
// ============================================================================
localparam int TXD_CNT_CONFLICT = 0;
localparam int TXD_CNT_CAPACITY = 1;
localparam int TXD_CNT_OTHER    = 2;
localparam int TXD_CNT_FALSE    = 3;
localparam int TXD_CNT_OVERFLOW = 4;

int txd_cnt_base [5];
int txd_cnt_delta[5];

task automatic txd_cnt_mark();
  logic [31:0] data;
  for (int i = 0; i < 5; i++) begin
    apb_read(12'h050 + 12'(4 * i), data);
    txd_cnt_base[i] = int'(data);
  end
endtask

task automatic txd_cnt_read();
  logic [31:0] data;
  for (int i = 0; i < 5; i++) begin
    apb_read(12'h050 + 12'(4 * i), data);
    txd_cnt_delta[i] = int'(data) - txd_cnt_base[i];
  end
endtask

task automatic txd_expect_cnt(int index, int low, int high, string what);
  string names[5] = '{
      "CNT_ABORT_CONFLICT",
      "CNT_ABORT_CAPACITY",
      "CNT_ABORT_OTHER",
      "CNT_FALSE_CONFLICT",
      "CNT_OVERFLOW"
  };
  if ((txd_cnt_delta[index] < low) || (txd_cnt_delta[index] > high)) begin
    if (low == high)
      env.sb.error($sformatf(
                   "%s: %s rose by %0d, expected %0d", what, names[index], txd_cnt_delta[index], low
                   ));
    else
      env.sb.error($sformatf(
                   "%s: %s rose by %0d, expected %0d to %0d",
                   what,
                   names[index],
                   txd_cnt_delta[index],
                   low,
                   high
                   ));
  end
endtask

// ============================================================================
// Common checks
// ============================================================================
function automatic int txd_epoch(int core);
  bhn_tx_rec record;
  record = env.cores[core].tx_last();
  return (record == null) ? -1 : record.epoch;
endfunction

// Exactly one Abort to the core, with this cause and the epoch of its
// current transaction
task automatic txd_expect_abort(int core, logic [3:0] cause, int epoch, string what);
  txd_ev_t first;
  int      n;
  n = txd_aborts_to(core, first);
  if (n != 1) begin
    env.sb.error($sformatf("%s: %0d Abort flits to core %0d, expected 1", what, n, core));
    return;
  end
  if (first.cause != cause)
    env.sb.error($sformatf(
                 "%s: Abort to core %0d cause %0d, expected %0d", what, core, first.cause, cause));
  if ((epoch >= 0) && (first.epoch != 2'(epoch)))
    env.sb.error($sformatf(
                 "%s: Abort to core %0d epoch %0d, expected %0d", what, core, first.epoch, epoch));
  if ((first.addr != 0) || (first.tag != 0))
    env.sb.error($sformatf(
                 "%s: Abort carries addr %h tag %0d, expected zero", what, first.addr, first.tag));
endtask

task automatic txd_expect_no_abort(int core, string what);
  txd_ev_t first;
  int      n;
  n = txd_aborts_to(core, first);
  if (n != 0)
    env.sb.error($sformatf(
                 "%s: core %0d got an Abort at %0d (cause %0d epoch %0d), expected none",
                 what,
                 core,
                 first.t,
                 first.cause,
                 first.epoch
                 ));
endtask

task automatic txd_expect_status(int core, logic [4:0] opcode, line_t line, logic [1:0] status,
                                 string what);
  int answer;
  answer = txd_comp_status(core, opcode, line);
  if (answer != int'(status))
    env.sb.error($sformatf(
                 "%s: %s of core %0d answered status %0d, expected %0d",
                 what,
                 txd_op_name(opcode),
                 core,
                 answer,
                 status
                 ));
endtask

function automatic string txd_op_name(logic [4:0] opcode);
  case (opcode)
    `BHN_OP_TX_READ_SH:   return "TxReadShared";
    `BHN_OP_TX_READ_UN:   return "TxReadUnique";
    `BHN_OP_TX_REG_READ:  return "TxRegRead";
    `BHN_OP_TX_REG_WRITE: return "TxRegWrite";
    `BHN_OP_TX_BEGIN:     return "TxBegin";
    `BHN_OP_COMMIT:       return "Commit";
    `BHN_OP_ABORT:        return "Abort";
    default:              return op_name(opcode);
  endcase
endfunction

// The newest transaction of a core ended by its own Abort
task automatic txd_expect_self(int core, logic [3:0] cause, string what);
  bhn_tx_rec record;
  record = env.cores[core].tx_last();
  if (record == null) env.sb.error($sformatf("%s: core %0d ran no transaction", what, core));
  else if ((record.outcome != TXO_SELF) || (record.cause != cause))
    env.sb.error($sformatf(
                 "%s: core %0d outcome %s cause %0d, expected a self-abort cause %0d",
                 what,
                 core,
                 record.outcome.name(),
                 record.cause,
                 cause
                 ));
endtask

// Outcome of the newest transaction of a core
task automatic txd_expect_outcome(int core, bit committed, logic [3:0] cause, string what);
  if (committed) expect_tx_committed(core, what);
  else expect_tx_aborted(core, cause, what);
endtask

task automatic txd_start(bit older_wins = 1'b0);
  start();
  tx_set_policy(older_wins);
  txd_clear();
endtask

// Two cores of distinct 4-core groups, so coarse vectors keep them apart
function automatic int txd_core(int n);
  return (4 * n + n / (NUM_CORES / 4)) % NUM_CORES;
endfunction

// ============================================================================
// Conflict between two transactions (policy tests)
// ============================================================================
// The holder registers its access first, and the requester then accesses
// the same line
typedef enum int {
  TXD_RD,
  TXD_WR
} txd_acc_e;

task automatic txd_access(int core, txd_acc_e kind, bit tx, line_t line);
  if (tx) begin
    if (kind == TXD_WR) tx_store(core, line);
    else tx_load(core, line);
  end else begin
    op(core, (kind == TXD_WR) ? OP_STORE : OP_LOAD, line);
  end
endtask

task automatic txd_pair_case(int holder, txd_acc_e hold_kind, logic [31:0] holder_ts,
                             int requester, txd_acc_e req_kind, bit req_tx,
                             logic [31:0] requester_ts, bit older_wins, line_t line, string what);
  bit conflict;
  bit req_wins;
  int holder_epoch;
  int requester_epoch;
  txd_clear();
  txd_cnt_mark();

  tx_begin(holder, holder_ts);
  txd_access(holder, hold_kind, 1'b1, line);
  tx_wait(holder);
  holder_epoch = txd_epoch(holder);
  if (req_tx) begin
    tx_begin(requester, requester_ts);
    tx_wait(requester);
  end
  requester_epoch = req_tx ? txd_epoch(requester) : -1;

  txd_access(requester, req_kind, req_tx, line);
  tx_wait(requester);
  wait_cycles(40);
  tx_commit(holder);
  if (req_tx) tx_commit(requester);
  tx_wait(holder);
  tx_wait(requester);
  txd_quiet();
  txd_cnt_read();

  conflict = (hold_kind == TXD_WR) || (req_kind == TXD_WR);
  req_wins = !req_tx || !older_wins || txd_older(requester, requester_ts, holder, holder_ts);
  if (!conflict) begin
    txd_expect_no_abort(holder, what);
    txd_expect_outcome(holder, 1'b1, 0, what);
    if (req_tx) begin
      txd_expect_no_abort(requester, what);
      txd_expect_outcome(requester, 1'b1, 0, what);
    end
    txd_expect_cnt(TXD_CNT_CONFLICT, 0, 0, what);
  end else if (req_wins) begin
    txd_expect_abort(holder, `BHN_CAUSE_CONFLICT, holder_epoch, what);
    txd_expect_outcome(holder, 1'b0, `BHN_CAUSE_CONFLICT, what);
    if (req_tx) begin
      txd_expect_no_abort(requester, what);
      txd_expect_outcome(requester, 1'b1, 0, what);
    end
    // a losing speculative writer leaves without a snoop
    if ((hold_kind == TXD_WR) && (txd_any_snoops_to(holder, line) != 0))
      env.sb.error($sformatf("%s: the losing speculative writer %0d was snooped", what, holder));
    txd_expect_cnt(TXD_CNT_CONFLICT, 1, 1, what);
  end else begin
    txd_expect_abort(requester, `BHN_CAUSE_CONFLICT, requester_epoch, what);
    txd_expect_outcome(requester, 1'b0, `BHN_CAUSE_CONFLICT, what);
    txd_expect_status(requester, (req_kind == TXD_WR) ? `BHN_OP_TX_READ_UN : `BHN_OP_TX_READ_SH,
                      line, `BHN_ST_FAIL, what);
    txd_expect_no_abort(holder, what);
    txd_expect_outcome(holder, 1'b1, 0, what);
    if (txd_any_snoops_to(holder, line) != 0)
      env.sb.error($sformatf("%s: the losing requester snooped holder %0d", what, holder));
    txd_expect_cnt(TXD_CNT_CONFLICT, 1, 1, what);
  end
  txd_expect_cnt(TXD_CNT_FALSE, 0, 0, what);
endtask

// ============================================================================
// Policy
// ============================================================================
// Read/write, write/read, write/write and read/read between two transactions
// under both policies, with the requester older, younger, or of equal
// timestamp and lower or higher core number.
task automatic t_policy_matrix();
  txd_acc_e holder_kinds[4]    = '{TXD_RD, TXD_WR, TXD_WR, TXD_RD};
  txd_acc_e requester_kinds[4] = '{TXD_WR, TXD_RD, TXD_WR, TXD_RD};
  int       n;
  int       pairs;
  txd_start();
  n     = 0;
  pairs = (NUM_CORES / 2 > 8) ? 8 : NUM_CORES / 2;
  for (int policy = 0; policy < 2; policy++) begin
    tx_set_policy(policy[0]);
    for (int pair = 0; pair < 4; pair++) begin
      for (int age = 0; age < 4; age++) begin
        int          a;
        int          b;
        int          holder;
        int          requester;
        logic [31:0] holder_ts;
        logic [31:0] requester_ts;
        a = txd_core(2 * (n % pairs));
        b = txd_core(2 * (n % pairs) + 1);
        holder    = (a < b) ? b : a;  // holder has the higher core number
        requester = (a < b) ? a : b;
        case (age)
          0: begin
            requester_ts = 32'h100 + 32'(n);
            holder_ts    = requester_ts + 32'h40;
          end
          1: begin
            holder_ts    = 32'h100 + 32'(n);
            requester_ts = holder_ts + 32'h40;
          end
          2: begin  // equal timestamps, requester lower core number
            holder_ts    = 32'h2000 + 32'(n);
            requester_ts = holder_ts;
          end
          default: begin  // equal timestamps, requester higher core number
            int swap;
            swap         = holder;
            holder       = requester;
            requester    = swap;
            holder_ts    = 32'h2000 + 32'(n);
            requester_ts = holder_ts;
          end
        endcase
        txd_pair_case(holder, holder_kinds[pair], holder_ts, requester, requester_kinds[pair],
                      1'b1, requester_ts, policy[0], ln(1100 + n, 1),
                      $sformatf(
                          "policy %0d holder %0d %s requester %0d %s age case %0d",
                          policy,
                          holder,
                          (holder_kinds[pair] == TXD_WR) ? "write" : "read",
                          requester,
                          (requester_kinds[pair] == TXD_WR) ? "write" : "read",
                          age
                      ));
        n++;
      end
    end
  end
  tx_finish();
endtask

// A non-transactional access always wins against a transaction, under both
// policies, even when the transaction is older than anything else
task automatic t_policy_nontx();
  int n;
  txd_start();
  n = 0;
  for (int policy = 0; policy < 2; policy++) begin
    tx_set_policy(policy[0]);
    for (int pair = 0; pair < 3; pair++) begin
      txd_acc_e holder_kind;
      txd_acc_e requester_kind;
      holder_kind    = (pair == 1) ? TXD_RD : TXD_WR;
      requester_kind = (pair == 2) ? TXD_WR : ((pair == 0) ? TXD_RD : TXD_WR);
      txd_pair_case(txd_core(0), holder_kind, 32'h10 + 32'(n), txd_core(1), requester_kind, 1'b0,
                    32'h0, policy[0], ln(1200 + n, 1),
                    $sformatf(
                        "policy %0d transaction %s against plain %s",
                        policy,
                        (holder_kind == TXD_WR) ? "write" : "read",
                        (requester_kind == TXD_WR) ? "write" : "read"
                    ));
      n++;
    end

    // plain read against a transactional reader, without a conflict
    txd_pair_case(txd_core(0), TXD_RD, 32'h10 + 32'(n), txd_core(1), TXD_RD, 1'b0, 32'h0, policy[0],
                  ln(1200 + n, 1), $sformatf(
                  "policy %0d transaction read against plain read", policy));
    n++;

    // Upgrade from a plain sharer against a transactional reader
    begin
      line_t line;
      int    holder;
      int    reader;
      line   = ln(1200 + n, 1);
      holder = txd_core(0);
      reader = txd_core(1);
      txd_clear();
      txd_cnt_mark();
      op(reader, OP_LOAD, line);
      txd_quiet();
      tx_begin(holder, 32'h10 + 32'(n));
      tx_load(holder, line);
      tx_wait(holder);
      op(reader, OP_STORE, line);
      txd_quiet();
      tx_commit(holder);
      tx_wait(holder);
      txd_quiet();
      txd_cnt_read();
      txd_expect_abort(holder, `BHN_CAUSE_CONFLICT, txd_epoch(holder), "plain Upgrade");
      txd_expect_outcome(holder, 1'b0, `BHN_CAUSE_CONFLICT, "plain Upgrade");
      expect_state(reader, line, CL_M, "plain Upgrade against a transactional reader");
      txd_expect_cnt(TXD_CNT_CONFLICT, 1, 1, "plain Upgrade");
      n++;
    end
  end
  tx_finish();
endtask

// The policy is read at each lookup, so two lookups on either side of a
// POLICY write are decided under different policies
task automatic t_policy_change();
  int    a;
  int    b;
  line_t x;
  line_t y;
  txd_start();
  a = txd_core(0);
  b = txd_core(1);

  for (int round = 0; round < 2; round++) begin
    x = ln(1300 + 2 * round, 1);
    y = ln(1301 + 2 * round, 1);
    txd_clear();
    txd_cnt_mark();
    tx_set_policy(1'b1);

    // a is older and writes two lines
    tx_begin(a, 32'h1000);
    tx_store(a, x);
    tx_store(a, y);
    tx_wait(a);

    // under older-wins the younger reader loses
    tx_begin(b, 32'h2000);
    tx_load(b, x);
    tx_wait(b);
    txd_expect_abort(b, `BHN_CAUSE_CONFLICT, txd_epoch(b), "older-wins before the change");
    txd_expect_status(b, `BHN_OP_TX_READ_SH, x, `BHN_ST_FAIL, "older-wins before the change");
    tx_commit(b);
    tx_wait(b);

    // Round 0 changes the policy between the two lookups while both
    // transactions live. Round 1 keeps older-wins as the control.
    if (round == 0) tx_set_policy(1'b0);
    tx_begin(b, 32'h2100);
    tx_load(b, y);
    tx_wait(b);
    tx_commit(a);
    tx_commit(b);
    tx_wait(a);
    tx_wait(b);
    txd_quiet();
    txd_cnt_read();
    if (round == 0) begin
      txd_expect_abort(a, `BHN_CAUSE_CONFLICT, -1, "requester-wins after the change");
      txd_expect_outcome(a, 1'b0, `BHN_CAUSE_CONFLICT, "requester-wins after the change");
      txd_expect_outcome(b, 1'b1, 0, "requester-wins after the change");
    end else begin
      txd_expect_no_abort(a, "older-wins kept");
      txd_expect_outcome(a, 1'b1, 0, "older-wins kept");
      txd_expect_outcome(b, 1'b0, `BHN_CAUSE_CONFLICT, "older-wins kept");
    end
    txd_expect_cnt(TXD_CNT_CONFLICT, 2, 2, "policy change");
  end
  tx_set_policy(1'b0);
  tx_finish();
endtask

// ============================================================================
// Timestamps
// ============================================================================
// Older-wins across 2^32 and at the 2^31 window. Each pair is run twice with
// the roles of holder and requester swapped, so the outcome follows the
// timestamp order and not the role.
task automatic t_timestamp_wrap();
  logic [31:0] ts_a[7] = '{
      32'hFFFF_FFF0,
      32'hFFFF_FFFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h7FFF_FFFF,
      32'h8000_0000,
      32'h1234_5678
  };
  logic [31:0] ts_b[7] = '{
      32'h0000_0010,
      32'h0000_0000,
      32'h7FFF_FFFF,
      32'h8000_0001,
      32'h8000_0000,
      32'h7FFF_FFFF,
      32'h1234_5678
  };
  int n;
  txd_start(1'b1);
  n = 0;
  foreach (ts_a[k]) begin
    for (int swap = 0; swap < 2; swap++) begin
      int          a;
      int          b;
      int          holder;
      int          requester;
      logic [31:0] holder_ts;
      logic [31:0] requester_ts;
      a            = txd_core(2 * (k % 4));
      b            = txd_core(2 * (k % 4) + 1);
      holder       = swap ? b : a;
      requester    = swap ? a : b;
      holder_ts    = swap ? ts_b[k] : ts_a[k];
      requester_ts = swap ? ts_a[k] : ts_b[k];
      txd_pair_case(holder, TXD_WR, holder_ts, requester, TXD_RD, 1'b1, requester_ts, 1'b1,
                    ln(1400 + n, 1),
                    $sformatf("older-wins holder %0d ts %h requester %0d ts %h", holder, holder_ts,
                              requester, requester_ts));
      n++;
    end
  end
  tx_finish();
endtask

// ============================================================================
// Commit racing an abort
// ============================================================================
// The holder writes a line speculatively and commits, while another core's
// conflicting read reaches the slice some cycles before or after the Commit.
// Each round either aborts the holder (Abort sent, Commit answered FAIL, the
// reader served from memory) or commits it (no Abort, Commit OK, the reader
// served by a forward from the holder). A lookup can only start after its
// request arrived, so a Commit that arrives first must win.
task automatic txd_race_sweep(bit reader_tx, int low, int high);
  int a;
  int b;
  int first_abort;
  int last_commit;
  txd_start();
  a           = txd_core(0);
  b           = txd_core(1);
  first_abort = high + 1;
  last_commit = low - 1;
  for (int offset = low; offset <= high; offset++) begin
    line_t   x;
    longint  read_at;
    longint  commit_at;
    int      commit_status;
    int      epoch;
    int      aborts;
    int      forwards;
    int      data_flits;
    string   what;
    txd_ev_t first;
    x    = ln(1500 + (offset - low) + (reader_tx ? 64 : 0), 2);
    what = $sformatf("race %s offset %0d", reader_tx ? "TxReadShared" : "ReadShared", offset);
    txd_clear();
    tx_begin(a, 32'h100);
    tx_store(a, x);
    tx_wait(a);
    epoch = txd_epoch(a);
    if (reader_tx) begin
      tx_begin(b, 32'h200);
      tx_wait(b);
    end

    // the race, in which a positive offset sends the read first
    if (offset < 0) begin
      tx_commit(a);
      wait_cycles(-offset);
      txd_access(b, TXD_RD, reader_tx, x);
    end else begin
      txd_access(b, TXD_RD, reader_tx, x);
      wait_cycles(offset);
      tx_commit(a);
    end
    tx_wait(a);
    tx_wait(b);
    if (reader_tx) begin
      tx_commit(b);
      tx_wait(b);
    end
    txd_quiet();

    read_at       = txd_req_time(b, reader_tx ? `BHN_OP_TX_READ_SH : `BHN_OP_READ_SHARED, x);
    commit_at     = txd_req_time(a, `BHN_OP_COMMIT, x);
    commit_status = txd_comp_status(a, `BHN_OP_COMMIT, x);
    aborts        = txd_aborts_to(a, first);
    forwards      = txd_snoops_to(a, x, int'(`BHN_SNP_FWD_SHARED));
    data_flits    = txd_slice_data_to(b);
    if ((read_at < 0) || (commit_at < 0)) begin
      env.sb.error($sformatf("%s: read or Commit never reached the slice", what));
      continue;
    end
    env.sb.note($sformatf(
                "%s: Commit at %0d, read at %0d, %s",
                what,
                commit_at,
                read_at,
                (aborts != 0) ? "abort won" : "commit won"
                ));

    if (aborts != 0) begin
      if (offset < first_abort) first_abort = offset;
      txd_expect_abort(a, `BHN_CAUSE_CONFLICT, epoch, what);
      txd_expect_outcome(a, 1'b0, `BHN_CAUSE_CONFLICT, what);
      if (commit_status != int'(`BHN_ST_FAIL))
        env.sb.error($sformatf("%s: abort won but the Commit was answered %0d", what, commit_status
                     ));
      if (txd_any_snoops_to(a, x) != 0)
        env.sb.error($sformatf("%s: the aborted speculative writer was snooped", what));
      if (data_flits != 1)
        env.sb.error($sformatf("%s: %0d CompData from the slice, expected 1", what, data_flits));
      if (commit_at < read_at)
        env.sb.error($sformatf("%s: Commit arrived %0d cycles before the read, yet abort won",
                               what, read_at - commit_at));
    end else begin
      if (offset > last_commit) last_commit = offset;
      txd_expect_outcome(a, 1'b1, 0, what);
      if (commit_status != int'(`BHN_ST_OK))
        env.sb.error(
            $sformatf("%s: commit won but the Commit was answered %0d", what, commit_status));
      if (forwards != 1)
        env.sb.error(
            $sformatf("%s: committed owner saw %0d SnpFwdShared, expected 1", what, forwards));
    end
    if (reader_tx) txd_expect_outcome(b, 1'b1, 0, what);
  end

  if (first_abort > high)
    env.sb.error($sformatf("no round up to offset %0d was aborted, so the race was not seen", high
                 ));
  if (last_commit < low)
    env.sb.error($sformatf("no round from offset %0d committed, so the race was not seen", low));
  if (last_commit > first_abort)
    env.sb.note($sformatf(
                "outcome not monotonic in the offset: abort won at %0d, commit at %0d",
                first_abort,
                last_commit
                ));
  else env.sb.note($sformatf("abort wins from a read %0d cycles ahead of the Commit", first_abort));
endtask

task automatic t_commit_abort_race();
  txd_race_sweep(1'b0, -6, 16);
  txd_race_sweep(1'b1, -6, 16);
  tx_finish();
endtask

// ============================================================================
// Directory eviction of speculative lines
// ============================================================================
// Fill the set of a line with reads whose CompAck is held, so every other way
// is locked, then miss in the set, so the only victim is the speculative line.
task automatic txd_lock_set(int set, int first_core, int tag_base);
  for (int k = 0; k < WAYS - 1; k++) begin
    int c;
    c = (first_core + k) % NUM_CORES;
    env.cores[c].ack_hold = 1'b1;
    op(c, OP_LOAD, ln(set, tag_base + k));
  end
  wait_cycles(cfg.mem_lat + 200);
endtask

task automatic txd_unlock_all();
  foreach (env.cores[c]) env.cores[c].ack_hold = 1'b0;
endtask

task automatic t_evict_write_set();
  int a;
  int reader;
  txd_start();
  cfg.capacity = 64;
  a            = 0;
  reader       = NUM_CORES - 1;
  for (int round = 0; round < 2; round++) begin
    int         set;
    line_t      x;
    line_data_t committed;
    string      what;
    set  = (1600 + round) % SETS;
    x    = ln(set, 1);
    what = round ? "eviction of a line written after WriteClean" : "eviction of a written line";

    // round 1 first makes the line dirty outside the transaction, so the
    // speculative store goes through WriteClean
    if (round == 1) begin
      op(a, OP_STORE, x);
      txd_quiet();
    end
    committed = env.sb.gold(x);
    txd_clear();
    txd_cnt_mark();
    tx_begin(a, 32'h10);
    tx_store(a, x);
    tx_wait(a);

    txd_lock_set(set, 1, 100);
    op(reader, OP_LOAD, ln(set, 200));
    wait_cycles(300);
    txd_unlock_all();
    tx_commit(a);
    tx_wait(a);
    txd_quiet();
    txd_cnt_read();

    txd_expect_abort(a, `BHN_CAUSE_CAPACITY, txd_epoch(a), what);
    txd_expect_outcome(a, 1'b0, `BHN_CAUSE_CAPACITY, what);
    txd_expect_cnt(TXD_CNT_CAPACITY, 1, 1, what);
    txd_expect_cnt(TXD_CNT_CONFLICT, 0, 0, what);
    expect_state(a, x, CL_I, what);
    if (env.mem.read(x) !== committed)
      env.sb.error($sformatf("%s: memory does not hold the committed data", what));

    // the line reads back with its committed data
    op(reader, OP_LOAD, x);
    txd_quiet();
    if (env.cores[reader].dat.exists(x) && (env.cores[reader].dat[x] !== committed))
      env.sb.error($sformatf("%s: a later read got data other than the committed data", what));
  end
  tx_finish();
endtask

// Speculative readers of a victim are aborted and also back-invalidated
task automatic t_capacity_evict_readers();
  int    first_reader;
  int    second_reader;
  int    writer;
  int    set;
  line_t x;
  txd_start();
  cfg.capacity  = 64;
  set           = 1610 % SETS;
  x             = ln(set, 1);
  first_reader  = 0;
  second_reader = 1;
  writer        = NUM_CORES - 1;

  // two speculative readers
  txd_cnt_mark();
  tx_begin(first_reader, 32'h10);
  tx_load(first_reader, x);
  tx_begin(second_reader, 32'h20);
  tx_load(second_reader, x);
  tx_wait(first_reader);
  tx_wait(second_reader);

  // a miss in the locked set evicts x
  txd_clear();
  txd_lock_set(set, 2, 100);
  op(writer, OP_LOAD, ln(set, 200));
  wait_cycles(300);
  txd_unlock_all();
  tx_commit(first_reader);
  tx_commit(second_reader);
  tx_wait(first_reader);
  tx_wait(second_reader);
  txd_quiet();
  txd_cnt_read();

  // both readers aborted and back-invalidated
  for (int k = 0; k < 2; k++) begin
    int c;
    c = k ? second_reader : first_reader;
    txd_expect_abort(c, `BHN_CAUSE_CAPACITY, txd_epoch(c), "speculative reader of a victim");
    txd_expect_outcome(c, 1'b0, `BHN_CAUSE_CAPACITY, "speculative reader of a victim");
    if (txd_snoops_to(c, x, int'(`BHN_SNP_INV), 1'b1) != 1)
      env.sb.error($sformatf("reader %0d of the victim was not back-invalidated", c));
    expect_state(c, x, CL_I, "speculative reader after the eviction");
  end
  txd_expect_cnt(TXD_CNT_CAPACITY, 2, 2, "speculative readers of a victim");

  // a later writer finds no stale copy
  txd_clear();
  op(writer, OP_STORE, x);
  txd_quiet();
  if ((txd_any_snoops_to(first_reader, x) != 0) || (txd_any_snoops_to(second_reader, x) != 0))
    env.sb.error("writer after the eviction snooped an evicted reader");
  tx_finish();
endtask

// ============================================================================
// Overflow with speculative bits set
// ============================================================================
// In the large build three transactional readers fill the pointers, and a
// plain read by a fourth core with a live transaction turns the entry coarse
// with overflow. In the small build the third transactional reader finds no
// free speculative pointer. A plain write then aborts every holder with an
// ACTIVE transaction, through the coarse group where the entry names one. A
// live transaction outside the holder set is left alone.
task automatic t_overflow_spec();
  line_t x;
  int    readers       [$];
  int    plain_live    [$];
  int    bystander;
  int    outsider;
  int    writer;
  int    aborted       [$];
  int    true_false;
  int    only_overflow;
  txd_start();
  x = ln(1700, 1);
  if (SHARER_FMT == 0) begin
    readers       = '{0, 1, 2};
    plain_live    = '{4};
    bystander     = 5;  // group of core 4, never touches the line
    outsider      = 8;
    writer        = 12;
    aborted       = '{0, 1, 2, 4, 5};
    true_false    = 2;
    only_overflow = 5;
  end else begin
    readers       = '{0, 1, 2};
    plain_live    = '{3};
    bystander     = -1;
    outsider      = 4;
    writer        = 5;
    aborted       = '{0, 1, 2, 3};
    true_false    = 1;
    only_overflow = 2;
  end
  txd_cnt_mark();
  foreach (readers[k]) begin
    tx_begin(readers[k], 32'h100 + 32'(k));
    tx_load(readers[k], x);
    tx_wait(readers[k]);
  end
  foreach (plain_live[k]) begin
    tx_begin(plain_live[k], 32'h200 + 32'(k));
    op(plain_live[k], OP_LOAD, x);
    tx_wait(plain_live[k]);
  end
  if (bystander >= 0) begin
    tx_begin(bystander, 32'h300);
    tx_wait(bystander);
  end
  tx_begin(outsider, 32'h400);
  tx_wait(outsider);
  txd_quiet();
  txd_cnt_read();
  txd_expect_cnt(TXD_CNT_OVERFLOW, 1, 1, "entry with speculative readers overflows");
  txd_expect_cnt(TXD_CNT_CONFLICT, 0, 0, "readers only");

  txd_clear();
  txd_cnt_mark();
  op(writer, OP_STORE, x);
  txd_quiet();
  foreach (aborted[k])
    txd_expect_abort(aborted[k], `BHN_CAUSE_CONFLICT, txd_epoch(aborted[k]), $sformatf(
                     "holder %0d under overflow", aborted[k]));
  txd_expect_no_abort(outsider, "live transaction outside the holder set");
  txd_expect_no_abort(writer, "plain writer");
  foreach (readers[k]) tx_commit(readers[k]);
  foreach (plain_live[k]) tx_commit(plain_live[k]);
  if (bystander >= 0) tx_commit(bystander);
  tx_commit(outsider);
  foreach (env.cores[c]) tx_wait(c);
  txd_quiet();
  txd_cnt_read();
  foreach (aborted[k])
    txd_expect_outcome(aborted[k], 1'b0, `BHN_CAUSE_CONFLICT, $sformatf(
                       "holder %0d under overflow", aborted[k]));
  txd_expect_outcome(outsider, 1'b1, 0, "live transaction outside the holder set");
  txd_expect_cnt(TXD_CNT_CONFLICT, aborted.size(), aborted.size(), "write under overflow");
  txd_expect_cnt(TXD_CNT_FALSE, true_false, only_overflow, "write under overflow");
  env.sb.note(
      $sformatf(
      "CNT_FALSE_CONFLICT rose by %0d for %0d aborts", txd_cnt_delta[TXD_CNT_FALSE], aborted.size()
      ));
  tx_finish();
endtask

// A holder counted as a reader only through overflow becomes the single
// owner, so overflow clears and the owner keeps a reader bit. In round 0 a
// plain reader with a live transaction writes the line outside its
// transaction, so only the reader bit records it. A later plain read leaves it
// alone and a later plain write aborts it. In round 1 the last speculative
// reader writes the line speculatively and a later plain read aborts it.
task automatic t_overflow_reader_owner();
  int speculative_readers;
  int plain;
  int other_reader;
  int other_writer;
  txd_start();
  plain        = (SHARER_FMT == 0) ? 4 : 3;
  other_reader = plain + 4;
  other_writer = plain + 8;
  for (int round = 0; round < 2; round++) begin
    line_t x;
    int    owner;
    string what;
    x                   = ln(1710 + round, 1);
    speculative_readers = (round && (SHARER_FMT == 0)) ? 4 : 3;
    owner               = round ? speculative_readers - 1 : plain;
    what                = round ? "speculative writer after overflow" :
                                  "plain writer after overflow";
    txd_clear();
    txd_cnt_mark();
    for (int c = 0; c < speculative_readers; c++) begin
      tx_begin(c, 32'h100 + 32'(c));
      tx_load(c, x);
      tx_wait(c);
    end
    if (round == 0) begin
      tx_begin(plain, 32'h200);
      op(plain, OP_LOAD, x);
      tx_wait(plain);
    end
    txd_quiet();
    txd_cnt_read();
    txd_expect_cnt(TXD_CNT_OVERFLOW, 1, 1, what);

    // the owner's write aborts the other live holders, never the owner
    txd_clear();
    if (round == 0) op(owner, OP_STORE, x);
    else tx_store(owner, x);
    tx_wait(owner);
    txd_quiet();
    for (int c = 0; c < speculative_readers; c++)
      if (c != owner)
        txd_expect_abort(c, `BHN_CAUSE_CONFLICT, txd_epoch(c),
                         $sformatf("%s: reader %0d", what, c));
    txd_expect_no_abort(owner, what);
    expect_state(owner, x, CL_M, what);

    // a plain read conflicts only with the speculative writer of round 1
    txd_clear();
    op(other_reader, OP_LOAD, x);
    txd_quiet();
    if (round) begin
      txd_expect_abort(owner, `BHN_CAUSE_CONFLICT, txd_epoch(owner), $sformatf(
                       "%s: later plain read", what));
    end else begin
      txd_expect_no_abort(owner, $sformatf("%s: later plain read", what));

      // and a plain write still sees the reader bit the owner kept
      txd_clear();
      op(other_writer, OP_STORE, x);
      txd_quiet();
      txd_expect_abort(owner, `BHN_CAUSE_CONFLICT, txd_epoch(owner), $sformatf(
                       "%s: later plain write", what));
    end
    for (int c = 0; c < speculative_readers; c++) tx_commit(c);
    if (round == 0) tx_commit(plain);
    foreach (env.cores[c]) tx_wait(c);
    txd_quiet();
    txd_expect_outcome(owner, 1'b0, `BHN_CAUSE_CONFLICT, what);
  end
  tx_finish();
endtask

// A live transaction that holds nothing of an overflowed line takes it with
// a plain write, so overflow clears and the new owner has no reader bit to
// keep. A later plain write of another core aborts nothing. Holders of the
// overflowed entry (a pointer or vector bit in round 1, a coarse group bit
// alone in round 2) keep the bit and are aborted by the later write.
task automatic t_overflow_outsider_owner();
  int rounds;
  txd_start();
  rounds = (SHARER_FMT == 0) ? 3 : 2;
  for (int round = 0; round < rounds; round++) begin
    line_t     x;
    int        plain_readers[$];
    int        spec_readers [$];
    int        fourth;
    int        owner;
    int        late_writer;
    bit        keeps_bit;
    bhn_tx_rec record;
    string     what;
    x         = ln(1720 + round, 1);
    keeps_bit = (round != 0);
    what      = (round == 0) ? "owner outside the holder set" :
                (round == 1) ? "owner named as a holder" : "owner named by its group bit";
    if (SHARER_FMT == 0) begin
      plain_readers = '{0, 4};
      spec_readers  = '{8};
      fourth        = 12;
      owner         = (round == 0) ? 20 : (round == 1) ? 12 : 13;
      late_writer   = 24;
    end else begin
      plain_readers = '{};
      spec_readers  = '{0, 1, 2};
      fourth        = (round == 1) ? 3 : -1;
      owner         = (round == 0) ? 5 : 3;
      late_writer   = 6;
    end

    // overflowed entry
    txd_clear();
    txd_cnt_mark();
    foreach (plain_readers[k]) begin
      op(plain_readers[k], OP_LOAD, x);
      tx_wait(plain_readers[k]);
    end
    foreach (spec_readers[k]) begin
      tx_begin(spec_readers[k], 32'h100 + 32'(k));
      tx_load(spec_readers[k], x);
      tx_wait(spec_readers[k]);
    end
    if (fourth >= 0) begin
      if (fourth == owner) tx_begin(fourth, 32'h200);
      op(fourth, OP_LOAD, x);
      tx_wait(fourth);
    end
    if (owner != fourth) begin
      tx_begin(owner, 32'h300);
      tx_wait(owner);
    end
    txd_quiet();
    txd_cnt_read();
    txd_expect_cnt(TXD_CNT_OVERFLOW, 1, 1, what);
    record = env.cores[owner].tx_last();
    if ((record == null) || (record.begin_status != int'(`BHN_ST_OK)))
      env.sb.error($sformatf("%s: TxBegin of core %0d not answered Comp OK", what, owner));

    // plain write of the owner clears overflow
    txd_clear();
    op(owner, OP_STORE, x);
    tx_wait(owner);
    txd_quiet();
    foreach (spec_readers[k])
      txd_expect_abort(spec_readers[k], `BHN_CAUSE_CONFLICT, txd_epoch(spec_readers[k]),
                       $sformatf("%s: speculative reader %0d", what, spec_readers[k]));
    txd_expect_no_abort(owner, what);
    expect_grant(owner, x, CL_E, what);
    expect_state(owner, x, CL_M, what);

    // later plain write of another core
    txd_clear();
    txd_cnt_mark();
    op(late_writer, OP_STORE, x);
    tx_wait(late_writer);
    txd_quiet();
    txd_cnt_read();
    if (keeps_bit) begin
      txd_expect_abort(owner, `BHN_CAUSE_CONFLICT, txd_epoch(owner), $sformatf(
                       "%s: later plain write", what));
      txd_expect_cnt(TXD_CNT_CONFLICT, 1, 1, $sformatf("%s: later plain write", what));
      txd_expect_cnt(TXD_CNT_FALSE, 0, 1, $sformatf("%s: later plain write", what));
    end else begin
      txd_expect_no_abort(owner, $sformatf("%s: later plain write", what));
      txd_expect_cnt(TXD_CNT_CONFLICT, 0, 0, $sformatf("%s: later plain write", what));
      txd_expect_cnt(TXD_CNT_FALSE, 0, 0, $sformatf("%s: later plain write", what));
    end
    env.sb.note($sformatf("%s: CNT_FALSE_CONFLICT rose by %0d at the later write", what,
                          txd_cnt_delta[TXD_CNT_FALSE]));

    // commits
    foreach (spec_readers[k]) tx_commit(spec_readers[k]);
    tx_commit(owner);
    foreach (env.cores[c]) tx_wait(c);
    txd_quiet();
    foreach (spec_readers[k])
      txd_expect_outcome(spec_readers[k], 1'b0, `BHN_CAUSE_CONFLICT, $sformatf(
                         "%s: speculative reader %0d", what, spec_readers[k]));
    if (keeps_bit) txd_expect_outcome(owner, 1'b0, `BHN_CAUSE_CONFLICT, what);
    else begin
      txd_expect_status(owner, `BHN_OP_COMMIT, x, `BHN_ST_OK, what);
      txd_expect_outcome(owner, 1'b1, 0, what);
    end
  end
  tx_finish();
endtask

// ============================================================================
// Full tracker with Aborts and AbortAcks pending
// ============================================================================
task automatic t_full_tracker_aborts();
  int     transactions;
  longint first_abort;
  longint released;
  int     retries_meanwhile;
  line_t  shared_lines      [$];
  txd_start();
  cfg.max_reads   = 16;
  cfg.capacity    = 20;
  cfg.crd_ret_pct = 10;
  transactions    = cores_used(8) / 2;
  for (int k = 0; k < transactions; k++) shared_lines.push_back(ln(1800 + k, 1));

  // transactions read the shared lines and hold their AbortAcks
  for (int k = 0; k < transactions; k++) begin
    env.cores[k].abort_ack_hold = 1'b1;
    tx_begin(k, 32'h100 + 32'(k));
    tx_load(k, shared_lines[k]);
    tx_load(k, shared_lines[(k+1)%transactions]);
  end
  for (int k = 0; k < transactions; k++) tx_wait(k);
  txd_clear();

  // the writers hit the read sets while SNP credits come slowly, so the
  // Aborts wait in the slice, and the AbortAcks are held
  cfg.bp_snp = 80;
  for (int k = 0; k < transactions; k++) op(transactions + k, OP_STORE, shared_lines[k]);
  for (int n = 0; n < 4000; n++) begin
    txd_ev_t first;
    int      aborted;
    aborted = 0;
    for (int k = 0; k < transactions; k++) if (txd_aborts_to(k, first) != 0) aborted++;
    if (aborted == transactions) break;
    @(posedge clk);
  end

  // then the other cores fill every tracker and queue place
  for (int c = 2 * transactions; c < NUM_CORES; c++)
    for (int k = 0; k < 16; k++) op(c, OP_LOAD, ln(1900 + (c * 16 + k) % 256, 10 + c));
  for (int n = 0; (n < 2000) && (env.sb.retries == 0); n++) @(posedge clk);
  wait_cycles(300);

  // every transaction has exactly one Abort, and owes its AbortAck
  first_abort = -1;
  for (int k = 0; k < transactions; k++) begin
    txd_ev_t first;
    int      n;
    n = txd_aborts_to(k, first);
    if (n != 1) env.sb.error($sformatf("core %0d: %0d Aborts, expected 1", k, n));
    else if ((first_abort < 0) || (first.t < first_abort)) first_abort = first.t;
  end

  // each core ends its dead transaction and begins another one, which the
  // slice answers only after the AbortAck
  for (int k = 0; k < transactions; k++) begin
    tx_commit(k);
    tx_begin(k, 32'h200 + 32'(k));
    tx_load(k, ln(1850 + k, 1));
    tx_commit(k);
  end
  wait_cycles(200);
  released   = cycle;
  cfg.bp_snp = 0;
  foreach (env.cores[c]) env.cores[c].abort_ack_hold = 1'b0;
  foreach (env.cores[c]) tx_wait(c);
  txd_quiet();

  retries_meanwhile = 0;
  foreach (txd_rsp_out[i])
    if ((txd_rsp_out[i].op == int'(`BHN_RSP_RETRY_ACK)) && (first_abort >= 0) &&
        (txd_rsp_out[i].t >= first_abort) && (txd_rsp_out[i].t <= released))
      retries_meanwhile++;
  if (retries_meanwhile == 0)
    env.sb.error(
        "no RetryAck while Aborts and AbortAcks were pending, so the trackers were not full");
  void'(txd_bad_retries());
  for (int k = 0; k < transactions; k++) begin
    longint ack_at;
    int     index;
    int     status;
    longint answered;
    ack_at = txd_rsp_time(k, `BHN_RSP_ABORT_ACK);
    index  = txd_find_req(k, `BHN_OP_TX_BEGIN, '0);
    status = txd_answer(index, answered);
    if (status != int'(`BHN_ST_OK))
      env.sb.error($sformatf("core %0d: TxBegin after the abort answered %0d", k, status));
    else if ((ack_at < 0) || (answered <= ack_at))
      env.sb.error($sformatf(
                   "core %0d: TxBegin answered at %0d, AbortAck arrived at %0d", k, answered, ack_at
                   ));
    expect_tx_committed(k, "transaction after the held AbortAck");
  end
  env.sb.note($sformatf(
              "%0d RetryAck while Aborts or AbortAcks were pending, %0d Abort flits",
              retries_meanwhile,
              txd_abort_count()
              ));
  tx_finish();
endtask

// ============================================================================
// Scrubber against neighbouring lookups of one set
// ============================================================================
// The scrubber runs at one slot per cycle while short transactions keep the
// set marked and other cores miss, hit and evict in the same set.
task automatic t_scrub_neighbour();
  int    set;
  int    core_count;
  line_t reads [$];
  line_t pool  [$];
  txd_start();
  apb_write(12'h010, 32'h1);
  cfg.capacity  = 3;
  cfg.snp_delay = 2;
  set           = 1950 % SETS;
  core_count    = cores_used(12);
  for (int k = 0; k < 4; k++) reads.push_back(ln(set, 1 + k));
  for (int k = 0; k < WAYS + 4; k++) pool.push_back(ln(set, 20 + k));
  for (int k = 0; k < 4; k++) pool.push_back(ln(set + 1, 20 + k));

  // two transactional cores read the shared lines, the others only read
  // them, so nothing but capacity can abort the transactions
  for (int round = 0; round < 12; round++) begin
    for (int c = 0; c < 2; c++) begin
      tx_begin(c, 32'h100 + 32'(round * 2 + c));
      tx_load(c, reads[(round+c)%4]);
      tx_load(c, reads[(round+c+1)%4]);
      tx_commit(c);
    end
  end
  for (int c = 2; c < core_count; c++) begin
    for (int k = 0; k < 30; k++) begin
      int draw;
      draw = env.rng.range(100);
      if (draw < 15) op(c, OP_LOAD, reads[env.rng.range(4)]);
      else if (draw < 45) op(c, OP_STORE, pool[env.rng.range(pool.size())]);
      else if (draw < 60) op(c, OP_FLUSH, pool[env.rng.range(pool.size())]);
      else op(c, OP_LOAD, pool[env.rng.range(pool.size())]);
    end
  end
  foreach (env.cores[c]) tx_wait(c);
  txd_quiet();
  for (int c = 0; c < 2; c++) begin
    foreach (env.cores[c].tx_hist[i]) begin
      bhn_tx_rec record;
      record = env.cores[c].tx_hist[i];
      if ((record.outcome == TXO_ABORTED) && (record.cause != `BHN_CAUSE_CAPACITY))
        env.sb.error($sformatf(
                     "core %0d transaction %0d aborted with cause %0d, and no core wrote its lines",
                     c,
                     i,
                     record.cause
                     ));
    end
  end
  apb_write(12'h010, 32'h0);
  tx_finish();
endtask

// ============================================================================
// Short transactions and epoch reuse
// ============================================================================
// Cores run many short transactions back to back, so epochs come round every
// four transactions and TxBegin may be held for the scrubber. A reader bit
// left stale four transactions earlier must not abort the core when another
// core writes the line.
task automatic t_short_transactions();
  int     core_count;
  int     rounds;
  int     writer;
  line_t  x;
  longint started;
  longint worst_hold;
  txd_start();
  core_count = cores_used(4);
  rounds     = 13;
  writer     = core_count;
  x          = ln(2000, 1);
  if (writer >= NUM_CORES) writer = NUM_CORES - 1;
  started = cycle;

  // core 0 reads x in its first transaction and not in the fifth (same epoch)
  for (int round = 0; round < rounds; round++) begin
    tx_begin(0, 32'h100 + 32'(round));
    tx_load(0, (round == 0) ? x : ln(2001 + round % 3, 1));
    if (round == 4) begin
      tx_wait(0);
      txd_clear();
      op(writer, OP_STORE, x);
      txd_quiet();
      txd_expect_no_abort(0, "stale reader bit of the same epoch value");
    end
    tx_commit(0);
    tx_wait(0);
  end

  // the other cores run theirs together on lines of their own
  txd_clear();
  for (int c = 1; c < core_count; c++) begin
    for (int round = 0; round < rounds; round++) begin
      tx_begin(c, 32'h1000 + 32'(round * core_count + c));
      tx_load(c, ln(2010 + c, 1 + round % 2));
      tx_store(c, ln(2020 + c, 1 + round % 3));
      tx_commit(c);
    end
  end
  for (int c = 1; c < core_count; c++) tx_wait(c);
  txd_quiet();
  if (txd_abort_count() != 0)
    env.sb.error($sformatf(
                 "%0d Abort flits among transactions on lines of their own", txd_abort_count()));

  // TxBegin answer times, held ones included
  worst_hold = 0;
  foreach (txd_req_in[i]) begin
    longint answered;
    int     status;
    if (txd_req_in[i].op != int'(`BHN_OP_TX_BEGIN)) continue;
    status = txd_answer(i, answered);
    if (status != int'(`BHN_ST_OK))
      env.sb.error($sformatf("core %0d TxBegin at %0d answered %0d", txd_req_in[i].node,
                             txd_req_in[i].t, status));
    else if (answered - txd_req_in[i].t > worst_hold) worst_hold = answered - txd_req_in[i].t;
  end
  for (int c = 0; c < core_count; c++) begin
    foreach (env.cores[c].tx_hist[i])
      if (env.cores[c].tx_hist[i].outcome != TXO_COMMITTED)
        env.sb.error($sformatf("core %0d transaction %0d did not commit", c, i));
  end
  env.sb.note($sformatf(
              "%0d transactions per core in %0d cycles, longest TxBegin answer %0d cycles",
              rounds,
              cycle - started,
              worst_hold
              ));

  // Under load the scrubber gets few free slots, and long transactions of
  // other cores keep many sets marked, so a pass is long and a core that runs
  // empty transactions back to back comes round to an epoch that is not yet
  // clean. While a TxBegin is held the scrubber takes a slot in 16 cycles and
  // a pass visits only marked sets, so the hold ends within about two passes.
  begin
    int     marked;
    int     held;
    int     first_flood;
    longint bound;
    txd_clear();
    cfg.capacity   = 10;
    cfg.max_reads  = 2;
    cfg.remote_lat = 1;
    marked         = 0;
    first_flood    = cores_used(core_count + 4);
    for (int c = core_count; c < first_flood; c++) begin
      tx_begin(c, 32'h3000 + 32'(c));
      for (int k = 0; k < 8; k++) tx_load(c, ln(2100 + 8 * c + k, 5));
      tx_wait(c);
      marked += 8;
    end
    for (int c = first_flood; c < NUM_CORES; c++)
      for (int k = 0; k < 30; k++) op(c, OP_LOAD, ln(2300 + 30 * c + k, 7));
    wait_cycles(200);
    for (int round = 0; round < 12; round++) begin
      tx_begin(0, 32'h2000 + 32'(round));
      if (round == 0) tx_load(0, ln(2090, 5));
      if (round == 4) begin
        tx_wait(0, 200000);
        op(writer, OP_STORE, ln(2090, 5));
        tx_wait(writer, 200000);
        txd_expect_no_abort(0, "stale reader bit of the same epoch value, under load");
      end
      tx_commit(0);
    end
    tx_wait(0, 200000);
    for (int c = core_count; c < first_flood; c++) tx_commit(c);
    for (int c = core_count; c < first_flood; c++) tx_wait(c);
    txd_quiet();
    bound      = 2 * (2 * (16 * (marked + 1) + 64)) + 200;
    worst_hold = 0;
    held       = 0;
    foreach (txd_req_in[i]) begin
      longint answered;
      int     status;
      if ((txd_req_in[i].op != int'(`BHN_OP_TX_BEGIN)) || (txd_req_in[i].node != 0)) continue;
      status = txd_answer(i, answered);
      if (status != int'(`BHN_ST_OK)) begin
        env.sb.error($sformatf("core 0 TxBegin at %0d answered %0d", txd_req_in[i].t, status));
        continue;
      end
      if (answered - txd_req_in[i].t > 20) held++;
      if (answered - txd_req_in[i].t > worst_hold) worst_hold = answered - txd_req_in[i].t;
    end
    env.sb.note($sformatf(
                "under load: %0d of 12 TxBegin answered after 20 cycles or more, longest %0d cycles (bound %0d)",
                held,
                worst_hold,
                bound
                ));
    if (worst_hold > bound)
      env.sb.error($sformatf(
                   "a TxBegin was held %0d cycles with %0d marked sets", worst_hold, marked));
    foreach (env.cores[c])
      foreach (env.cores[c].tx_hist[i])
        if (env.cores[c].tx_hist[i].outcome != TXO_COMMITTED)
          env.sb.error($sformatf("core %0d transaction %0d did not commit", c, i));
  end
  tx_finish();
endtask

// ============================================================================
// Late grant to an aborted transaction
// ============================================================================
// Core 1 reads y and x in a transaction and registers a speculative write of
// x, and a plain write of y then aborts core 1. Round 0 holds the grant
// behind another sharer's snoop response, so it reaches core 1 after the
// Abort. Round 1 has no other sharer, so the grant comes first. Either way
// core 1 discards x, and the slice treats the dead writer as holding nothing.
task automatic t_abort_late_grant();
  int c0;
  int c1;
  int c2;
  txd_start();
  c0 = txd_core(0);
  c1 = txd_core(1);
  c2 = txd_core(2);
  for (int round = 0; round < 2; round++) begin
    line_t   x;
    line_t   y;
    string   what;
    txd_ev_t first;
    longint  granted;
    int      status;
    x    = ln(2100 + 2 * round, 1);
    y    = ln(2101 + 2 * round, 1);
    what = round ? "grant before the Abort" : "grant after the Abort";
    if (round == 0) begin
      op(c2, OP_LOAD, x);
      txd_quiet();
    end
    tx_begin(c1, 32'h10 + 32'(round));
    tx_load(c1, y);
    tx_load(c1, x);
    tx_wait(c1);
    expect_state(c1, x, round ? CL_E : CL_S, what);

    // the trackers of the reads end only once their early memory reads are
    // back, and the registration must not wait behind them
    wait_cycles(cfg.mem_lat + 100);
    txd_clear();
    if (round == 0) begin
      env.cores[c2].snp_hold = 1'b1;
      tx_store(c1, x);
      wait_cycles(60);
      op(c0, OP_STORE, y);
      wait_cycles(200);
      env.cores[c2].snp_hold = 1'b0;
    end else begin
      tx_store(c1, x);
      tx_wait(c1);
      op(c0, OP_STORE, y);
      txd_quiet();
    end
    tx_commit(c1);
    tx_wait(c1);
    txd_quiet();
    txd_dump(what);
    status = txd_answer(txd_find_req(c1, `BHN_OP_TX_REG_WRITE, x), granted);
    if (txd_aborts_to(c1, first) != 1) begin
      env.sb.error($sformatf("%s: core %0d was not aborted by the write of y", what, c1));
    end else if ((round == 0) && !txd_snooped_before(c2, x, first.t)) begin
      env.sb.error($sformatf(
                   "%s: no SnpInv to core %0d before the Abort, so the lookup of the %s",
                   what,
                   c2,
                   "registration came after it and the race was not made"
                   ));
    end else if (status != int'(`BHN_ST_OK)) begin
      env.sb.error($sformatf("%s: TxRegWrite decided before the Abort answered %0d, expected OK",
                             what, status));
    end else if (round ? (granted > first.t) : (granted < first.t)) begin
      env.sb.error($sformatf(
                   "%s: TxRegWrite granted at %0d and Abort at %0d, so the order was not made",
                   what,
                   granted,
                   first.t
                   ));
    end
    txd_expect_outcome(c1, 1'b0, `BHN_CAUSE_CONFLICT, what);
    if (status == int'(`BHN_ST_OK)) expect_state(c1, x, CL_I, what);

    // x is served from memory without a snoop to the dead writer
    txd_clear();
    op(c0, OP_LOAD, x);
    txd_quiet();
    if (txd_any_snoops_to(c1, x) != 0)
      env.sb.error($sformatf("%s: the dead speculative writer was snooped", what));
    expect_grant(c0, x, CL_E, what);
    if (env.cores[c0].dat.exists(x) && (env.cores[c0].dat[x] !== env.mem.read(x)))
      env.sb.error($sformatf("%s: the read after the abort did not get the memory data", what));
  end
  tx_finish();
endtask

// ============================================================================
// Evict of a line with a live speculative record
// ============================================================================
// First a core breaks the self-abort rule, and its Evict finds its own live
// reader bit and aborts it with cause CAPACITY. Then a core that follows the
// rules but holds a line of an overflowed entry outside its read set evicts
// it, which also aborts it with cause CAPACITY.
task automatic t_evict_spec_reader();
  int    a;
  int    w;
  line_t x;
  line_t y;
  txd_start();
  a = txd_core(0);
  w = txd_core(1);
  x = ln(2200, 1);

  // Evict of a line in the core's own live read set
  txd_cnt_mark();
  tx_begin(a, 32'h10);
  tx_load(a, x);
  tx_wait(a);
  txd_clear();
  env.cores[a].set_st(x, CL_I);
  env.cores[a].raw_req(`BHN_OP_EVICT, a, 250, {x, 6'b0}, 1'b0);
  wait_cycles(100);
  txd_expect_abort(a, `BHN_CAUSE_CAPACITY, txd_epoch(a), "Evict of a live read-set line");
  txd_expect_status(a, `BHN_OP_EVICT, x, `BHN_ST_OK, "Evict of a live read-set line");
  tx_commit(a);
  tx_wait(a);
  txd_quiet();
  txd_expect_outcome(a, 1'b0, `BHN_CAUSE_CAPACITY, "Evict of a live read-set line");
  op(w, OP_STORE, x);
  txd_quiet();
  txd_cnt_read();
  txd_expect_cnt(TXD_CNT_CAPACITY, 1, 1, "Evict of a live read-set line");

  // overflowed entry, evicted by a live transaction that never read it
  begin
    int readers;
    int holder;
    y       = ln(2201, 1);
    readers = (SHARER_FMT == 0) ? 4 : 3;
    holder  = readers;
    op(holder, OP_LOAD, y);
    txd_quiet();
    for (int c = 0; c < readers; c++) begin
      tx_begin(c, 32'h100 + 32'(c));
      tx_load(c, y);
      tx_wait(c);
    end
    tx_begin(holder, 32'h200);
    tx_wait(holder);
    txd_clear();
    op(holder, OP_FLUSH, y);
    tx_wait(holder);
    txd_quiet();
    txd_expect_abort(holder, `BHN_CAUSE_CAPACITY, txd_epoch(holder),
                     "Evict from an overflowed entry");
    for (int c = 0; c < readers; c++) begin
      txd_expect_no_abort(c, "reader of an overflowed entry when another core evicts");
      tx_commit(c);
    end
    tx_commit(holder);
    foreach (env.cores[c]) tx_wait(c);
    txd_quiet();
    txd_expect_outcome(holder, 1'b0, `BHN_CAUSE_CAPACITY, "Evict from an overflowed entry");
  end
  tx_finish();
endtask

// A core that must drop a line of its live read or write set aborts its own
// transaction with cause EVICT first. The Evict then finds a stale bit.
task automatic t_self_abort_evict();
  int    a;
  line_t x;
  line_t y;
  txd_start();
  a = txd_core(0);
  for (int round = 0; round < 2; round++) begin
    string      what;
    line_data_t committed;
    x    = ln(2300 + round, 1);
    what = round ? "drop of a written line" : "drop of a read line";
    committed = env.sb.gold(x);
    txd_clear();
    txd_cnt_mark();
    tx_begin(a, 32'h10);
    if (round) tx_store(a, x);
    else tx_load(a, x);
    op(a, OP_FLUSH, x);
    tx_wait(a);
    txd_quiet();
    txd_cnt_read();
    begin
      int     index;
      longint abort_at;
      longint evict_at;
      index    = txd_find_req(a, `BHN_OP_ABORT, x);
      abort_at = (index < 0) ? -1 : txd_req_in[index].t;
      evict_at = txd_req_time(a, `BHN_OP_EVICT, x);
      if (index < 0) env.sb.error($sformatf("%s: no Abort from the core", what));
      else if (txd_req_in[index].cause != `BHN_CAUSE_EVICT)
        env.sb.error($sformatf("%s: core Abort cause %0d", what, txd_req_in[index].cause));
      if ((evict_at >= 0) && (abort_at >= 0) && (evict_at < abort_at))
        env.sb.error($sformatf(
                     "%s: Evict at %0d before the core Abort at %0d", what, evict_at, abort_at));
      if (txd_req_time(a, `BHN_OP_WRITE_BACK, x) >= 0)
        env.sb.error($sformatf("%s: the dropped line was written back", what));
    end
    txd_expect_status(a, `BHN_OP_ABORT, x, `BHN_ST_OK, what);
    txd_expect_no_abort(a, what);
    txd_expect_self(a, `BHN_CAUSE_EVICT, what);
    txd_expect_cnt(TXD_CNT_OTHER, 1, 1, what);
    txd_expect_cnt(TXD_CNT_CAPACITY, 0, 0, what);
    if (env.mem.read(x) !== committed)
      env.sb.error($sformatf("%s: memory lost the committed data", what));
  end
  tx_finish();
endtask

// ============================================================================
// Transaction table at the ports
// ============================================================================
// A TxBegin after an abort waits for the AbortAck, in either order. TxBegin,
// Commit and Abort are sent in each state of the transaction table, and their
// answers and logged errors are checked.
task automatic t_tx_begin_after_abort();
  int    a;
  int    w;
  line_t x;
  txd_start();
  a = txd_core(0);
  w = txd_core(1);

  // IDLE, where Commit fails and Abort is answered OK without an error
  txd_clear();
  env.cores[a].raw_req(`BHN_OP_COMMIT, a, 241, '0, 1'b0);
  env.cores[a].raw_req(`BHN_OP_ABORT, a, 242, 48'(`BHN_CAUSE_SELF), 1'b0);
  wait_cycles(100);
  txd_expect_status(a, `BHN_OP_COMMIT, '0, `BHN_ST_FAIL, "Commit while IDLE");
  txd_expect_status(a, `BHN_OP_ABORT, '0, `BHN_ST_OK, "Abort while IDLE");
  check_error_log_clear();

  // second TxBegin while ACTIVE
  x = ln(2400, 1);
  tx_begin(a, 32'h10);
  tx_load(a, x);
  tx_wait(a);
  txd_clear();
  env.cores[a].raw_req(`BHN_OP_TX_BEGIN, a, 243, 48'h20, 1'b0);
  wait_cycles(100);
  txd_expect_status(a, `BHN_OP_TX_BEGIN, '0, `BHN_ST_ERR, "TxBegin while ACTIVE");
  expect_error_log(`BHN_ERR_TX_STATE, a, 2'd0, "TxBegin while ACTIVE");

  // ABORTING, with the AbortAck held at the core
  env.cores[a].abort_ack_hold = 1'b1;
  txd_clear();
  op(w, OP_STORE, x);
  wait_cycles(200);
  env.cores[a].raw_req(`BHN_OP_COMMIT, a, 244, '0, 1'b0);
  wait_cycles(60);
  env.cores[a].raw_req(`BHN_OP_ABORT, a, 245, 48'(`BHN_CAUSE_SELF), 1'b0);
  wait_cycles(60);
  txd_expect_status(a, `BHN_OP_COMMIT, '0, `BHN_ST_FAIL, "Commit while ABORTING");
  txd_expect_status(a, `BHN_OP_ABORT, '0, `BHN_ST_OK, "Abort while ABORTING");
  check_error_log_clear();

  // HELD, where a TxBegin sent before the AbortAck waits for it
  // The core agent keeps its own TxBegin until its AbortAck is out, so the
  // test sends this one and its Abort itself, and tells the models of the
  // extra transaction.
  tx_commit(a);
  txd_clear();
  env.cores[a].raw_req(`BHN_OP_TX_BEGIN, a, 247, 48'h30, 1'b0);
  wait_cycles(100);
  env.cores[a].raw_req(`BHN_OP_COMMIT, a, 246, '0, 1'b0);
  wait_cycles(100);
  if (txd_comp_status(a, `BHN_OP_TX_BEGIN, '0) >= 0)
    env.sb.error("TxBegin answered while the AbortAck is still owed");
  txd_expect_status(a, `BHN_OP_COMMIT, '0, `BHN_ST_ERR, "Commit while HELD");
  expect_error_log(`BHN_ERR_TX_STATE, a, 2'd0, "Commit while HELD");
  env.cores[a].abort_ack_hold = 1'b0;
  wait_cycles(100);
  begin
    int     status;
    longint answered;
    longint ack_at;
    status = txd_answer(txd_find_req(a, `BHN_OP_TX_BEGIN, '0), answered);
    ack_at = txd_rsp_time(a, `BHN_RSP_ABORT_ACK);
    if (status != int'(`BHN_ST_OK)) env.sb.error($sformatf("held TxBegin answered %0d", status));
    else if ((ack_at < 0) || (answered <= ack_at))
      env.sb.error($sformatf("held TxBegin answered at %0d, AbortAck at %0d", answered, ack_at));
  end
  env.cores[a].raw_req(`BHN_OP_ABORT, a, 248, 48'(`BHN_CAUSE_SELF), 1'b0);
  wait_cycles(100);
  txd_expect_status(a, `BHN_OP_ABORT, '0, `BHN_ST_OK, "Abort of the held transaction");
  env.cores[a].tx.next_epoch = (env.cores[a].tx.next_epoch + 1) % 4;
  env.sb.tx.exp_other++;
  tx_begin(a, 32'h38);
  tx_load(a, ln(2401, 1));
  tx_commit(a);
  tx_wait(a);
  txd_quiet();
  txd_expect_outcome(a, 1'b1, 0, "transaction after the held TxBegin");

  // AbortAck that is not owed
  env.mesh.send_rsp(a, mk_rsp(`BHN_RSP_ABORT_ACK, a, 0, `BHN_CS_I, 1'b0, 1'b0, '0));
  wait_cycles(100);
  expect_error_log(`BHN_ERR_UNEXP_RSP, a, 2'd1, "AbortAck not owed");

  // self-abort, then a new transaction once the Abort is answered
  txd_clear();
  tx_begin(a, 32'h40);
  tx_load(a, ln(2402, 1));
  tx_abort(a);
  tx_begin(a, 32'h50);
  tx_load(a, ln(2403, 1));
  tx_commit(a);
  tx_wait(a);
  txd_quiet();
  begin
    longint abort_answered;
    longint begin_at;
    int     status;
    status   = txd_answer(txd_find_req(a, `BHN_OP_ABORT, '0), abort_answered);
    begin_at = txd_req_time(a, `BHN_OP_TX_BEGIN, '0, 1);
    if (status != int'(`BHN_ST_OK)) env.sb.error($sformatf("self-abort answered %0d", status));
    if ((begin_at >= 0) && (begin_at <= abort_answered))
      env.sb.error("TxBegin sent before the self-abort was answered");
    txd_expect_status(a, `BHN_OP_TX_BEGIN, '0, `BHN_ST_OK, "TxBegin after a self-abort");
  end
  txd_expect_outcome(a, 1'b1, 0, "transaction after a self-abort");
  tx_finish();
endtask

// ============================================================================
// Epochs
// ============================================================================
// Each transaction advances the epoch once, also when a core Abort and a
// slice abort of one transaction cross. Every Abort flit carries the epoch of
// the transaction it kills.
task automatic t_epoch_once();
  int a;
  int w;
  int first_epoch;
  int ended;
  int cross_gap[5] = '{-2, 8, 11, 14, 17};
  txd_start();
  a = txd_core(0);
  w = txd_core(1);

  // the first abort shows the epoch the slice starts from
  begin
    line_t   x;
    txd_ev_t first;
    x = ln(2500, 1);
    txd_clear();
    tx_begin(a, 32'h10);
    tx_load(a, x);
    tx_wait(a);
    op(w, OP_STORE, x);
    txd_quiet();
    tx_commit(a);
    tx_wait(a);
    if (txd_aborts_to(a, first) != 1) begin
      env.sb.error("the first transaction was not aborted");
      tx_finish();
      return;
    end
    first_epoch = int'(first.epoch);
    if (first_epoch != txd_epoch(a))
      env.sb.error($sformatf("first Abort epoch %0d, the model expects %0d", first_epoch,
                             txd_epoch(a)));
  end
  ended = 1;

  // crossing core and slice aborts, commits and plain aborts in turn
  for (int round = 0; round < 14; round++) begin
    line_t   x;
    txd_ev_t first;
    int      kind;
    int      expected_epoch;
    x              = ln(2501 + round, 1);
    kind           = round % 3;
    expected_epoch = (first_epoch + ended) % 4;
    txd_clear();
    tx_begin(a, 32'h100 + 32'(round));
    tx_load(a, x);
    tx_wait(a);
    case (kind)
      0: begin  // core Abort and slice abort cross
        int gap;
        gap = cross_gap[(round/3)%5];
        if (gap < 0) begin
          tx_abort(a);
          wait_cycles(-gap);
          op(w, OP_STORE, x);
        end else begin
          op(w, OP_STORE, x);
          wait_cycles(gap);
          tx_abort(a);
        end
      end
      1: tx_commit(a);
      default: begin
        op(w, OP_STORE, x);
        txd_quiet();
        tx_commit(a);
      end
    endcase
    tx_wait(a);
    txd_quiet();
    if (txd_epoch(a) != expected_epoch)
      env.sb.error($sformatf(
                   "round %0d: the model expects epoch %0d, the count gives %0d",
                   round,
                   txd_epoch(a),
                   expected_epoch
                   ));
    if (txd_aborts_to(a, first) > 1)
      env.sb.error($sformatf(
                   "round %0d: %0d Abort flits for one transaction", round, txd_aborts_to(a, first)
                   ));
    if ((txd_aborts_to(a, first) == 1) && (first.epoch != 2'(expected_epoch)))
      env.sb.error($sformatf(
                   "round %0d: Abort epoch %0d, expected %0d", round, first.epoch, expected_epoch));
    if ((kind == 2) && (txd_aborts_to(a, first) != 1))
      env.sb.error($sformatf("round %0d: the plain write did not abort the transaction", round));
    if (kind == 0)
      env.sb.note($sformatf(
                  "round %0d: %s",
                  round,
                  (txd_aborts_to(a, first) != 0) ? "slice abort came first" :
                                                   "core Abort came first"
                  ));
    ended++;
  end
  tx_finish();
endtask

// ============================================================================
// Abort requests the engine ignores
// ============================================================================
// Three cores write three lines that one transaction has read, in one cycle.
// Their lookups pass the pipeline back to back and each finds the core live in
// the same epoch, so the first aborts it and the engine ignores the later
// requests of that epoch. The top-level checker starts no latency record for
// an ignored request, and exactly one Abort is sent.
task automatic t_abort_ignored();
  int      a;
  int      ignored;
  int      flits;
  line_t   x       [3];
  txd_ev_t first;
  txd_start();
  a = txd_core(0);
  for (int i = 0; i < 3; i++) x[i] = ln(2700 + i, 1);

  txd_clear();
  ignored = dut_abort_ignored;
  tx_begin(a, 32'h20);
  for (int i = 0; i < 3; i++) tx_load(a, x[i]);
  tx_wait(a);
  for (int i = 0; i < 3; i++) op(txd_core(i + 1), OP_STORE, x[i]);
  txd_quiet();
  tx_commit(a);
  tx_wait(a);
  txd_quiet();

  flits = txd_aborts_to(a, first);
  if (flits != 1) env.sb.error($sformatf("%0d Abort flits for one transaction", flits));
  txd_expect_outcome(a, 1'b0, `BHN_CAUSE_CONFLICT, "transaction written by three cores");
  if ($isunknown(dut_abort_ignored) || (dut_abort_ignored < 0)) begin
    env.sb.error("the top-level checker probe is not present, so ignored requests cannot be shown");
  end else begin
    $display("abort_ignored requests ignored by the engine: %0d", dut_abort_ignored - ignored);
    if (dut_abort_ignored == ignored) env.sb.error("the engine ignored no abort request");
  end
  tx_finish();
endtask

// ============================================================================
// Abort latency
// ============================================================================
// Cycles from the arrival of the deciding request at s_req to the Abort on
// m_snp, with SNP credit and no other Abort waiting. The lookup is at least a
// cycle after the arrival, so this figure bounds the latency from the lookup
// from above. The bound checker of the top level measures from the lookup
// itself when it is present.
longint txd_latency_worst;

task automatic txd_latency_case(int victim, int requester, bit req_tx, logic [31:0] victim_ts,
                                logic [31:0] requester_ts, txd_acc_e victim_kind,
                                txd_acc_e requester_kind, line_t line, string what);
  txd_ev_t       first;
  longint        request_at;
  longint        latency;
  int            loser;
  logic    [4:0] opcode;
  txd_clear();
  tx_begin(victim, victim_ts);
  txd_access(victim, victim_kind, 1'b1, line);
  tx_wait(victim);
  if (req_tx) begin
    tx_begin(requester, requester_ts);
    tx_wait(requester);
  end
  txd_access(requester, requester_kind, req_tx, line);
  tx_wait(requester);
  txd_quiet();
  tx_commit(victim);
  if (req_tx) tx_commit(requester);
  tx_wait(victim);
  tx_wait(requester);
  txd_quiet();
  if (req_tx) opcode = (requester_kind == TXD_WR) ? `BHN_OP_TX_READ_UN : `BHN_OP_TX_READ_SH;
  else opcode = (requester_kind == TXD_WR) ? `BHN_OP_READ_UNIQUE : `BHN_OP_READ_SHARED;
  request_at = txd_req_time(requester, opcode, line);
  loser      = (txd_aborts_to(victim, first) != 0) ? victim : requester;
  if ((txd_aborts_to(loser, first) == 0) || (request_at < 0)) begin
    env.sb.error($sformatf("%s: no Abort, or the request was not seen", what));
    return;
  end
  latency = first.t - request_at;
  if (latency > txd_latency_worst) txd_latency_worst = latency;
  env.sb.note($sformatf("%s: Abort %0d cycles after the request entered s_req", what, latency));
endtask

task automatic t_abort_latency();
  int a;
  int b;
  int n;
  int probe;
  txd_start();
  a = txd_core(0);
  b = txd_core(1);
  n = 0;
  txd_latency_worst = 0;
  for (int policy = 0; policy < 2; policy++) begin
    tx_set_policy(policy[0]);
    txd_latency_case(a, b, 1'b0, 32'h10, 0, TXD_RD, TXD_WR, ln(2600 + n, 1), $sformatf(
                     "policy %0d, plain write against a reader", policy));
    n++;
    txd_latency_case(a, b, 1'b0, 32'h10, 0, TXD_WR, TXD_RD, ln(2600 + n, 1), $sformatf(
                     "policy %0d, plain read against a writer", policy));
    n++;
    txd_latency_case(a, b, 1'b1, 32'h20, 32'h10, TXD_WR, TXD_WR, ln(2600 + n, 1), $sformatf(
                     "policy %0d, older requester against a writer", policy));
    n++;
    txd_latency_case(a, b, 1'b1, 32'h10, 32'h20, TXD_RD, TXD_WR, ln(2600 + n, 1), $sformatf(
                     "policy %0d, younger requester against a reader", policy));
    n++;
  end

  // capacity eviction of a live written line
  begin
    int      set;
    line_t   x;
    line_t   y;
    txd_ev_t first;
    longint  request_at;
    set = 2650 % SETS;
    x = ln(set, 1);
    y = ln(set, 200);
    cfg.capacity = 64;
    tx_begin(a, 32'h10);
    tx_store(a, x);
    tx_wait(a);
    txd_lock_set(set, 2, 100);
    txd_clear();
    op(NUM_CORES - 1, OP_LOAD, y);
    wait_cycles(300);
    txd_unlock_all();
    tx_commit(a);
    tx_wait(a);
    txd_quiet();
    request_at = txd_req_time(NUM_CORES - 1, `BHN_OP_READ_SHARED, y);
    if ((txd_aborts_to(a, first) == 0) || (request_at < 0)) begin
      env.sb.error("capacity eviction: no Abort, or the request was not seen");
    end else begin
      if (first.t - request_at > txd_latency_worst) txd_latency_worst = first.t - request_at;
      env.sb.note($sformatf("capacity eviction: Abort %0d cycles after the miss entered s_req",
                            first.t - request_at));
    end
  end

  probe = dut_abort_latency_worst;
  if (probe >= 0) begin
    $display("abort_latency worst %0d cycles (build %0d, from the lookup, bound checker)", probe,
             BUILD);
    $display("abort_latency request arrival to Abort: worst %0d cycles", txd_latency_worst);
    if (probe > 12) env.sb.error($sformatf("Abort %0d cycles after its lookup, above 12", probe));
  end else begin
    $display(
        "abort_latency worst %0d cycles (build %0d, from request arrival at s_req; the lookup probe is not present)",
        txd_latency_worst, BUILD);
    if (txd_latency_worst > 12)
      env.sb.error($sformatf(
                   "Abort %0d cycles after the request arrived, and without the lookup probe the 12-cycle target cannot be shown",
                   txd_latency_worst
                   ));
  end
  tx_finish();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_txd(string name);
  fork
  case (name)
    "policy_matrix":          t_policy_matrix();
    "policy_nontx":           t_policy_nontx();
    "policy_change":          t_policy_change();
    "timestamp_wrap":         t_timestamp_wrap();
    "commit_abort_race":      t_commit_abort_race();
    "evict_write_set":        t_evict_write_set();
    "capacity_evict_readers": t_capacity_evict_readers();
    "overflow_spec":          t_overflow_spec();
    "overflow_reader_owner":  t_overflow_reader_owner();
    "overflow_outsider_owner": t_overflow_outsider_owner();
    "full_tracker_aborts":    t_full_tracker_aborts();
    "scrub_neighbour":        t_scrub_neighbour();
    "short_transactions":     t_short_transactions();
    "abort_late_grant":       t_abort_late_grant();
    "evict_spec_reader":      t_evict_spec_reader();
    "self_abort_evict":       t_self_abort_evict();
    "tx_begin_after_abort":   t_tx_begin_after_abort();
    "epoch_once":             t_epoch_once();
    "abort_ignored":          t_abort_ignored();
    "abort_latency":          t_abort_latency();
    default:                  run_test_dma(name);
  endcase
  join
endtask
