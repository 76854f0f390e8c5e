// ============================================================================
// bhn_tb_cov.svh : functional cover points and their monitor
// ============================================================================

// Lint follows class members only inside their own class, so members
// set or read through handles are reported as unused or undriven, and so are
// the flit fields a function leaves alone. Constructor arguments take the
// names of the members they set. Class files are named for the testbench.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */

// ============================================================================
// Bin values
// ============================================================================
localparam int COV_STATE_INVALID   = 0;
localparam int COV_STATE_SHARED    = 1;
localparam int COV_STATE_EXCLUSIVE = 2;

localparam int COV_FORMAT_POINTER_TO_COARSE              = 0;
localparam int COV_FORMAT_OVERFLOW_SET                   = 1;
localparam int COV_FORMAT_OVERFLOW_CLEARED_BY_SCRUBBER   = 2;
localparam int COV_FORMAT_SPECULATIVE_POINTERS_EXHAUSTED = 3;

localparam int COV_CLASS_NONE                = -1;
localparam int COV_CLASS_PLAIN               = 0;
localparam int COV_CLASS_TRANSACTIONAL_READ  = 1;
localparam int COV_CLASS_TRANSACTIONAL_WRITE = 2;
localparam int COV_CLASS_DMA                 = 3;
localparam int COV_CLASS_ATOMIC              = 4;

localparam int COV_OUTCOME_WON            = 0;
localparam int COV_OUTCOME_LOST           = 1;
localparam int COV_OUTCOME_FALSE_CONFLICT = 2;

localparam int COV_CORNER_COMMIT_RACING_ABORT                   = 0;
localparam int COV_CORNER_EVICTION_IN_LIVE_WRITE_SET            = 1;
localparam int COV_CORNER_TIMESTAMP_WRAPAROUND                  = 2;
localparam int COV_CORNER_COARSE_OVERFLOW_WITH_SPECULATIVE_BITS = 3;
localparam int COV_CORNER_FULL_TRACKER_WITH_ABORTS_PENDING      = 4;

localparam int COV_RETRY_WITH_EVERY_PLACE_TAKEN = 0;
localparam int COV_RETRY_CREDIT_GRANT           = 1;
localparam int COV_RETRY_GRANTED_REQUEST        = 2;
localparam int COV_RETRY_CREDIT_RETURN          = 3;

localparam int COV_FLUSH_INVALID          = 0;
localparam int COV_FLUSH_SHARED           = 1;
localparam int COV_FLUSH_EXCLUSIVE        = 2;
localparam int COV_FLUSH_LIVE_SPECULATIVE = 3;

localparam int COV_RESET_CORE_REQUESTS = 0;
localparam int COV_RESET_TRANSACTIONS  = 1;
localparam int COV_RESET_DMA_TRANSFERS = 2;

localparam int COV_ECC_REQUEST = 0;
localparam int COV_ECC_EVICT   = 1;
localparam int COV_ECC_SCRUB   = 2;
localparam int COV_ECC_PATROL  = 3;
localparam int COV_ECC_FLUSH   = 4;
localparam int COV_ECC_SOURCES = 5;

localparam int COV_ECC_CORRECTED     = 0;
localparam int COV_ECC_UNCORRECTABLE = 1;

localparam int COV_POISON_READ_SHARED   = 0;
localparam int COV_POISON_READ_UNIQUE   = 1;
localparam int COV_POISON_UPGRADE       = 2;
localparam int COV_POISON_WRITE_BACK    = 3;
localparam int COV_POISON_WRITE_CLEAN   = 4;
localparam int COV_POISON_EVICT         = 5;
localparam int COV_POISON_TX_READ       = 6;
localparam int COV_POISON_TX_REGISTER   = 7;
localparam int COV_POISON_ATOMIC        = 8;
localparam int COV_POISON_DMA_READ      = 9;
localparam int COV_POISON_DMA_WRITE     = 10;
localparam int COV_POISON_NONE          = -1;

localparam int COV_STORE_TWO_SETS       = 0;
localparam int COV_STORE_THREE_SETS     = 1;
localparam int COV_STORE_SET_AGAIN      = 2;
localparam int COV_STORE_BESIDE_PATROL  = 3;
localparam int COV_STORE_FLIP_OVER      = 4;

// ============================================================================
// Covergroups
// ============================================================================
// Request opcode against the state of its line in the reference model when
// the request enters REQ
covergroup request_lookup with function sample (int op_value, int state_value);
  opcode: coverpoint op_value {
    bins read_shared             = {0};
    bins read_unique             = {1};
    bins upgrade                 = {2};
    bins write_back              = {3};
    bins write_clean             = {4};
    bins evict                   = {5};
    bins tx_read_shared          = {6};
    bins tx_read_unique          = {7};
    bins tx_reg_read             = {8};
    bins tx_reg_write            = {9};
    bins atomic_swap             = {10};
    bins atomic_compare_and_swap = {11};
    bins atomic_add              = {12};
    bins atomic_and              = {13};
    bins atomic_or               = {14};
    bins atomic_xor              = {15};
  }
  directory_state: coverpoint state_value {
    bins invalid   = {COV_STATE_INVALID};
    bins shared    = {COV_STATE_SHARED};
    bins exclusive = {COV_STATE_EXCLUSIVE};
  }
  opcode_by_state: cross opcode, directory_state;
endgroup

covergroup sharer_format with function sample (int change);
  transition: coverpoint change {
    bins pointer_to_coarse              = {COV_FORMAT_POINTER_TO_COARSE};
    bins overflow_set                   = {COV_FORMAT_OVERFLOW_SET};
    bins overflow_cleared_by_scrubber   = {COV_FORMAT_OVERFLOW_CLEARED_BY_SCRUBBER};
    bins speculative_pointers_exhausted = {COV_FORMAT_SPECULATIVE_POINTERS_EXHAUSTED};
  }
endgroup

covergroup conflict_decision with function sample (int policy_value, int class_value,
                                                   int outcome_value);
  policy: coverpoint policy_value {
    bins requester_wins = {0};
    bins older_wins     = {1};
  }
  requester: coverpoint class_value {
    bins plain               = {COV_CLASS_PLAIN};
    bins transactional_read  = {COV_CLASS_TRANSACTIONAL_READ};
    bins transactional_write = {COV_CLASS_TRANSACTIONAL_WRITE};
    bins dma                 = {COV_CLASS_DMA};
    bins atomic              = {COV_CLASS_ATOMIC};
  }
  outcome: coverpoint outcome_value {
    bins won            = {COV_OUTCOME_WON};
    bins lost           = {COV_OUTCOME_LOST};
    bins false_conflict = {COV_OUTCOME_FALSE_CONFLICT};
  }
  policy_by_requester_by_outcome: cross policy, requester, outcome;
endgroup

covergroup abort_cause with function sample (int cause_value);
  cause: coverpoint cause_value {
    bins none       = {0};
    bins conflict   = {1};
    bins capacity   = {2};
    bins atomic     = {3};
    bins dma        = {4};
    bins self_abort = {5};
    bins evict      = {6};
  }
endgroup

covergroup corner_case with function sample (int corner_value);
  scenario: coverpoint corner_value {
    bins commit_racing_abort                   = {COV_CORNER_COMMIT_RACING_ABORT};
    bins eviction_in_live_write_set            = {COV_CORNER_EVICTION_IN_LIVE_WRITE_SET};
    bins timestamp_wraparound                  = {COV_CORNER_TIMESTAMP_WRAPAROUND};
    bins coarse_overflow_with_speculative_bits = {COV_CORNER_COARSE_OVERFLOW_WITH_SPECULATIVE_BITS};
    bins full_tracker_with_aborts_pending      = {COV_CORNER_FULL_TRACKER_WITH_ABORTS_PENDING};
  }
endgroup

covergroup retry_grant with function sample (int step_value);
  step: coverpoint step_value {
    bins retry_with_every_place_taken = {COV_RETRY_WITH_EVERY_PLACE_TAKEN};
    bins credit_grant                 = {COV_RETRY_CREDIT_GRANT};
    bins granted_request              = {COV_RETRY_GRANTED_REQUEST};
    bins credit_return                = {COV_RETRY_CREDIT_RETURN};
  }
endgroup

covergroup dma_response with function sample (int write_value, int response_value);
  direction: coverpoint write_value {
    bins read  = {0};
    bins write = {1};
  }
  response: coverpoint response_value {
    bins okay           = {0};
    bins exclusive_okay = {1};
    bins slave_error    = {2};
    bins decode_error   = {3};
  }
  direction_by_response: cross direction, response;
endgroup

covergroup atomic_operation with function sample (int op_value, int compare_value);
  opcode: coverpoint op_value {
    bins swap             = {10};
    bins compare_and_swap = {11};
    bins add              = {12};
    bins bitwise_and      = {13};
    bins bitwise_or       = {14};
    bins bitwise_xor      = {15};
  }
  compare: coverpoint compare_value {
    bins miss = {0};
    bins hit  = {1};
  }
endgroup

covergroup flush_entry with function sample (int state_value);
  entry_state: coverpoint state_value {
    bins invalid          = {COV_FLUSH_INVALID};
    bins shared           = {COV_FLUSH_SHARED};
    bins exclusive        = {COV_FLUSH_EXCLUSIVE};
    bins live_speculative = {COV_FLUSH_LIVE_SPECULATIVE};
  }
endgroup

covergroup error_log with function sample (int code_value, int overflow_value);
  code: coverpoint code_value {
    bins bad_opcode          = {1};
    bins wrong_slice         = {2};
    bins misaligned          = {3};
    bins bad_source          = {4};
    bins not_supported       = {5};
    bins transaction_state   = {6};
    bins unexpected_response = {7};
    bins unexpected_data     = {8};
    bins memory_read         = {9};
    bins memory_write        = {10};
    bins dma                 = {11};
    bins bad_credit          = {12};
    bins directory_uncorrect = {13};
    bins directory_hard      = {14};
  }
  overflow: coverpoint overflow_value {bins raised = {1};}
endgroup

// Directory error against the lookup source that found it
covergroup directory_error with function sample (int source_value, int kind_value);
  source: coverpoint source_value {
    bins request      = {COV_ECC_REQUEST};
    bins evict        = {COV_ECC_EVICT};
    bins scrub_visit  = {COV_ECC_SCRUB};
    bins patrol_visit = {COV_ECC_PATROL};
    bins flush        = {COV_ECC_FLUSH};
  }
  kind: coverpoint kind_value {
    bins corrected     = {COV_ECC_CORRECTED};
    bins uncorrectable = {COV_ECC_UNCORRECTABLE};
  }
  source_by_kind: cross source, kind;
endgroup

// Answer to a request whose set holds a poisoned way
covergroup poisoned_answer with function sample (int class_value);
  request_class: coverpoint class_value {
    bins read_shared   = {COV_POISON_READ_SHARED};
    bins read_unique   = {COV_POISON_READ_UNIQUE};
    bins upgrade       = {COV_POISON_UPGRADE};
    bins write_back    = {COV_POISON_WRITE_BACK};
    bins write_clean   = {COV_POISON_WRITE_CLEAN};
    bins evict         = {COV_POISON_EVICT};
    bins tx_read       = {COV_POISON_TX_READ};
    bins tx_register   = {COV_POISON_TX_REGISTER};
    bins atomic        = {COV_POISON_ATOMIC};
    bins dma_read      = {COV_POISON_DMA_READ};
    bins dma_write     = {COV_POISON_DMA_WRITE};
  }
endgroup

// Requests that meet stuck rows or an armed flip over a placed error
covergroup corrected_row_store with function sample (int case_value);
  pressure: coverpoint case_value {
    bins two_stuck_sets        = {COV_STORE_TWO_SETS};
    bins three_stuck_sets      = {COV_STORE_THREE_SETS};
    bins stuck_set_again       = {COV_STORE_SET_AGAIN};
    bins request_beside_patrol = {COV_STORE_BESIDE_PATROL};
    bins flip_over_error       = {COV_STORE_FLIP_OVER};
  }
endgroup

covergroup reset_traffic with function sample (int open_value);
  in_flight: coverpoint open_value {
    bins core_requests = {COV_RESET_CORE_REQUESTS};
    bins transactions  = {COV_RESET_TRANSACTIONS};
    bins dma_transfers = {COV_RESET_DMA_TRANSFERS};
  }
endgroup

// ============================================================================
// Request seen at the ports
// ============================================================================
class bhn_cov_req;
  int          core;
  int          tag;
  logic [ 4:0] op;
  line_t       line;
  longint      t_in;
  longint      t_out;
  bit          older_wins;
  int          klass;
  bit   [63:0] true_conflict;
  bit   [63:0] overflow_only;
  bit          failed;
  bit          have_compare;
  logic [63:0] compare;
endclass

typedef struct {
  longint      t;
  logic [3:0]  cause;
  bit   [63:0] cores;
} cov_abort_t;

// ============================================================================
// Monitor and sampling
// ============================================================================
// Fed once per cycle with the flits and handshakes at the slice ports. The
// reference model supplies the line holders and the live transactional
// sets, and never the slice's own state.
class bhn_cov;
  bhn_env                env;
  bhn_cfg                cfg;
  longint                now;

  request_lookup         request_lookup_cg;
  sharer_format          sharer_format_cg;
  conflict_decision      conflict_decision_cg;
  abort_cause            abort_cause_cg;
  corner_case            corner_case_cg;
  retry_grant            retry_grant_cg;
  dma_response           dma_response_cg;
  atomic_operation       atomic_operation_cg;
  flush_entry            flush_entry_cg;
  error_log              error_log_cg;
  reset_traffic          reset_traffic_cg;
  directory_error        directory_error_cg;
  poisoned_answer        poisoned_answer_cg;
  corrected_row_store    corrected_row_store_cg;

  // Hits by point name, printed with +COVER_REPORT
  int unsigned           hits             [string];

  // Windows in cycles. A decision is judged SETTLE cycles after its request
  // ends, once every Abort it could cause has left SNP.
  localparam longint SETTLE       = 32;
  localparam longint LOSS_LEAD    = 6;
  localparam longint THREAT_LEAD  = 256;
  localparam longint RACE_WINDOW  = 24;
  localparam longint SNAPSHOT_AGE = 512;
  localparam longint HISTORY_AGE  = 8192;
  localparam longint TOGETHER     = 8;

  bhn_cov_req            open             [int];
  bhn_cov_req            settling         [$];
  int                    dbid_owner       [int];
  cov_abort_t            aborts           [$];
  bhn_cov_req            dma_reads        [int] [$];
  bhn_cov_req            dma_writes       [int] [$];
  bit                    overflowed       [line_t];
  longint                threatened       [int] [$];
  bit                    capacity_set     [int] [line_t];
  longint                capacity_at      [int];

  // Port accounting
  bit                    older_wins;
  int                    grants_owed;
  int                    grants_held;
  int                    aborts_owed;
  int                    dma_open;
  bit                    last_rst_n;
  bit          [63:0]    tx_active;

  // Flush in progress
  bit                    flush_open;
  bit                    flush_judged;

  // Directory errors. A lookup source that touched a set counts as the
  // finder of an error reported there when it is the only source that could
  // have looked up the set since the error was placed.
  longint                ecc_touch        [int] [COV_ECC_SOURCES];
  longint                ecc_placed       [int];
  longint                ecc_consumed     [int];
  bit                    ecc_marked       [int];
  longint                ecc_injected;
  bit                    ecc_inject_armed;
  longint                ecc_patrol_off;
  bit                    ecc_patrol;
  logic        [31:0]    ecc_ce_last;
  bit                    ecc_ce_moved;
  logic        [31:0]    ecc_corrected_last;
  bit                    ecc_log_uncorrectable;
  bit                    ecc_log_address_seen;
  logic        [31:0]    ecc_log_address;

  // Sets with a stuck cell, and when a request for each last entered
  bit                    ecc_stuck        [int];
  longint                stuck_entered    [int];

  // Poisoned ways, and the requests that entered while their set held one
  bit                    poisoned         [int] [int];
  int                    poison_req       [int];
  int                    poison_dma_read  [int] [$];
  int                    poison_dma_write [int] [$];

  function new(bhn_env env);
    this.env               = env;
    cfg                    = env.cfg;
    request_lookup_cg      = new;
    sharer_format_cg       = new;
    conflict_decision_cg   = new;
    abort_cause_cg         = new;
    corner_case_cg         = new;
    retry_grant_cg         = new;
    dma_response_cg        = new;
    atomic_operation_cg    = new;
    flush_entry_cg         = new;
    error_log_cg           = new;
    reset_traffic_cg       = new;
    directory_error_cg     = new;
    poisoned_answer_cg     = new;
    corrected_row_store_cg = new;
    clear();
  endfunction

  function void clear();
    open.delete();
    settling.delete();
    dbid_owner.delete();
    aborts.delete();
    dma_reads.delete();
    dma_writes.delete();
    overflowed.delete();
    threatened.delete();
    capacity_set.delete();
    capacity_at.delete();
    older_wins   = 1'b0;
    grants_owed  = 0;
    grants_held  = 0;
    aborts_owed  = 0;
    dma_open     = 0;
    tx_active    = '0;
    flush_open   = 1'b0;
    flush_judged = 1'b0;
    ecc_touch.delete();
    ecc_placed.delete();
    ecc_consumed.delete();
    ecc_marked.delete();
    ecc_stuck.delete();
    stuck_entered.delete();
    poisoned.delete();
    poison_req.delete();
    poison_dma_read.delete();
    poison_dma_write.delete();
    ecc_injected          = -1;
    ecc_inject_armed      = 1'b0;
    ecc_patrol_off        = -1;
    ecc_patrol            = 1'b0;
    ecc_ce_last           = '0;
    ecc_ce_moved          = 1'b0;
    ecc_corrected_last    = '0;
    ecc_log_uncorrectable = 1'b0;
    ecc_log_address_seen  = 1'b0;
    ecc_log_address       = '0;
  endfunction

  function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  // ==========================================================================
  // Sampling with the report names
  // ==========================================================================
  function string opcode_name(int op_value);
    string names[16] = '{
        "read_shared",
        "read_unique",
        "upgrade",
        "write_back",
        "write_clean",
        "evict",
        "tx_read_shared",
        "tx_read_unique",
        "tx_reg_read",
        "tx_reg_write",
        "atomic_swap",
        "atomic_compare_and_swap",
        "atomic_add",
        "atomic_and",
        "atomic_or",
        "atomic_xor"
    };
    return names[op_value];
  endfunction

  function void sample_lookup(int op_value, int state_value);
    string states[3] = '{"invalid", "shared", "exclusive"};
    request_lookup_cg.sample(op_value, state_value);
    hit({"request_lookup.opcode_by_state.", opcode_name(op_value), "_x_", states[state_value]});
  endfunction

  function void sample_format(int change);
    string names[4] = '{
        "pointer_to_coarse",
        "overflow_set",
        "overflow_cleared_by_scrubber",
        "speculative_pointers_exhausted"
    };
    sharer_format_cg.sample(change);
    hit({"sharer_format.transition.", names[change]});
  endfunction

  function void sample_conflict(bit policy_value, int class_value, int outcome_value);
    string policies[2] = '{"requester_wins", "older_wins"};
    string classes[5] = '{
        "plain", "transactional_read", "transactional_write", "dma", "atomic"
    };
    string outcomes[3] = '{"won", "lost", "false_conflict"};
    conflict_decision_cg.sample(int'(policy_value), class_value, outcome_value);
    hit({
        "conflict_decision.policy_by_requester_by_outcome.",
        policies[policy_value],
        "_x_",
        classes[class_value],
        "_x_",
        outcomes[outcome_value]
    });
  endfunction

  function void sample_abort(int cause_value);
    string names[7] = '{"none", "conflict", "capacity", "atomic", "dma", "self_abort", "evict"};
    abort_cause_cg.sample(cause_value);
    if (cause_value < 7) hit({"abort_cause.cause.", names[cause_value]});
  endfunction

  function void sample_corner(int corner_value);
    string names[5] = '{
        "commit_racing_abort",
        "eviction_in_live_write_set",
        "timestamp_wraparound",
        "coarse_overflow_with_speculative_bits",
        "full_tracker_with_aborts_pending"
    };
    corner_case_cg.sample(corner_value);
    hit({"corner_case.scenario.", names[corner_value]});
  endfunction

  function void sample_retry(int step_value);
    string names[4] = '{
        "retry_with_every_place_taken", "credit_grant", "granted_request", "credit_return"
    };
    retry_grant_cg.sample(step_value);
    hit({"retry_grant.step.", names[step_value]});
  endfunction

  function void sample_dma(bit write, logic [1:0] resp);
    string directions[2] = '{"read", "write"};
    string responses[4] = '{"okay", "exclusive_okay", "slave_error", "decode_error"};
    dma_response_cg.sample(int'(write), int'(resp));
    hit({"dma_response.direction_by_response.", directions[write], "_x_", responses[resp]});
  endfunction

  function void sample_atomic(logic [4:0] op, int compare_value);
    string names[6] = '{
        "swap", "compare_and_swap", "add", "bitwise_and", "bitwise_or", "bitwise_xor"
    };
    atomic_operation_cg.sample(int'(op), compare_value);
    hit({"atomic_operation.opcode.", names[int'(op)-10]});
    if (compare_value == 0) hit("atomic_operation.compare.miss");
    if (compare_value == 1) hit("atomic_operation.compare.hit");
  endfunction

  function void sample_flush(int state_value);
    string names[4] = '{"invalid", "shared", "exclusive", "live_speculative"};
    flush_entry_cg.sample(state_value);
    hit({"flush_entry.entry_state.", names[state_value]});
  endfunction

  function void sample_error(int code_value, bit overflow);
    string names[15] = '{
        "",
        "bad_opcode",
        "wrong_slice",
        "misaligned",
        "bad_source",
        "not_supported",
        "transaction_state",
        "unexpected_response",
        "unexpected_data",
        "memory_read",
        "memory_write",
        "dma",
        "bad_credit",
        "directory_uncorrect",
        "directory_hard"
    };
    error_log_cg.sample(code_value, int'(overflow));
    if ((code_value >= 1) && (code_value <= 14)) hit({"error_log.code.", names[code_value]});
    if (overflow) hit("error_log.overflow.raised");
  endfunction

  function void sample_reset(int open_value);
    string names[3] = '{"core_requests", "transactions", "dma_transfers"};
    reset_traffic_cg.sample(open_value);
    hit({"reset_traffic.in_flight.", names[open_value]});
  endfunction

  function void sample_directory_error(int source_value, int kind_value);
    string sources[5] = '{"request", "evict", "scrub_visit", "patrol_visit", "flush"};
    string kinds[2] = '{"corrected", "uncorrectable"};
    directory_error_cg.sample(source_value, kind_value);
    hit({"directory_error.source_by_kind.", sources[source_value], "_x_", kinds[kind_value]});
  endfunction

  function void sample_poisoned(int class_value);
    string names[11] = '{
        "read_shared",
        "read_unique",
        "upgrade",
        "write_back",
        "write_clean",
        "evict",
        "tx_read",
        "tx_register",
        "atomic",
        "dma_read",
        "dma_write"
    };
    poisoned_answer_cg.sample(class_value);
    hit({"poisoned_answer.request_class.", names[class_value]});
  endfunction

  function void sample_store(int case_value);
    string names[5] = '{
        "two_stuck_sets",
        "three_stuck_sets",
        "stuck_set_again",
        "request_beside_patrol",
        "flip_over_error"
    };
    corrected_row_store_cg.sample(case_value);
    hit({"corrected_row_store.pressure.", names[case_value]});
  endfunction

  function void report();
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  endfunction

  // ==========================================================================
  // Reference model views
  // ==========================================================================
  function bit live(int core);
    return env.sb.tx.live_uncommitted(core);
  endfunction

  function bit [63:0] holders(line_t line);
    return env.sb.valid_mask.exists(line) ? env.sb.valid_mask[line] : '0;
  endfunction

  function bit [63:0] owners(line_t line);
    return env.sb.own_mask.exists(line) ? env.sb.own_mask[line] : '0;
  endfunction

  function bit live_in_set(int core, line_t line, bit write_only);
    if (!live(core) || !env.sb.tx.in_set(core, line)) return 1'b0;
    return !write_only || env.sb.tx.set_write[core][line];
  endfunction

  // Cores whose live sets conflict with an access of the given class
  function bit [63:0] conflicting(int core, line_t line, int klass, bit write);
    bit [63:0] found;
    bit [63:0] own;
    found = '0;
    own   = owners(line);
    for (int c = 0; c < cfg.num_cores; c++) begin
      if (c == core) continue;
      if (write) found[c] = live_in_set(c, line, 1'b0);
      else
        found[c] = live_in_set(c, line, 1'b1) ||
                   ((klass == COV_CLASS_DMA) && own[c] && live_in_set(c, line, 1'b0));
    end
    return found;
  endfunction

  // Live cores that only overflow or a coarse group can make conflict
  function bit [63:0] overflow_candidates(int core, line_t line, bit [63:0] true_set);
    bit [63:0] found;
    found = '0;
    if (!overflowed.exists(line) && !env.sb.coarse.exists(line)) return found;
    for (int c = 0; c < cfg.num_cores; c++)
      if ((c != core) && !true_set[c] && env.sb.tx.cur.exists(c) && live(c)) found[c] = 1'b1;
    return found;
  endfunction

  function int request_class(logic [4:0] op);
    case (op)
      `BHN_OP_READ_SHARED, `BHN_OP_READ_UNIQUE, `BHN_OP_UPGRADE:
        return COV_CLASS_PLAIN;
      `BHN_OP_TX_READ_SH, `BHN_OP_TX_REG_READ:
        return COV_CLASS_TRANSACTIONAL_READ;
      `BHN_OP_TX_READ_UN, `BHN_OP_TX_REG_WRITE:
        return COV_CLASS_TRANSACTIONAL_WRITE;
      default:
        return ((op >= `BHN_OP_ATOM_SWAP) && (op <= `BHN_OP_ATOM_XOR)) ? COV_CLASS_ATOMIC :
                                                                         COV_CLASS_NONE;
    endcase
  endfunction

  // ==========================================================================
  // Cycle and reset
  // ==========================================================================
  function void clock(longint t, bit rst_n);
    now = t;
    if (!rst_n && last_rst_n) begin
      if (open.num() > 0) sample_reset(COV_RESET_CORE_REQUESTS);
      if (tx_active != 0) sample_reset(COV_RESET_TRANSACTIONS);
      if (dma_open > 0) sample_reset(COV_RESET_DMA_TRANSFERS);
    end
    if (!rst_n) clear();
    last_rst_n = rst_n;
    if (!rst_n) return;

    while ((settling.size() > 0) && (settling[0].t_out + SETTLE <= now))
      judge(settling.pop_front());
    while ((aborts.size() > 0) && (aborts[0].t + HISTORY_AGE < now)) void'(aborts.pop_front());
    foreach (threatened[c])
      while ((threatened[c].size() > 0) && (threatened[c][0] + HISTORY_AGE < now))
        void'(threatened[c].pop_front());
  endfunction

  // ==========================================================================
  // Inbound REQ
  // ==========================================================================
  function void req_in(req_flit_t flit);
    logic       [ 4:0] op;
    int                core;
    int                tag;
    logic       [47:0] addr;
    line_t             line;
    bhn_cov_req        req;
    op   = flit[`BHN_REQ_OP];
    core = int'(flit[`BHN_REQ_SRC]);
    tag  = int'(flit[`BHN_REQ_TAG]);
    addr = flit[`BHN_REQ_ADDR];
    line = addr[47:6];
    if (core >= cfg.num_cores) return;

    // grants
    if (op == `BHN_OP_CREDIT_RET) begin
      if (grants_held > 0) grants_held--;
      sample_retry(COV_RETRY_CREDIT_RETURN);
      return;
    end
    if (flit[`BHN_REQ_GRANTED] && (op <= `BHN_OP_ATOM_XOR) && (op != `BHN_OP_EVICT)) begin
      if (grants_held > 0) grants_held--;
      sample_retry(COV_RETRY_GRANTED_REQUEST);
    end

    // transaction control
    if (op == `BHN_OP_ABORT) begin
      sample_abort(int'(addr[3:0]));
      tx_active[core] = 1'b0;
    end
    if (op == `BHN_OP_TX_BEGIN) wraparound(core, addr[31:0]);
    if (op > `BHN_OP_ABORT) return;

    req                = new;
    req.core           = core;
    req.tag            = tag;
    req.op             = op;
    req.line           = line;
    req.t_in           = now;
    req.older_wins     = older_wins;
    req.klass          = COV_CLASS_NONE;
    open[core*256+tag] = req;
    if ((op > `BHN_OP_ATOM_XOR) || (addr[8:6] != 3'(cfg.slice_id))) return;
    directory_request(core * 256 + tag, op, line);
    store_request(int'(cfg.set_of(line)));

    // directory state and conflict sets
    begin
      bit [63:0] self;
      int        state_value;
      self        = 64'd1 << core;
      state_value = ((owners(line) & ~self) != 0)  ? COV_STATE_EXCLUSIVE :
                    ((holders(line) & ~self) != 0) ? COV_STATE_SHARED    : COV_STATE_INVALID;
      sample_lookup(int'(op), state_value);
    end
    req.klass = request_class(op);
    if (req.klass != COV_CLASS_NONE) begin
      bit write;
      write = (req.klass != COV_CLASS_TRANSACTIONAL_READ) && (op != `BHN_OP_READ_SHARED);
      req.true_conflict = conflicting(core, line, req.klass, write) | in_flight(core, line, write);
      if (write) req.overflow_only = overflow_candidates(core, line, req.true_conflict);
      threaten(req.true_conflict | req.overflow_only);
    end
  endfunction

  // Transactional requests of other cores already past REQ for the line,
  // which their lookups may register before this request's lookup
  function bit [63:0] in_flight(int core, line_t line, bit write);
    bit [63:0] found;
    found = '0;
    foreach (open[key]) begin
      bhn_cov_req other;
      other = open[key];
      if ((other.core == core) || (other.line != line) || !live(other.core)) continue;
      if (other.klass == COV_CLASS_TRANSACTIONAL_WRITE) found[other.core] = 1'b1;
      if ((other.klass == COV_CLASS_TRANSACTIONAL_READ) && write) found[other.core] = 1'b1;
    end
    return found;
  endfunction

  // Transactions that a request entering now may abort
  function void threaten(bit [63:0] cores);
    for (int c = 0; c < cfg.num_cores; c++) if (cores[c]) threatened[c].push_back(now);
  endfunction

  // Two live transactions whose order as unsigned timestamps differs from the
  // signed difference of Bayburt-HN Interface Specification, section 9.2
  function void wraparound(int core, bit [31:0] ts);
    foreach (env.sb.tx.cur[c]) begin
      bhn_tx_rec other;
      other = env.sb.tx.cur[c];
      if ((c == core) || (other == null) || (other.outcome != TXO_RUNNING) || (other.ts == ts))
        continue;
      if ((ts < other.ts) != tx_older(ts, core, other.ts, c)) begin
        sample_corner(COV_CORNER_TIMESTAMP_WRAPAROUND);
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Inbound RSP and DAT
  // ==========================================================================
  function void rsp_in(rsp_flit_t flit);
    logic [3:0] op;
    int         key;
    op  = flit[`BHN_RSP_OP];
    key = int'(flit[`BHN_RSP_NODE]) * 256 + int'(flit[`BHN_RSP_TAG]);
    if (op == `BHN_RSP_ABORT_ACK) begin
      if (aborts_owed > 0) aborts_owed--;
    end else if (op == `BHN_RSP_COMP_ACK) begin
      line_t line;
      line = line_t'(flit[`BHN_RSP_ADDR] >> 6);
      if (open.exists(key) && (open[key].line == line)) close(key);
      holders_changed(line);
    end
  endfunction

  function void dat_in(dat_flit_t flit);
    int                 dbid;
    bhn_cov_req         req;
    logic       [255:0] data;
    if ((flit[`BHN_DAT_OP] != `BHN_DAT_WRITE_DATA) || flit[`BHN_DAT_BEAT]) return;
    dbid = int'(flit[`BHN_DAT_TAG]);
    if (!dbid_owner.exists(dbid)) return;
    if (open.exists(dbid_owner[dbid])) begin
      data             = flit[`BHN_DAT_DATA];
      req              = open[dbid_owner[dbid]];
      req.have_compare = 1'b1;
      req.compare      = data[63:0];
    end
    dbid_owner.delete(dbid);
  endfunction

  // Holder counts after a grant, checked once its CompAck is in
  function void holders_changed(line_t line);
    bit [63:0] held;
    int        count;
    int        speculative;
    bit        holder_speculative;
    held               = holders(line);
    count              = $countones(held);
    speculative        = 0;
    holder_speculative = 1'b0;
    for (int c = 0; c < cfg.num_cores; c++) begin
      if (!live_in_set(c, line, 1'b0)) continue;
      speculative++;
      if (held[c]) holder_speculative = 1'b1;
    end
    if ((count <= 1) && (owners(line) == held)) overflowed.delete(line);
    if (cfg.sharer_fmt == 0) begin
      if (count >= 4) sample_format(COV_FORMAT_POINTER_TO_COARSE);
      if ((count >= 4) && holder_speculative) begin
        overflowed[line] = 1'b1;
        sample_format(COV_FORMAT_OVERFLOW_SET);
        sample_corner(COV_CORNER_COARSE_OVERFLOW_WITH_SPECULATIVE_BITS);
      end
    end else if (speculative >= 3) begin
      overflowed[line] = 1'b1;
      sample_format(COV_FORMAT_SPECULATIVE_POINTERS_EXHAUSTED);
      sample_format(COV_FORMAT_OVERFLOW_SET);
    end
  endfunction

  // ==========================================================================
  // Outbound SNP, RSP and DAT
  // ==========================================================================
  function void snp_out(snp_flit_t flit);
    bit    [63:0] targets;
    logic  [ 3:0] cause;
    line_t        line;
    targets = flit[`BHN_SNP_TGT];
    if (flit[`BHN_SNP_OP] == `BHN_SNP_ABORT) begin
      cov_abort_t entry;
      cause       = flit[`BHN_SNP_CAUSE];
      entry.t     = now;
      entry.cause = cause;
      entry.cores = targets;
      aborts.push_back(entry);
      aborts_owed += $countones(targets);
      tx_active &= ~targets;
      for (int c = 0; c < cfg.num_cores; c++) begin
        bit lines[line_t];
        if (!targets[c] || (cause != `BHN_CAUSE_CAPACITY)) continue;
        lines.delete();
        capacity_at[c] = now;
        if (env.sb.tx.set_write.exists(c) && live(c)) lines = env.sb.tx.set_write[c];
        capacity_set[c] = lines;
      end
      sample_abort(int'(cause));
      return;
    end
    if ((flit[`BHN_SNP_OP] != `BHN_SNP_INV) || (flit[`BHN_SNP_TAG] < 128)) return;

    // eviction snoop, from a directory victim or a flush
    line = line_t'(flit[`BHN_SNP_ADDR] >> 6);
    begin
      bit written;
      bit speculative;
      written     = 1'b0;
      speculative = 1'b0;
      for (int c = 0; c < cfg.num_cores; c++) begin
        bit recent;
        if (!targets[c]) continue;
        recent = capacity_at.exists(c) && (now - capacity_at[c] <= SNAPSHOT_AGE) &&
            capacity_set[c].exists(line);
        if (live_in_set(c, line, 1'b1) || (recent && capacity_set[c][line])) written = 1'b1;
        if (live_in_set(c, line, 1'b0) || recent) speculative = 1'b1;
      end
      if (written) sample_corner(COV_CORNER_EVICTION_IN_LIVE_WRITE_SET);
      if (flush_open && !flush_judged) begin
        flush_judged = 1'b1;
        if (speculative) sample_flush(COV_FLUSH_LIVE_SPECULATIVE);
        else if ((owners(line) & targets) != 0) sample_flush(COV_FLUSH_EXCLUSIVE);
        else sample_flush(COV_FLUSH_SHARED);
      end
    end
  endfunction

  function void rsp_out(rsp_flit_t flit);
    logic [3:0] op;
    int         key;
    op  = flit[`BHN_RSP_OP];
    key = int'(flit[`BHN_RSP_NODE]) * 256 + int'(flit[`BHN_RSP_TAG]);
    poisoned_answer_rsp(key, op, flit[`BHN_RSP_STATUS]);
    case (op)
      `BHN_RSP_RETRY_ACK: begin
        if ((grants_owed == 0) && (grants_held == 0) && (dma_open == 0)) begin
          sample_retry(COV_RETRY_WITH_EVERY_PLACE_TAKEN);
          if (aborts_owed > 0) sample_corner(COV_CORNER_FULL_TRACKER_WITH_ABORTS_PENDING);
        end
        grants_owed++;
        open.delete(key);
      end
      `BHN_RSP_CRD_GRANT: begin
        if (grants_owed > 0) grants_owed--;
        grants_held++;
        sample_retry(COV_RETRY_CREDIT_GRANT);
      end
      `BHN_RSP_COMP_DBID: begin
        if (open.exists(key) && (open[key].klass == COV_CLASS_ATOMIC))
          dbid_owner[int'(flit[`BHN_RSP_DBID])] = key;
        else if (open.exists(key)) close(key);
      end
      `BHN_RSP_COMP: begin
        if (!open.exists(key)) return;
        open[key].failed = (flit[`BHN_RSP_STATUS] == `BHN_ST_FAIL);
        if ((open[key].op == `BHN_OP_TX_BEGIN) && (flit[`BHN_RSP_STATUS] == `BHN_ST_OK))
          tx_active[open[key].core] = 1'b1;
        if (open[key].op == `BHN_OP_COMMIT) begin
          tx_active[open[key].core] = 1'b0;
          commit_race(open[key]);
        end
        close(key);
      end
      default: ;
    endcase
  endfunction

  function void dat_out(dat_flit_t flit);
    int                 key;
    bhn_cov_req         req;
    logic       [255:0] data;
    if (flit[`BHN_DAT_OP] != `BHN_DAT_COMP_DATA) return;
    key = int'(flit[`BHN_DAT_NODE]) * 256 + int'(flit[`BHN_DAT_TAG]);
    if (!flit[`BHN_DAT_BEAT]) poisoned_answer_data(key, flit[`BHN_DAT_STATUS]);
    if (!open.exists(key)) return;
    req = open[key];
    if ((req.klass == COV_CLASS_ATOMIC) && !flit[`BHN_DAT_BEAT] &&
        (flit[`BHN_DAT_STATUS] == `BHN_ST_OK)) begin
      data = flit[`BHN_DAT_DATA];
      if (req.op != `BHN_OP_ATOM_CAS) sample_atomic(req.op, -1);
      else if (req.have_compare) sample_atomic(req.op, int'(data[63:0] == req.compare));
    end
    if (flit[`BHN_DAT_BEAT]) close(key);
  endfunction

  // A Commit and an Abort of one core crossed between the core and the slice
  // when the Abort left SNP shortly before the Commit entered REQ, or before
  // it was answered
  function void commit_race(bhn_cov_req req);
    foreach (aborts[i]) begin
      if (!aborts[i].cores[req.core]) continue;
      if ((aborts[i].t >= req.t_in - RACE_WINDOW) && (aborts[i].t <= now)) begin
        sample_corner(COV_CORNER_COMMIT_RACING_ABORT);
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Conflict outcome
  // ==========================================================================
  function void close(int key);
    bhn_cov_req req;
    req = open[key];
    open.delete(key);
    req.t_out = now;

    // a policy write while the request was in progress leaves its decision
    // under either policy
    if (older_wins != req.older_wins) return;
    if ((req.klass != COV_CLASS_NONE) && ((req.true_conflict | req.overflow_only) != 0))
      settling.push_back(req);
  endfunction

  // The Aborts that left SNP from the request's entry until it settled show
  // who lost. A DMA access aborts its losers with cause DMA, any other
  // requester with cause CONFLICT.
  function void judge(bhn_cov_req req);
    bit   [63:0] aborted;
    logic [ 3:0] cause;
    cause   = (req.klass == COV_CLASS_DMA) ? `BHN_CAUSE_DMA : `BHN_CAUSE_CONFLICT;
    aborted = '0;
    foreach (aborts[i])
      if ((aborts[i].t >= req.t_in) && (aborts[i].t <= req.t_out + SETTLE) &&
          (aborts[i].cause == cause))
        aborted |= aborts[i].cores;
    if (req.failed) begin
      if ((req.klass == COV_CLASS_TRANSACTIONAL_READ) ||
          (req.klass == COV_CLASS_TRANSACTIONAL_WRITE))
        if (lost_here(req))
          sample_conflict(req.older_wins, req.klass,
                          (req.true_conflict != 0) ? COV_OUTCOME_LOST : COV_OUTCOME_FALSE_CONFLICT);
      return;
    end

    // one decision can abort true and false holders together
    if ((aborted & req.true_conflict) != 0)
      sample_conflict(req.older_wins, req.klass, COV_OUTCOME_WON);
    if ((aborted & req.overflow_only) != 0)
      sample_conflict(req.older_wins, req.klass, COV_OUTCOME_FALSE_CONFLICT);
  endfunction

  // A requester that loses gets its Abort within a few cycles of its Comp
  // FAIL. The loss is not counted when another request that entered shortly
  // before or since this one could have aborted the same transaction, because
  // the request then may have failed only because its transaction had ended.
  function bit lost_here(bhn_cov_req req);
    longint times[$];
    if (threatened.exists(req.core)) times = threatened[req.core];
    foreach (aborts[i]) begin
      if (!aborts[i].cores[req.core] || (aborts[i].cause != `BHN_CAUSE_CONFLICT)) continue;
      if ((aborts[i].t < req.t_out - LOSS_LEAD) || (aborts[i].t > req.t_out + SETTLE)) continue;
      foreach (times[k])
        if ((times[k] >= req.t_in - THREAT_LEAD) && (times[k] <= aborts[i].t)) return 1'b0;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // DMA slave
  // ==========================================================================
  function void dma_address(bit write, int id, logic [47:0] addr, bit lock);
    bhn_cov_req req;
    req            = new;
    req.core       = -1;
    req.line       = addr[47:6];
    req.t_in       = now;
    req.older_wins = older_wins;
    req.klass      = COV_CLASS_DMA;
    dma_open++;
    if (!lock && (addr[8:6] == 3'(cfg.slice_id))) directory_dma(write, id, req.line);
    if (!lock && (addr[8:6] == 3'(cfg.slice_id))) begin
      req.true_conflict = conflicting(-1, req.line, COV_CLASS_DMA, write);
      if (write) req.overflow_only = overflow_candidates(-1, req.line, req.true_conflict);
      threaten(req.true_conflict | req.overflow_only);
    end
    if (write) dma_writes[id].push_back(req);
    else dma_reads[id].push_back(req);
  endfunction

  function void dma_response_seen(bit write, int id, logic [1:0] resp);
    bhn_cov_req req;
    sample_dma(write, resp);
    poisoned_dma_answer(write, id, resp);
    if (dma_open > 0) dma_open--;
    if (write && dma_writes.exists(id) && (dma_writes[id].size() > 0))
      req = dma_writes[id].pop_front();
    else if (!write && dma_reads.exists(id) && (dma_reads[id].size() > 0))
      req = dma_reads[id].pop_front();
    if ((req == null) || (resp != 2'b00)) return;
    req.t_out = now;
    if ((req.true_conflict | req.overflow_only) != 0) settling.push_back(req);
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  function void register_access(bit write, logic [11:0] addr, logic [31:0] wdata,
                                logic [3:0] strb, logic [31:0] rdata);
    case ({addr[11:2], 2'b00})
      12'h00C: if (write && strb[0]) older_wins = wdata[0];
      12'h014: begin
        if (write && strb[3] && wdata[31]) begin
          flush_open   = 1'b1;
          flush_judged = 1'b0;
          directory_flush(int'(wdata[10:0]) % cfg.sets, int'(wdata[19:16]) % cfg.ways);
        end
      end
      12'h008: begin
        if (!write && !rdata[1] && flush_open) begin
          if (!flush_judged) sample_flush(COV_FLUSH_INVALID);
          flush_open = 1'b0;
        end
      end
      12'h020: begin
        if (!write && rdata[0]) sample_error(int'(rdata[5:2]), rdata[1]);
        if (!write && rdata[0] && (rdata[5:2] == 4'hd)) begin
          ecc_log_uncorrectable = 1'b1;
          uncorrectable_logged();
        end
      end
      12'h024: begin
        if (!write) begin
          ecc_log_address_seen = 1'b1;
          ecc_log_address      = rdata;
          uncorrectable_logged();
        end
      end
      12'h02c: begin
        if (write && strb[0] && wdata[0]) begin
          ecc_log_uncorrectable = 1'b0;
          ecc_log_address_seen  = 1'b0;
        end
      end
      12'h030: if (write && (strb[1:0] == 2'b11)) patrol_period(wdata[15:0] != 16'h0);
      12'h034: begin
        if (write && strb[3] && wdata[31]) ecc_inject_armed = 1'b1;
        if (!write && ecc_inject_armed && rdata[30] && !rdata[31]) begin
          ecc_inject_armed = 1'b0;
          ecc_injected     = now;
        end
      end
      12'h038: begin
        if (!write && rdata[31] && ((rdata != ecc_ce_last) || ecc_ce_moved))
          directory_error_found(int'(rdata[10:0]) % cfg.sets, COV_ECC_CORRECTED);
        if (!write) begin
          ecc_ce_last  = rdata;
          ecc_ce_moved = 1'b0;
        end
      end
      12'h068: begin
        if (!write && (rdata != ecc_corrected_last)) ecc_ce_moved = 1'b1;
        if (!write) ecc_corrected_last = rdata;
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Directory errors and poisoned sets
  // ==========================================================================
  // Called by a test that flips a cell of the directory arrays directly
  function void ecc_planted(int set);
    ecc_placed[set] = now;
  endfunction

  // Called by a test that holds a cell of the set's row stuck
  function void ecc_stuck_set(int set);
    ecc_stuck[set] = 1'b1;
  endfunction

  // Requests to stuck sets that enter REQ within TOGETHER cycles of each
  // other count as looked up together. A flip counts as armed over an error
  // when the set holds a stuck cell or an error that no report has named.
  function void store_request(int set);
    int together;
    if (ecc_inject_armed &&
        (ecc_stuck.exists(set) ||
         (ecc_placed.exists(set) && (!ecc_consumed.exists(set) ||
                                     (ecc_consumed[set] < ecc_placed[set])))))
      sample_store(COV_STORE_FLIP_OVER);
    if (!ecc_stuck.exists(set)) return;
    if (ecc_patrol) sample_store(COV_STORE_BESIDE_PATROL);
    if (stuck_entered.exists(set) && (now - stuck_entered[set] <= TOGETHER))
      sample_store(COV_STORE_SET_AGAIN);
    stuck_entered[set] = now;
    together = 0;
    foreach (stuck_entered[other]) if (now - stuck_entered[other] <= TOGETHER) together++;
    if (together == 2) sample_store(COV_STORE_TWO_SETS);
    if (together >= 3) sample_store(COV_STORE_THREE_SETS);
  endfunction

  function void touch(int set, int source);
    if (!ecc_touch.exists(set)) for (int k = 0; k < COV_ECC_SOURCES; k++) ecc_touch[set][k] = -1;
    ecc_touch[set][source] = now;
  endfunction

  function void directory_request(int key, logic [4:0] op, line_t line);
    int set;
    int klass;
    set = int'(cfg.set_of(line));
    touch(set, (op == `BHN_OP_EVICT) ? COV_ECC_EVICT : COV_ECC_REQUEST);
    if (is_tx_req(op)) ecc_marked[set] = 1'b1;
    if (!poisoned.exists(set) || (poisoned[set].num() == 0)) return;
    case (op)
      `BHN_OP_READ_SHARED:  klass = COV_POISON_READ_SHARED;
      `BHN_OP_READ_UNIQUE:  klass = COV_POISON_READ_UNIQUE;
      `BHN_OP_UPGRADE:      klass = COV_POISON_UPGRADE;
      `BHN_OP_WRITE_BACK:   klass = COV_POISON_WRITE_BACK;
      `BHN_OP_WRITE_CLEAN:  klass = COV_POISON_WRITE_CLEAN;
      `BHN_OP_EVICT:        klass = COV_POISON_EVICT;
      `BHN_OP_TX_READ_SH, `BHN_OP_TX_READ_UN: klass = COV_POISON_TX_READ;
      `BHN_OP_TX_REG_READ, `BHN_OP_TX_REG_WRITE: klass = COV_POISON_TX_REGISTER;
      default: klass = ((op >= `BHN_OP_ATOM_SWAP) && (op <= `BHN_OP_ATOM_XOR)) ?
                         COV_POISON_ATOMIC : COV_POISON_NONE;
    endcase
    if (klass != COV_POISON_NONE) poison_req[key] = klass;
  endfunction

  function void directory_dma(bit write, int id, line_t line);
    int set;
    set = int'(cfg.set_of(line));
    touch(set, COV_ECC_REQUEST);
    if (!poisoned.exists(set) || (poisoned[set].num() == 0)) return;
    if (write) poison_dma_write[id].push_back(1);
    else poison_dma_read[id].push_back(1);
  endfunction

  function void directory_flush(int set, int way);
    touch(set, COV_ECC_FLUSH);
    if (poisoned.exists(set)) poisoned[set].delete(way);
  endfunction

  function void patrol_period(bit on);
    if (!on && ecc_patrol) ecc_patrol_off = now;
    ecc_patrol = on;
  endfunction

  // The error answers of a miss in a poisoned set (Comp ERR, CompData ERR,
  // SLVERR), and the usual answers of a WriteBack, WriteClean or Evict
  function void poisoned_answer_rsp(int key, logic [3:0] op, logic [1:0] status);
    int klass;
    if (!poison_req.exists(key)) return;
    klass = poison_req[key];
    if (op == `BHN_RSP_RETRY_ACK) begin
      poison_req.delete(key);
      return;
    end
    if ((klass == COV_POISON_WRITE_BACK) || (klass == COV_POISON_WRITE_CLEAN)) begin
      if (op == `BHN_RSP_COMP_DBID) sample_poisoned(klass);
      if ((op == `BHN_RSP_COMP_DBID) || (op == `BHN_RSP_COMP)) poison_req.delete(key);
      return;
    end
    if (op != `BHN_RSP_COMP) return;
    if ((klass == COV_POISON_EVICT) && (status == `BHN_ST_OK)) sample_poisoned(klass);
    if ((klass != COV_POISON_EVICT) && (status == `BHN_ST_ERR)) sample_poisoned(klass);
    poison_req.delete(key);
  endfunction

  function void poisoned_answer_data(int key, logic [1:0] status);
    if (!poison_req.exists(key)) return;
    if ((poison_req[key] == COV_POISON_ATOMIC) && (status == `BHN_ST_ERR))
      sample_poisoned(COV_POISON_ATOMIC);
    poison_req.delete(key);
  endfunction

  function void poisoned_dma_answer(bit write, int id, logic [1:0] resp);
    if (write && poison_dma_write.exists(id) && (poison_dma_write[id].size() > 0)) begin
      void'(poison_dma_write[id].pop_front());
      if (resp == 2'b10) sample_poisoned(COV_POISON_DMA_WRITE);
    end
    if (!write && poison_dma_read.exists(id) && (poison_dma_read[id].size() > 0)) begin
      void'(poison_dma_read[id].pop_front());
      if (resp == 2'b10) sample_poisoned(COV_POISON_DMA_READ);
    end
  endfunction

  function void uncorrectable_logged();
    int set;
    int way;
    if (!ecc_log_uncorrectable || !ecc_log_address_seen) return;
    set = int'(ecc_log_address[15:0]) % cfg.sets;
    way = int'(ecc_log_address[19:16]) % cfg.ways;
    poisoned[set][way] = 1'b1;
    directory_error_found(set, COV_ECC_UNCORRECTABLE);
    ecc_log_uncorrectable = 1'b0;
    ecc_log_address_seen  = 1'b0;
  endfunction

  // The sources that may have looked up the set since its error was placed
  // and its last report: requests, Evicts and flushes as seen at the ports,
  // the scrubber in a set that a transactional request has marked, and patrol
  // while PATROL is not zero
  function void directory_error_found(int set, int kind_value);
    longint since;
    int     found;
    int     count;
    since = ecc_injected;
    if (ecc_placed.exists(set) && (ecc_placed[set] > since)) since = ecc_placed[set];
    if (ecc_consumed.exists(set) && (ecc_consumed[set] > since)) since = ecc_consumed[set];
    ecc_consumed[set] = now;
    count = 0;
    found = -1;
    if (ecc_touch.exists(set))
      for (int k = 0; k < COV_ECC_SOURCES; k++)
        if (ecc_touch[set][k] > since) begin
          count++;
          found = k;
        end
    if (ecc_marked.exists(set)) begin
      count++;
      found = COV_ECC_SCRUB;
    end
    if (ecc_patrol || (ecc_patrol_off > since)) begin
      count++;
      found = COV_ECC_PATROL;
    end
    if (count == 1) sample_directory_error(found, kind_value);
  endfunction
endclass
