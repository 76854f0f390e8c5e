// ============================================================================
// bhn_tb_util.svh : testbench types, knobs, random source and flit helpers
// ============================================================================

// Lint follows class members only inside their own class, so members
// set or read through handles are reported as unused or undriven, and so are
// the flit fields a function leaves alone. Constructor arguments take the
// names of the members they set. Class files are named for the testbench.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */

typedef logic [`BHN_LINE_W-1:0] line_t;
typedef line_t line_q_t[$];
typedef logic [511:0] line_data_t;
typedef logic [`BHN_REQ_W-1:0] req_flit_t;
typedef logic [`BHN_RSP_W-1:0] rsp_flit_t;
typedef logic [`BHN_SNP_W-1:0] snp_flit_t;
typedef logic [`BHN_DAT_W-1:0] dat_flit_t;

// Cache states held by a core agent
localparam logic [1:0] CL_I = 2'd0;
localparam logic [1:0] CL_S = 2'd1;
localparam logic [1:0] CL_E = 2'd2;
localparam logic [1:0] CL_M = 2'd3;

// Operations a test hands to a core
typedef enum int {
  OP_LOAD,
  OP_STORE,
  OP_WCLEAN,
  OP_FLUSH,
  OP_TX_BEGIN,
  OP_TX_LOAD,
  OP_TX_STORE,
  OP_TX_COMMIT,
  OP_TX_ABORT
} op_kind_e;

// ============================================================================
// Random source
// ============================================================================
// A private xorshift generator keeps one seed giving the same stimulus in
// every simulator.
class bhn_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function bit [31:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function int unsigned range(int unsigned count);
    if (count == 0) return 0;
    return next() % count;
  endfunction

  function bit pct(int percent);
    if (percent <= 0) return 1'b0;
    return range(100) < percent;
  endfunction

  function line_data_t line_data();
    line_data_t data;
    for (int k = 0; k < 16; k++) data[k*32+:32] = next();
    return data;
  endfunction
endclass

// ============================================================================
// Knobs
// ============================================================================
class bhn_cfg;
  // build
  int build;
  int sharer_fmt;
  int num_cores;
  int sets;
  int ways;
  int set_w;
  int trackers;
  int slice_id;

  // mesh
  int mesh_lat            = 4;
  int credit_lat          = 1;
  int snp_depth           = 4;
  int rsp_depth           = 4;
  int dat_depth           = 4;
  int bp_req              = 0;
  int bp_rsp_in           = 0;
  int bp_dat_in           = 0;
  int bp_snp              = 0;
  int bp_rsp_out          = 0;
  int bp_dat_out          = 0;

  // memory
  int mem_lat             = 120;
  int mem_bp              = 0;
  int mem_jitter          = 0;

  // cores
  int capacity            = 8;
  int max_reads           = 2;
  int snp_delay           = 0;
  int ack_delay           = 0;
  int crd_ret_pct         = 0;

  // transactions
  int remote_lat          = 6;
  int abort_ack_delay     = 0;
  int tx_split_pct        = 0;
  int tx_remote_abort_pct = 0;
  int ts_base             = 0;

  // progress
  int wd_limit            = 20000;

  // extra REQ and RSP latency of single cores
  int req_extra[int];
  int rsp_extra[int];

  function line_t make_line(int unsigned set, int unsigned tag_value);
    line_t       line;
    int unsigned row;
    row  = set % sets;
    line = line_t'(tag_value) << (3 + set_w);
    line |= line_t'(row) << 3;
    line |= line_t'(slice_id);
    return line;
  endfunction

  function int unsigned set_of(line_t line);
    line_t row;
    row = (line >> 3) % line_t'(sets);
    return row[31:0];
  endfunction
endclass

// ============================================================================
// Flit builders
// ============================================================================
// Memory contents of a line never written since the start of the test
function automatic line_data_t init_pattern(line_t line);
  line_data_t data;
  for (int k = 0; k < 16; k++)
    data[k*32+:32] = 32'(line) * 32'h9E37_79B1 ^ (32'(k) * 32'h85EB_CA6B) ^ 32'(line >> 20);
  return data;
endfunction

function automatic req_flit_t mk_req(logic [4:0] op, int src, int tag, logic [47:0] addr,
                                     bit granted);
  req_flit_t flit;
  flit                   = '0;
  flit[`BHN_REQ_OP]      = op;
  flit[`BHN_REQ_SRC]     = 6'(src);
  flit[`BHN_REQ_TAG]     = 8'(tag);
  flit[`BHN_REQ_ADDR]    = addr;
  flit[`BHN_REQ_GRANTED] = granted;
  return flit;
endfunction

function automatic rsp_flit_t mk_rsp(logic [3:0] op, int node, int tag, logic [1:0] state, bit fwd,
                                     bit dirty, logic [47:0] addr);
  rsp_flit_t flit;
  flit                 = '0;
  flit[`BHN_RSP_OP]    = op;
  flit[`BHN_RSP_NODE]  = 6'(node);
  flit[`BHN_RSP_TAG]   = 8'(tag);
  flit[`BHN_RSP_STATE] = state;
  flit[`BHN_RSP_FWD]   = fwd;
  flit[`BHN_RSP_DIRTY] = dirty;
  flit[`BHN_RSP_ADDR]  = addr;
  return flit;
endfunction

function automatic dat_flit_t mk_dat(logic [2:0] op, int node, int tag, bit beat,
                                     logic [1:0] status, logic [1:0] state, logic [255:0] data);
  dat_flit_t flit;
  flit                  = '0;
  flit[`BHN_DAT_OP]     = op;
  flit[`BHN_DAT_NODE]   = 6'(node);
  flit[`BHN_DAT_TAG]    = 8'(tag);
  flit[`BHN_DAT_BEAT]   = beat;
  flit[`BHN_DAT_STATUS] = status;
  flit[`BHN_DAT_STATE]  = state;
  flit[`BHN_DAT_DATA]   = data;
  return flit;
endfunction

function automatic string op_name(logic [4:0] op);
  case (op)
    `BHN_OP_READ_SHARED:  return "ReadShared";
    `BHN_OP_READ_UNIQUE:  return "ReadUnique";
    `BHN_OP_UPGRADE:      return "Upgrade";
    `BHN_OP_WRITE_BACK:   return "WriteBack";
    `BHN_OP_WRITE_CLEAN:  return "WriteClean";
    `BHN_OP_EVICT:        return "Evict";
    `BHN_OP_TX_READ_SH:   return "TxReadShared";
    `BHN_OP_TX_READ_UN:   return "TxReadUnique";
    `BHN_OP_TX_REG_READ:  return "TxRegRead";
    `BHN_OP_TX_REG_WRITE: return "TxRegWrite";
    `BHN_OP_TX_BEGIN:     return "TxBegin";
    `BHN_OP_COMMIT:       return "Commit";
    `BHN_OP_ABORT:        return "Abort";
    `BHN_OP_CREDIT_RET:   return "CreditReturn";
    default:              return $sformatf("op%0h", op);
  endcase
endfunction

function automatic bit is_tx_req(logic [4:0] op);
  return (op == `BHN_OP_TX_READ_SH) || (op == `BHN_OP_TX_READ_UN) ||
         (op == `BHN_OP_TX_REG_READ) || (op == `BHN_OP_TX_REG_WRITE);
endfunction

// Write class among the requests of a core agent (Bayburt-HN Interface
// Specification, section 9.2)
function automatic bit is_write_req(logic [4:0] op);
  return (op == `BHN_OP_READ_UNIQUE) || (op == `BHN_OP_UPGRADE) ||
         (op == `BHN_OP_TX_READ_UN) || (op == `BHN_OP_TX_REG_WRITE);
endfunction

// Transaction a is older than b when ts_b - ts_a is positive as a signed
// 32-bit number. Equal timestamps go to the lower core.
function automatic bit tx_older(bit [31:0] ts_a, int core_a, bit [31:0] ts_b, int core_b);
  int signed difference;
  difference = int'(ts_b - ts_a);
  if (difference > 0) return 1'b1;
  if (difference == 0) return core_a < core_b;
  return 1'b0;
endfunction

// ============================================================================
// Directory ECC registers
// ============================================================================
localparam logic [11:0] REG_PATROL              = 12'h030;
localparam logic [11:0] REG_ECC_INJECT          = 12'h034;
localparam logic [11:0] REG_ECC_CE_INFO         = 12'h038;
localparam logic [11:0] REG_CNT_ECC_CORRECTED   = 12'h068;
localparam logic [11:0] REG_CNT_ECC_UNCORRECTED = 12'h06c;
localparam logic [11:0] REG_CNT_CONTROL         = 12'h064;

localparam logic [3:0]  ERR_DIR_UNCORR          = 4'hd;
localparam logic [3:0]  ERR_DIR_HARD            = 4'he;
localparam logic [2:0]  ERR_CHAN_DIR            = 3'd4;
localparam int          IRQ_FATAL               = 3;

// Codeword positions 0-63 are slot bits and 64-71 check bits
localparam int          ECC_CHECK_FIRST         = 64;
localparam int          ECC_CODE_BITS           = 72;

function automatic logic [31:0] ecc_inject_word(int bit0, int bit1 = 0, bit double = 1'b0,
                                                int way = 0, bit target = 1'b1, bit arm = 1'b1);
  logic [31:0] word;
  word        = '0;
  word[6:0]   = 7'(bit0);
  word[14:8]  = 7'(bit1);
  word[15]    = double;
  word[19:16] = 4'(way);
  word[20]    = target;
  word[31]    = arm;
  return word;
endfunction

// Latest corrected error as ECC_CE_INFO holds it
typedef struct {
  bit         valid;
  int         set;
  int         way;
  logic [7:0] syndrome;
  bit         hard;
} ecc_ce_info_t;

function automatic ecc_ce_info_t ecc_ce_decode(logic [31:0] word);
  ecc_ce_info_t info;
  info.valid    = word[31];
  info.set      = int'(word[10:0]);
  info.way      = int'(word[15:12]);
  info.syndrome = word[23:16];
  info.hard     = word[24];
  return info;
endfunction

// Syndrome of one flipped codeword bit. A check bit gives its own unit
// vector. The Hsiao columns of slot bits 0-55 have weight 3 and the later
// ones weight 5, in an order the test does not know, so only the weight is
// returned for those (want is zero then).
function automatic void ecc_syndrome_of(int position, output logic [7:0] want, output int weight);
  want = '0;
  if (position >= ECC_CHECK_FIRST) begin
    want   = 8'd1 << (position - ECC_CHECK_FIRST);
    weight = 1;
  end else begin
    weight = (position < 56) ? 3 : 5;
  end
endfunction

// Entry field positions of each build (Bayburt-HN Microarchitecture, section
// 6), one or two per field class, with a name for the messages. The proof
// build's format 0 slot is 73 bits, of which injection reaches bits 0-63.
typedef struct {
  int    position;
  string name;
  int    setup;
} ecc_field_t;

// Entry state before the flip
localparam int FIELD_PLAIN    = 0;
localparam int FIELD_TX_READ  = 1;
localparam int FIELD_TX_WRITE = 2;

function automatic void ecc_field_push(ref ecc_field_t fields[$], input int position,
                                       input string name, input int setup = FIELD_PLAIN);
  ecc_field_t field;
  field.position = position;
  field.name     = name;
  field.setup    = setup;
  fields.push_back(field);
endfunction

function automatic void ecc_fields_of(bhn_cfg cfg, ref ecc_field_t fields[$]);
  fields.delete();
  ecc_field_push(fields, 0, "state[0]");
  ecc_field_push(fields, 1, "state[1]");
  ecc_field_push(fields, 2, "tag low");
  if (cfg.build == 2 && cfg.sharer_fmt == 0) begin
    ecc_field_push(fields, 39, "tag high");
    ecc_field_push(fields, 40, "coarse");
    ecc_field_push(fields, 41, "pointer 0");
    ecc_field_push(fields, 58, "pointer 2 high");
    ecc_field_push(fields, 59, "ptr_valid 0", FIELD_TX_READ);
    ecc_field_push(fields, 62, "spec_rd 0", FIELD_TX_READ);
    ecc_field_push(fields, 63, "spec_rd 1", FIELD_TX_READ);
  end else if (cfg.build == 2) begin
    ecc_field_push(fields, 39, "tag high");
    ecc_field_push(fields, 40, "vector");
    ecc_field_push(fields, 44, "spec pointer 0 core", FIELD_TX_READ);
    ecc_field_push(fields, 46, "spec pointer 0 valid", FIELD_TX_READ);
    ecc_field_push(fields, 47, "spec pointer 0 epoch", FIELD_TX_READ);
    ecc_field_push(fields, 51, "spec pointer 1 valid", FIELD_TX_READ);
    ecc_field_push(fields, 54, "spec_wr", FIELD_TX_WRITE);
    ecc_field_push(fields, 55, "overflow", FIELD_TX_READ);
    ecc_field_push(fields, 63, "pad");
  end else if (cfg.sharer_fmt == 0) begin
    ecc_field_push(fields, 29, "tag high");
    ecc_field_push(fields, 30, "coarse");
    ecc_field_push(fields, 31, "pointer 0");
    ecc_field_push(fields, 48, "sharers high");
    ecc_field_push(fields, 49, "ptr_valid 0");
    ecc_field_push(fields, 52, "spec_rd 0", FIELD_TX_READ);
    ecc_field_push(fields, 55, "epoch 0", FIELD_TX_READ);
    ecc_field_push(fields, 60, "epoch 2 high", FIELD_TX_READ);
    ecc_field_push(fields, 61, "spec_wr", FIELD_TX_WRITE);
    ecc_field_push(fields, 62, "overflow", FIELD_TX_READ);
    ecc_field_push(fields, 63, "pad");
  end else begin
    ecc_field_push(fields, 30, "tag high");
    ecc_field_push(fields, 31, "vector low");
    ecc_field_push(fields, 46, "vector high");
    ecc_field_push(fields, 47, "spec pointer 0 core", FIELD_TX_READ);
    ecc_field_push(fields, 51, "spec pointer 0 valid", FIELD_TX_READ);
    ecc_field_push(fields, 52, "spec pointer 0 epoch", FIELD_TX_READ);
    ecc_field_push(fields, 58, "spec pointer 1 valid", FIELD_TX_READ);
    ecc_field_push(fields, 60, "spec pointer 1 epoch", FIELD_TX_READ);
    ecc_field_push(fields, 61, "spec_wr", FIELD_TX_WRITE);
    ecc_field_push(fields, 62, "overflow", FIELD_TX_READ);
    ecc_field_push(fields, 63, "pad");
  end
  ecc_field_push(fields, ECC_CHECK_FIRST, "check bit 0");
  ecc_field_push(fields, ECC_CODE_BITS - 1, "check bit 7");
endfunction
