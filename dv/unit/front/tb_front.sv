// ============================================================================
// tb_front.sv : unit testbench for ingress, egress and registers
// ============================================================================
`include "bhn_defs.vh"

module tb_front;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  localparam int NUM_CORES = 16;
  localparam int CORE_W = 4;
  localparam int TRACKERS = 24;
  localparam int SETS = 1024;
  localparam int WAYS = 8;
  localparam int SHARER_FMT = 1;
  localparam int INIT_ROWS = 16;
  localparam int ERR_PORTS = 4;
  localparam int CNT_INC_W = 5;
  localparam int SET_W = 10;
  localparam int WAY_W = 3;
  localparam int EVB_ENTRIES = 4;
  localparam int EVB_W = 2;
  localparam int MESH_DEPTH = 6;
  localparam int CREDIT_MAX = 7;
  localparam int TRAFFIC_CYCLES = 4000;
  localparam logic [2:0] SLICE = 3'd5;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
  endtask

  // ==========================================================================
  // DUT signals
  // ==========================================================================
  logic                    init_active;
  logic [            15:0] init_row;
  logic                    init_done;

  logic                    s_req_valid;
  logic [  `BHN_REQ_W-1:0] s_req_flit;
  logic                    s_req_credit;
  logic                    s_rsp_valid;
  logic [  `BHN_RSP_W-1:0] s_rsp_flit;
  logic                    s_rsp_credit;
  logic                    s_dat_valid;
  logic [  `BHN_DAT_W-1:0] s_dat_flit;
  logic                    s_dat_credit;

  logic                    trk_req_valid;
  logic                    trk_req_ready;
  logic [   `BHN_RC_W-1:0] trk_req_class;
  logic [      CORE_W-1:0] trk_req_src;
  logic [   NUM_CORES-1:0] trk_req_src_hot;
  logic [  `BHN_TAG_W-1:0] trk_req_tag;
  logic [ `BHN_ADDR_W-1:0] trk_req_addr;
  logic                    trk_req_granted;
  logic [             2:0] trk_req_atomic_op;
  logic                    crt_valid;
  logic                    crt_ready;
  logic [      CORE_W-1:0] crt_src;
  logic                    cack_valid;
  logic [      CORE_W-1:0] cack_src;
  logic [ `BHN_LINE_W-1:0] cack_line;
  logic                    txc_valid;
  logic                    txc_ready;
  logic [             4:0] txc_op;
  logic [      CORE_W-1:0] txc_src;
  logic [  `BHN_TAG_W-1:0] txc_tag;
  logic [ `BHN_ADDR_W-1:0] txc_addr;
  logic                    aack_valid;
  logic [      CORE_W-1:0] aack_src;
  logic                    evq_in_valid;
  logic                    evq_in_ready;
  logic [      CORE_W-1:0] evq_in_src;
  logic [  `BHN_TAG_W-1:0] evq_in_tag;
  logic [ `BHN_ADDR_W-1:0] evq_in_addr;
  logic                    sresp_valid;
  logic [  `BHN_RSP_W-1:0] sresp_flit;
  logic                    dat_in_valid;
  logic [  `BHN_DAT_W-1:0] dat_in_flit;
  logic                    rsp_err_valid;
  logic                    rsp_err_ready;
  logic [  `BHN_RSP_W-1:0] rsp_err_flit;
  logic                    ing_err_valid;
  logic [             3:0] ing_err_code;
  logic [ `BHN_NODE_W-1:0] ing_err_node;
  logic [             1:0] ing_err_chan;
  logic [ `BHN_ADDR_W-1:0] ing_err_addr;

  logic                    m_snp_valid;
  logic [  `BHN_SNP_W-1:0] m_snp_flit;
  logic                    m_snp_credit;
  logic                    m_rsp_valid;
  logic [  `BHN_RSP_W-1:0] m_rsp_flit;
  logic                    m_rsp_credit;
  logic                    m_dat_valid;
  logic [  `BHN_DAT_W-1:0] m_dat_flit;
  logic                    m_dat_credit;
  logic                    rsp_trk_valid;
  logic                    rsp_trk_ready;
  logic [  `BHN_RSP_W-1:0] rsp_trk_flit;
  logic                    rsp_evq_valid;
  logic                    rsp_evq_ready;
  logic [  `BHN_RSP_W-1:0] rsp_evq_flit;
  logic                    rsp_txe_valid;
  logic                    rsp_txe_ready;
  logic [  `BHN_RSP_W-1:0] rsp_txe_flit;
  logic                    snp_snp_valid;
  logic                    snp_snp_ready;
  logic [  `BHN_SNP_W-1:0] snp_snp_flit;
  logic                    snp_abt_valid;
  logic                    snp_abt_ready;
  logic [  `BHN_SNP_W-1:0] snp_abt_flit;
  logic                    dat_xfr_valid;
  logic                    dat_xfr_ready;
  logic [  `BHN_DAT_W-1:0] dat_xfr_flit;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [            11:0] paddr;
  logic [            31:0] pwdata;
  logic [             3:0] pstrb;
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    flush_start;
  logic                    flush_busy;
  logic                    flush_done;
  int                      flush_starts = 0;
  logic                    fl_valid;
  logic                    fl_ready;
  logic [       SET_W-1:0] fl_set;
  logic [       WAY_W-1:0] fl_way;
  logic                    fl_done_valid;
  logic                    fl_done_retry;
  logic                    fl_done_evict;
  logic                    evb_new_valid;
  logic [       EVB_W-1:0] evb_new_id;
  logic                    evb_end_valid;
  logic [       EVB_W-1:0] evb_end_id;
  logic [            10:0] flush_set;
  logic [             3:0] flush_way;
  logic                    older_wins;
  logic [             5:0] scrub_period;
  logic                    irq;
  logic [   ERR_PORTS-1:0] err_valid;
  logic [ 4*ERR_PORTS-1:0] err_code;
  logic [ 6*ERR_PORTS-1:0] err_node;
  logic [ 2*ERR_PORTS-1:0] err_chan;
  logic [48*ERR_PORTS-1:0] err_addr;
  logic [   ERR_PORTS-1:0] err_lost;
  logic [             2:0] tb_err_lost;
  logic [             2:0] tb_err_valid;
  logic [            11:0] tb_err_code;
  logic [            17:0] tb_err_node;
  logic [             5:0] tb_err_chan;
  logic [           143:0] tb_err_addr;
  logic [   CNT_INC_W-1:0] cnt_inc                [9];

  logic [            15:0] patrol_period;
  logic                    pat_valid;
  logic                    pat_urgent;
  logic [       SET_W-1:0] pat_set;
  logic                    pat_ready = 1'b0;
  logic                    pat_done_valid = 1'b0;
  logic                    pat_done_cancel = 1'b0;
  logic                    inj_armed;
  logic [             6:0] inj_bit0;
  logic [             6:0] inj_bit1;
  logic                    inj_double;
  logic [             3:0] inj_way;
  logic                    inj_target;
  logic                    inj_done = 1'b0;
  logic                    ecc_valid = 1'b0;
  logic [             3:0] ecc_ce_count = '0;
  logic [             3:0] ecc_ue_count = '0;
  logic                    ecc_hard = 1'b0;
  logic [       SET_W-1:0] ecc_set = '0;
  logic [       WAY_W-1:0] ecc_ce_way = '0;
  logic [             7:0] ecc_ce_syndrome = '0;
  logic [       WAY_W-1:0] ecc_ue_way = '0;


  assign err_valid = {tb_err_valid, ing_err_valid};
  assign err_lost  = {tb_err_lost, 1'b0};
  assign err_code  = {tb_err_code, ing_err_code};
  assign err_node  = {tb_err_node, ing_err_node};
  assign err_chan  = {tb_err_chan, ing_err_chan};
  assign err_addr  = {tb_err_addr, ing_err_addr};

  // ==========================================================================
  // DUT
  // ==========================================================================
  bhn_maint #(
      .INIT_ROWS  (INIT_ROWS),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .EVB_ENTRIES(EVB_ENTRIES)
  ) u_maint (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .init_row       (init_row),
      .init_done      (init_done),
      .flush_start    (flush_start),
      .flush_set      (flush_set),
      .flush_way      (flush_way),
      .flush_busy     (flush_busy),
      .flush_done     (flush_done),
      .fl_valid       (fl_valid),
      .fl_ready       (fl_ready),
      .fl_set         (fl_set),
      .fl_way         (fl_way),
      .fl_done_valid  (fl_done_valid),
      .fl_done_retry  (fl_done_retry),
      .fl_done_evict  (fl_done_evict),
      .evb_new_valid  (evb_new_valid),
      .evb_new_id     (evb_new_id),
      .evb_end_valid  (evb_end_valid),
      .evb_end_id     (evb_end_id),
      .patrol_period  (patrol_period),
      .pat_valid      (pat_valid),
      .pat_urgent     (pat_urgent),
      .pat_set        (pat_set),
      .pat_ready      (pat_ready),
      .pat_done_valid (pat_done_valid),
      .pat_done_cancel(pat_done_cancel)
  );

  bhn_ingress #(
      .NUM_CORES(NUM_CORES)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_id         (SLICE),
      .init_done        (init_done),
      .s_req_valid      (s_req_valid),
      .s_req_flit       (s_req_flit),
      .s_req_credit     (s_req_credit),
      .s_rsp_valid      (s_rsp_valid),
      .s_rsp_flit       (s_rsp_flit),
      .s_rsp_credit     (s_rsp_credit),
      .s_dat_valid      (s_dat_valid),
      .s_dat_flit       (s_dat_flit),
      .s_dat_credit     (s_dat_credit),
      .trk_req_valid    (trk_req_valid),
      .trk_req_ready    (trk_req_ready),
      .trk_req_class    (trk_req_class),
      .trk_req_src      (trk_req_src),
      .trk_req_src_hot  (trk_req_src_hot),
      .trk_req_tag      (trk_req_tag),
      .trk_req_addr     (trk_req_addr),
      .trk_req_granted  (trk_req_granted),
      .trk_req_atomic_op(trk_req_atomic_op),
      .crt_valid        (crt_valid),
      .crt_ready        (crt_ready),
      .crt_src          (crt_src),
      .cack_valid       (cack_valid),
      .cack_src         (cack_src),
      .cack_line        (cack_line),
      .txc_valid        (txc_valid),
      .txc_ready        (txc_ready),
      .txc_op           (txc_op),
      .txc_src          (txc_src),
      .txc_tag          (txc_tag),
      .txc_addr         (txc_addr),
      .aack_valid       (aack_valid),
      .aack_src         (aack_src),
      .evq_in_valid     (evq_in_valid),
      .evq_in_ready     (evq_in_ready),
      .evq_in_src       (evq_in_src),
      .evq_in_tag       (evq_in_tag),
      .evq_in_addr      (evq_in_addr),
      .sresp_valid      (sresp_valid),
      .sresp_flit       (sresp_flit),
      .dat_in_valid     (dat_in_valid),
      .dat_in_ready     (1'b1),
      .dat_in_flit      (dat_in_flit),
      .rsp_err_valid    (rsp_err_valid),
      .rsp_err_ready    (rsp_err_ready),
      .rsp_err_flit     (rsp_err_flit),
      .err_valid        (ing_err_valid),
      .err_code         (ing_err_code),
      .err_node         (ing_err_node),
      .err_chan         (ing_err_chan),
      .err_addr         (ing_err_addr)
  );

  bhn_egress #(
      .SNP_CREDIT_MAX(CREDIT_MAX),
      .RSP_CREDIT_MAX(CREDIT_MAX),
      .DAT_CREDIT_MAX(CREDIT_MAX)
  ) u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (m_snp_flit),
      .m_snp_credit (m_snp_credit),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (m_rsp_flit),
      .m_rsp_credit (m_rsp_credit),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (m_dat_flit),
      .m_dat_credit (m_dat_credit),
      .rsp_trk_valid(rsp_trk_valid),
      .rsp_trk_ready(rsp_trk_ready),
      .rsp_trk_flit (rsp_trk_flit),
      .rsp_evq_valid(rsp_evq_valid),
      .rsp_evq_ready(rsp_evq_ready),
      .rsp_evq_flit (rsp_evq_flit),
      .rsp_err_valid(rsp_err_valid),
      .rsp_err_ready(rsp_err_ready),
      .rsp_err_flit (rsp_err_flit),
      .rsp_txe_valid(rsp_txe_valid),
      .rsp_txe_ready(rsp_txe_ready),
      .rsp_txe_flit (rsp_txe_flit),
      .snp_snp_valid(snp_snp_valid),
      .snp_snp_ready(snp_snp_ready),
      .snp_snp_flit (snp_snp_flit),
      .snp_abt_valid(snp_abt_valid),
      .snp_abt_ready(snp_abt_ready),
      .snp_abt_flit (snp_abt_flit),
      .dat_xfr_valid(dat_xfr_valid),
      .dat_xfr_ready(dat_xfr_ready),
      .dat_xfr_flit (dat_xfr_flit)
  );

  bhn_regs #(
      .NUM_CORES (NUM_CORES),
      .TRACKERS  (TRACKERS),
      .SETS      (SETS),
      .WAYS      (WAYS),
      .SHARER_FMT(SHARER_FMT),
      .ERR_PORTS (ERR_PORTS)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (SLICE),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (pstrb),
      .s_apb_pprot       (3'd0),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .init_done         (init_done),
      .flush_busy        (flush_busy),
      .flush_done        (flush_done),
      .flush_start       (flush_start),
      .flush_set         (flush_set),
      .flush_way         (flush_way),
      .older_wins        (older_wins),
      .scrub_period_next (scrub_period),
      .patrol_period     (patrol_period),
      .irq               (irq),
      .inj_armed         (inj_armed),
      .inj_bit0          (inj_bit0),
      .inj_bit1          (inj_bit1),
      .inj_double        (inj_double),
      .inj_way           (inj_way),
      .inj_target        (inj_target),
      .inj_done          (inj_done),
      .ecc_valid         (ecc_valid),
      .ecc_ce_count      (ecc_ce_count),
      .ecc_ue_count      (ecc_ue_count),
      .ecc_hard          (ecc_hard),
      .ecc_set           (ecc_set),
      .ecc_ce_way        (ecc_ce_way),
      .ecc_ce_syndrome   (ecc_ce_syndrome),
      .ecc_ue_way        (ecc_ue_way),
      .err_valid         (err_valid),
      .err_lost          (err_lost),
      .err_code          (err_code),
      .err_node          (err_node),
      .err_chan          (err_chan),
      .err_addr          (err_addr),
      .cnt_fill          (cnt_inc[0][0]),
      .cnt_retry         (cnt_inc[1][0]),
      .cnt_lookup        (cnt_inc[2][0]),
      .cnt_evict         (cnt_inc[3][0]),
      .cnt_abort_conflict(cnt_inc[4]),
      .cnt_abort_capacity(cnt_inc[5]),
      .cnt_abort_other   (cnt_inc[6]),
      .cnt_false_conflict(cnt_inc[7]),
      .cnt_overflow      (cnt_inc[8][0])
  );

  // ==========================================================================
  // Traffic control
  // ==========================================================================
  bit traffic_on = 0;
  int busy_percent = 50;

  function automatic bit chance(input int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // ==========================================================================
  // Reference REQ decode
  // ==========================================================================
  typedef enum {
    TO_TRK,
    TO_EVQ,
    TO_CRT,
    TO_TXC,
    TO_CMP,
    TO_DROP
  } dest_t;

  typedef struct {
    dest_t                 dest;
    logic [`BHN_REQ_W-1:0] flit;
    logic [3:0]            code;
    logic [1:0]            status;
    logic [3:0]            request_class;
    logic [2:0]            atomic_op;
  } req_expect_t;

  function automatic req_expect_t decode_req(input logic [`BHN_REQ_W-1:0] flit);
    req_expect_t        e;
    int                 op = int'(flit[`BHN_REQ_OP]);
    int                 src = int'(flit[`BHN_REQ_SRC]);
    logic        [47:0] addr = flit[`BHN_REQ_ADDR];
    e.flit          = flit;
    e.code          = `BHN_ERR_NONE;
    e.status        = `BHN_ST_OK;
    // The four transactional requests take tracker classes 8 to 11, far
    // atomics share class 7 and carry their operation, and the others keep
    // their opcode as class.
    e.request_class = (op >= 'h06 && op <= 'h09) ? 4'(op + 2) : 4'(op);
    e.atomic_op     = 3'd0;
    if (op >= 'h0A && op <= 'h0F) begin
      e.request_class = `BHN_RC_ATOMIC;
      e.atomic_op = 3'(op - 'h0A);
    end
    if (src >= NUM_CORES) begin
      e.dest = TO_DROP;
      e.code = `BHN_ERR_BAD_SOURCE;
    end else if (op > 'h13) begin
      e.dest   = TO_CMP;
      e.code   = `BHN_ERR_BAD_OPCODE;
      e.status = `BHN_ST_ERR;
    end else if (op <= 'h0F && addr[8:6] != SLICE) begin
      e.dest   = TO_CMP;
      e.code   = `BHN_ERR_WRONG_SLICE;
      e.status = `BHN_ST_ERR;
    end else if (op >= 'h0A && op <= 'h0F && addr[2:0] != 0) begin
      e.dest   = TO_CMP;
      e.code   = `BHN_ERR_MISALIGNED;
      e.status = `BHN_ST_ERR;
    end else if (op == 'h05) begin
      e.dest = TO_EVQ;
    end else if (op == 'h13) begin
      e.dest = TO_CRT;
    end else if (op >= 'h10) begin
      e.dest = TO_TXC;
    end else begin
      e.dest = TO_TRK;
    end
    return e;
  endfunction

  function automatic logic [`BHN_REQ_W-1:0] random_req();
    logic [`BHN_REQ_W-1:0] flit;
    int pick = $urandom_range(99);
    logic [47:0] addr = {$urandom, $urandom};
    flit = '0;
    if (pick < 45) flit[`BHN_REQ_OP] = 5'($urandom_range(5));
    else if (pick < 55) flit[`BHN_REQ_OP] = 5'($urandom_range('h0F, 'h0A));
    else if (pick < 70) flit[`BHN_REQ_OP] = `BHN_OP_CREDIT_RET;
    else if (pick < 85) flit[`BHN_REQ_OP] = 5'($urandom_range('h12, 'h06));
    else flit[`BHN_REQ_OP] = 5'($urandom_range(31, 'h14));
    flit[`BHN_REQ_SRC] = chance(90) ? 6'($urandom_range(NUM_CORES - 1)) :
        6'($urandom_range(63, NUM_CORES));
    flit[`BHN_REQ_TAG] = 8'($urandom);
    if (chance(85)) addr[8:6] = SLICE;
    if (chance(50)) addr[2:0] = 3'd0;
    flit[`BHN_REQ_ADDR]    = addr;
    flit[`BHN_REQ_GRANTED] = 1'($urandom);
    return flit;
  endfunction

  // ==========================================================================
  // Mesh senders
  // ==========================================================================
  int req_credits = 0;
  int rsp_credits = 0;
  int dat_credits = 0;
  req_expect_t expected_trk[$];
  req_expect_t expected_evq[$];
  req_expect_t expected_crt[$];
  req_expect_t expected_txc[$];
  req_expect_t expected_cmp[$];
  typedef struct {
    logic [3:0]  code;
    logic [5:0]  node;
    logic [1:0]  chan;
    logic [47:0] addr;
  } error_expect_t;
  error_expect_t expected_err_req[$];
  error_expect_t expected_err_rsp[$];
  logic [`BHN_RSP_W-1:0] expected_sresp[$];
  logic [`BHN_RSP_W-1:0] expected_cack[$];
  logic [`BHN_RSP_W-1:0] expected_aack[$];
  logic [`BHN_DAT_W-1:0] expected_dat_in[$];
  bit req_credit_seen_before_init = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_credits <= 0;
      rsp_credits <= 0;
      dat_credits <= 0;
      s_req_valid <= 1'b0;
      s_rsp_valid <= 1'b0;
      s_dat_valid <= 1'b0;
    end else begin
      automatic int req_take = 0;
      automatic int rsp_take = 0;
      automatic int dat_take = 0;
      if (s_req_credit && !init_done) req_credit_seen_before_init <= 1;
      s_req_valid <= 1'b0;
      s_rsp_valid <= 1'b0;
      s_dat_valid <= 1'b0;

      if (traffic_on && req_credits > 0 && chance(busy_percent)) begin
        automatic logic [`BHN_REQ_W-1:0] flit = random_req();
        automatic req_expect_t e = decode_req(flit);
        s_req_valid <= 1'b1;
        s_req_flit  <= flit;
        req_take = 1;
        case (e.dest)
          TO_TRK:  expected_trk.push_back(e);
          TO_EVQ:  expected_evq.push_back(e);
          TO_CRT:  expected_crt.push_back(e);
          TO_TXC:  expected_txc.push_back(e);
          TO_CMP:  expected_cmp.push_back(e);
          default: ;
        endcase
        if (e.code != `BHN_ERR_NONE) begin
          expected_err_req.push_back('{e.code, flit[`BHN_REQ_SRC], 2'd0, flit[`BHN_REQ_ADDR]});
        end
      end

      if (traffic_on && rsp_credits > 0 && chance(busy_percent)) begin
        automatic logic [`BHN_RSP_W-1:0] flit = {$urandom, $urandom, $urandom};
        automatic int pick = $urandom_range(99);
        automatic int node;
        if (pick < 45) flit[`BHN_RSP_OP] = `BHN_RSP_SNP_RESP;
        else if (pick < 85) flit[`BHN_RSP_OP] = `BHN_RSP_COMP_ACK;
        else flit[`BHN_RSP_OP] = chance(50) ? `BHN_RSP_ABORT_ACK : 4'($urandom_range(7));
        flit[`BHN_RSP_NODE] = chance(92) ? 6'($urandom_range(NUM_CORES - 1)) :
            6'($urandom_range(63, NUM_CORES));
        node = int'(flit[`BHN_RSP_NODE]);
        s_rsp_valid <= 1'b1;
        s_rsp_flit  <= flit;
        rsp_take = 1;
        if (node >= NUM_CORES) begin
          expected_err_rsp.push_back('{`BHN_ERR_BAD_SOURCE, flit[`BHN_RSP_NODE], 2'd1,
                                     flit[`BHN_RSP_ADDR]});
        end else if (flit[`BHN_RSP_OP] == `BHN_RSP_SNP_RESP) begin
          expected_sresp.push_back(flit);
        end else if (flit[`BHN_RSP_OP] == `BHN_RSP_COMP_ACK) begin
          expected_cack.push_back(flit);
        end else if (flit[`BHN_RSP_OP] == `BHN_RSP_ABORT_ACK) begin
          expected_aack.push_back(flit);
        end else begin
          expected_err_rsp.push_back('{`BHN_ERR_UNEXP_RSP, flit[`BHN_RSP_NODE], 2'd1,
                                     flit[`BHN_RSP_ADDR]});
        end
      end

      if (traffic_on && dat_credits > 0 && chance(busy_percent)) begin
        automatic logic [`BHN_DAT_W-1:0] flit;
        for (int word = 0; word < 9; word++) flit[word*32+:32] = $urandom;
        s_dat_valid <= 1'b1;
        s_dat_flit  <= flit;
        dat_take = 1;
        expected_dat_in.push_back(flit);
      end

      req_credits <= req_credits + int'(s_req_credit) - req_take;
      rsp_credits <= rsp_credits + int'(s_rsp_credit) - rsp_take;
      dat_credits <= dat_credits + int'(s_dat_credit) - dat_take;
    end
  end

  // ==========================================================================
  // Ingress consumers and monitors
  // ==========================================================================
  int req_checked = 0;
  int error_seen = 0;
  int atomic_checked = 0;
  int misaligned_seen = 0;
  error_expect_t first_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_req_ready <= 1'b0;
      evq_in_ready  <= 1'b0;
      crt_ready     <= 1'b0;
      txc_ready     <= 1'b0;
    end else begin
      trk_req_ready <= chance(60);
      evq_in_ready  <= chance(60);
      crt_ready     <= chance(60);
      txc_ready     <= chance(60);

      if (txc_valid && txc_ready) begin
        if (expected_txc.size() == 0) fail("unexpected transaction control request");
        else begin
          automatic req_expect_t e = expected_txc.pop_front();
          if (txc_op != e.flit[`BHN_REQ_OP] || txc_src != CORE_W'(e.flit[`BHN_REQ_SRC]) ||
              txc_tag != e.flit[`BHN_REQ_TAG] || txc_addr != e.flit[`BHN_REQ_ADDR])
            fail($sformatf("transaction control mismatch, flit %h", e.flit));
          req_checked++;
        end
      end

      if (trk_req_valid && trk_req_ready) begin
        if (expected_trk.size() == 0) fail("unexpected tracker request");
        else begin
          automatic req_expect_t e = expected_trk.pop_front();
          if (trk_req_class != e.request_class || trk_req_src != CORE_W'(e.flit[`BHN_REQ_SRC]) ||
              trk_req_tag != e.flit[`BHN_REQ_TAG] || trk_req_addr != e.flit[`BHN_REQ_ADDR] ||
              trk_req_granted != e.flit[`BHN_REQ_GRANTED] || trk_req_atomic_op != e.atomic_op ||
              trk_req_src_hot != (NUM_CORES'(1) << trk_req_src))
            fail($sformatf("tracker request mismatch, flit %h", e.flit));
          if (e.request_class == `BHN_RC_ATOMIC) atomic_checked++;
          req_checked++;
        end
      end

      if (evq_in_valid && evq_in_ready) begin
        if (expected_evq.size() == 0) fail("unexpected Evict");
        else begin
          automatic req_expect_t e = expected_evq.pop_front();
          if (evq_in_src != CORE_W'(e.flit[`BHN_REQ_SRC]) || evq_in_tag != e.flit[`BHN_REQ_TAG] ||
              evq_in_addr != e.flit[`BHN_REQ_ADDR])
            fail($sformatf("Evict mismatch, flit %h", e.flit));
          req_checked++;
        end
      end

      if (crt_valid && crt_ready) begin
        if (expected_crt.size() == 0) fail("unexpected credit return");
        else begin
          automatic req_expect_t e = expected_crt.pop_front();
          if (crt_src != CORE_W'(e.flit[`BHN_REQ_SRC])) fail("credit return source mismatch");
          req_checked++;
        end
      end

      if (rsp_err_valid && rsp_err_ready) begin
        if (expected_cmp.size() == 0) fail("unexpected error completion");
        else begin
          automatic req_expect_t e = expected_cmp.pop_front();
          automatic logic [`BHN_RSP_W-1:0] want = '0;
          want[`BHN_RSP_OP]     = `BHN_RSP_COMP;
          want[`BHN_RSP_NODE]   = e.flit[`BHN_REQ_SRC];
          want[`BHN_RSP_TAG]    = e.flit[`BHN_REQ_TAG];
          want[`BHN_RSP_STATUS] = e.status;
          want[`BHN_RSP_ADDR]   = e.flit[`BHN_REQ_ADDR];
          if (rsp_err_flit != want)
            fail($sformatf("error completion %h, expected %h", rsp_err_flit, want));
          req_checked++;
        end
      end

      if (sresp_valid) begin
        if (expected_sresp.size() == 0) fail("unexpected SnpResp");
        else if (sresp_flit != expected_sresp.pop_front()) fail("SnpResp mismatch");
      end

      if (cack_valid) begin
        if (expected_cack.size() == 0) fail("unexpected CompAck");
        else begin
          automatic logic [`BHN_RSP_W-1:0] flit = expected_cack.pop_front();
          automatic logic [47:0] address = flit[`BHN_RSP_ADDR];
          if (cack_src != CORE_W'(flit[`BHN_RSP_NODE]) || cack_line != address[47:6])
            fail("CompAck mismatch");
        end
      end

      if (aack_valid) begin
        if (expected_aack.size() == 0) fail("unexpected AbortAck");
        else begin
          automatic logic [`BHN_RSP_W-1:0] flit = expected_aack.pop_front();
          if (aack_src != CORE_W'(flit[`BHN_RSP_NODE])) fail("AbortAck source mismatch");
        end
      end

      if (dat_in_valid) begin
        if (expected_dat_in.size() == 0) fail("unexpected DAT");
        else if (dat_in_flit != expected_dat_in.pop_front()) fail("DAT mismatch");
      end

      if (ing_err_valid) begin
        automatic error_expect_t got = '{ing_err_code, ing_err_node, ing_err_chan, ing_err_addr};
        automatic error_expect_t want;
        if (error_seen == 0) first_error = got;
        error_seen++;
        if (ing_err_code == `BHN_ERR_MISALIGNED) misaligned_seen++;
        if (ing_err_chan == 2'd0) begin
          if (expected_err_req.size() == 0) fail("unexpected REQ error");
          else begin
            want = expected_err_req.pop_front();
            if (got != want) fail($sformatf("REQ error %p, expected %p", got, want));
          end
        end else begin
          if (expected_err_rsp.size() == 0) fail("unexpected RSP error");
          else begin
            want = expected_err_rsp.pop_front();
            if (got != want) fail($sformatf("RSP error %p, expected %p", got, want));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Egress sources
  // ==========================================================================
  logic [`BHN_RSP_W-1:0] sent_rsp[$];
  logic [`BHN_SNP_W-1:0] sent_snp[$];
  logic [`BHN_DAT_W-1:0] sent_dat[$];
  int egress_offered = 0;
  int egress_taken = 0;
  int flit_serial = 0;

  function automatic logic [`BHN_RSP_W-1:0] make_rsp(input int serial);
    logic [`BHN_RSP_W-1:0] flit = {$urandom, $urandom, $urandom};
    flit[`BHN_RSP_ADDR] = 48'(serial);
    return flit;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_trk_valid <= 1'b0;
      rsp_evq_valid <= 1'b0;
      rsp_txe_valid <= 1'b0;
      snp_snp_valid <= 1'b0;
      snp_abt_valid <= 1'b0;
      dat_xfr_valid <= 1'b0;
    end else begin
      automatic int serial = flit_serial;

      // Taken flits, in grant order
      if (rsp_trk_valid && rsp_trk_ready) sent_rsp.push_back(rsp_trk_flit);
      if (rsp_evq_valid && rsp_evq_ready) sent_rsp.push_back(rsp_evq_flit);
      if (rsp_err_valid && rsp_err_ready) sent_rsp.push_back(rsp_err_flit);
      if (rsp_txe_valid && rsp_txe_ready) sent_rsp.push_back(rsp_txe_flit);
      if (snp_abt_valid && snp_abt_ready) sent_snp.push_back(snp_abt_flit);
      if (snp_snp_valid && snp_snp_ready) sent_snp.push_back(snp_snp_flit);
      if (dat_xfr_valid && dat_xfr_ready) sent_dat.push_back(dat_xfr_flit);
      egress_taken <= egress_taken + int'(rsp_trk_valid && rsp_trk_ready) +
          int'(rsp_evq_valid && rsp_evq_ready) + int'(rsp_txe_valid && rsp_txe_ready) +
          int'(snp_abt_valid && snp_abt_ready) + int'(snp_snp_valid && snp_snp_ready) +
          int'(dat_xfr_valid && dat_xfr_ready);

      // Next flit after a take
      if ((!rsp_trk_valid || rsp_trk_ready)) begin
        rsp_trk_valid <= traffic_on && chance(busy_percent / 2);
        rsp_trk_flit  <= make_rsp(serial++);
      end
      if ((!rsp_evq_valid || rsp_evq_ready)) begin
        rsp_evq_valid <= traffic_on && chance(busy_percent / 4);
        rsp_evq_flit  <= make_rsp(serial++);
      end
      if ((!rsp_txe_valid || rsp_txe_ready)) begin
        rsp_txe_valid <= traffic_on && chance(busy_percent / 4);
        rsp_txe_flit  <= make_rsp(serial++);
      end
      if ((!snp_snp_valid || snp_snp_ready)) begin
        snp_snp_valid <= traffic_on && chance(busy_percent);
        snp_snp_flit  <= {$urandom, $urandom, $urandom, $urandom, 32'(serial++)};
      end
      if ((!snp_abt_valid || snp_abt_ready)) begin
        snp_abt_valid <= traffic_on && chance(busy_percent / 5);
        snp_abt_flit  <= {$urandom, $urandom, $urandom, $urandom, 32'(serial++)};
      end
      if ((!dat_xfr_valid || dat_xfr_ready)) begin
        automatic logic [`BHN_DAT_W-1:0] flit;
        for (int word = 0; word < 9; word++) flit[word*32+:32] = $urandom;
        dat_xfr_valid <= traffic_on && chance(busy_percent);
        dat_xfr_flit  <= flit;
      end
      flit_serial <= serial;
    end
  end

  // ==========================================================================
  // Mesh receivers with credit return
  // ==========================================================================
  int snp_given = 0;
  int rsp_given = 0;
  int dat_given = 0;
  int snp_free = MESH_DEPTH;
  int rsp_free = MESH_DEPTH;
  int dat_free = MESH_DEPTH;
  int snp_out = 0;
  int rsp_out = 0;
  int dat_out = 0;
  int credit_percent = 50;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_snp_credit <= 1'b0;
      m_rsp_credit <= 1'b0;
      m_dat_credit <= 1'b0;
      snp_given <= 0;
      rsp_given <= 0;
      dat_given <= 0;
      snp_out <= 0;
      rsp_out <= 0;
      dat_out <= 0;
      snp_free <= MESH_DEPTH;
      rsp_free <= MESH_DEPTH;
      dat_free <= MESH_DEPTH;
    end else begin
      automatic bit snp_give = (snp_free > 0) && chance(credit_percent);
      automatic bit rsp_give = (rsp_free > 0) && chance(credit_percent);
      automatic bit dat_give = (dat_free > 0) && chance(credit_percent);
      m_snp_credit <= snp_give;
      m_rsp_credit <= rsp_give;
      m_dat_credit <= dat_give;

      // Slot freed on receipt
      if (m_snp_valid) begin
        if (snp_given - snp_out <= 0) fail("SNP flit without credit");
        if (sent_snp.size() == 0) fail("unexpected SNP flit");
        else if (m_snp_flit != sent_snp.pop_front()) fail("SNP flit mismatch");
      end
      if (m_rsp_valid) begin
        if (rsp_given - rsp_out <= 0) fail("RSP flit without credit");
        if (sent_rsp.size() == 0) fail("unexpected RSP flit");
        else if (m_rsp_flit != sent_rsp.pop_front()) fail("RSP flit mismatch");
      end
      if (m_dat_valid) begin
        if (dat_given - dat_out <= 0) fail("DAT flit without credit");
        if (sent_dat.size() == 0) fail("unexpected DAT flit");
        else if (m_dat_flit != sent_dat.pop_front()) fail("DAT flit mismatch");
      end
      snp_out   <= snp_out + int'(m_snp_valid);
      rsp_out   <= rsp_out + int'(m_rsp_valid);
      dat_out   <= dat_out + int'(m_dat_valid);
      snp_given <= snp_given + int'(m_snp_credit);
      rsp_given <= rsp_given + int'(m_rsp_credit);
      dat_given <= dat_given + int'(m_dat_credit);
      snp_free  <= snp_free - int'(snp_give) + int'(m_snp_valid);
      rsp_free  <= rsp_free - int'(rsp_give) + int'(m_rsp_valid);
      dat_free  <= dat_free - int'(dat_give) + int'(m_dat_valid);
    end
  end

  // ==========================================================================
  // Counter events and error ports
  // ==========================================================================
  int counter_expected[9];
  bit counters_on = 0;
  int counter_wrap_pulses = 0;

  // The four abort counters take up to NUM_CORES events in one cycle.
  function automatic bit multi_counter(input int index);
    return index >= 4 && index <= 7;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < 9; index++) cnt_inc[index] <= '0;
    end else begin
      for (int index = 0; index < 9; index++) begin
        automatic int inc = 0;
        if (counters_on && chance(30))
          inc = multi_counter(index) ? $urandom_range(NUM_CORES, 1) : 1;
        if (index == 2 && counter_wrap_pulses > 0) inc = 1;
        if (index == 4 && counter_wrap_pulses > 0) inc = NUM_CORES;
        cnt_inc[index] <= CNT_INC_W'(inc);
        counter_expected[index] += int'(cnt_inc[index]);
      end
      if (counter_wrap_pulses > 0) counter_wrap_pulses <= counter_wrap_pulses - 1;
    end
  end

  always @(posedge clk) if (flush_start) flush_starts++;

  // ==========================================================================
  // Flush lookup pipeline model
  // ==========================================================================
  // Each lookup taken into D0 answers from D3 three cycles later. The first
  // flush_retries answers ask for a retry, the last one reports the way as I
  // (flush_kind 0) or evicts it, with the insertion reported in the D3 cycle
  // (flush_kind 1) or in the next cycle (flush_kind 2). The entry then ends after
  // flush_end_delay cycles, with other entries ending around it.
  int                 flush_retries = 0;
  int                 flush_kind = 0;
  int                 flush_end_delay = 20;
  bit                 flush_hold = 0;
  int                 flush_lookups = 0;
  int                 flush_answers = 0;
  logic   [SET_W-1:0] flush_last_set;
  logic   [WAY_W-1:0] flush_last_way;
  logic   [EVB_W-1:0] flush_entry;
  longint             flush_entry_end_cycle = -1;
  longint             flush_done_cycle = -1;
  int                 flush_done_count = 0;
  int                 flush_stage                [3];
  bit                 flush_take;
  int                 flush_new_delay = -1;
  int                 flush_end_count = -1;
  int                 flush_other_end = -1;

  assign fl_ready = fl_valid && flush_take && !flush_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_take      <= 1'b0;
      fl_done_valid   <= 1'b0;
      fl_done_retry   <= 1'b0;
      fl_done_evict   <= 1'b0;
      evb_new_valid   <= 1'b0;
      evb_end_valid   <= 1'b0;
      flush_stage     <= '{0, 0, 0};
      flush_new_delay <= -1;
      flush_end_count <= -1;
    end else begin
      automatic bit answer = (flush_stage[2] != 0);
      flush_take <= chance(50);
      if (flush_done) begin
        flush_done_cycle <= cycle;
        flush_done_count <= flush_done_count + 1;
      end

      // D0 to D3
      if (fl_ready) begin
        flush_lookups++;
        flush_last_set = fl_set;
        flush_last_way = fl_way;
      end
      flush_stage <= '{int'(fl_ready), flush_stage[0], flush_stage[1]};

      fl_done_valid <= 1'b0;
      fl_done_retry <= 1'b0;
      fl_done_evict <= 1'b0;
      evb_new_valid <= 1'b0;
      evb_end_valid <= 1'b0;
      evb_new_id    <= EVB_W'($urandom);
      evb_end_id    <= EVB_W'($urandom);

      // D3 result, registered so it shows in the cycle after flush_stage[2]
      if (answer) begin
        flush_answers++;
        fl_done_valid <= 1'b1;
        if (flush_answers <= flush_retries) begin
          fl_done_retry <= 1'b1;
        end else if (flush_kind != 0) begin
          fl_done_evict <= 1'b1;
          flush_entry = EVB_W'($urandom);
          if (flush_kind == 1) begin
            evb_new_valid <= 1'b1;
            evb_new_id    <= flush_entry;
            // A stale end of the entry's previous use in the insertion cycle
            evb_end_valid <= 1'b1;
            evb_end_id    <= flush_entry;
            flush_new_delay  <= -1;
          end else begin
            flush_new_delay <= 0;
          end
          flush_end_count <= flush_end_delay;
        end
      end

      // Insertion one cycle late, and another lookup's insertion after it
      if (flush_new_delay == 0) begin
        evb_new_valid <= 1'b1;
        evb_new_id    <= flush_entry;
        flush_new_delay  <= -1;
      end else if (flush_kind == 1 && flush_end_count == flush_end_delay) begin
        evb_new_valid <= 1'b1;
        evb_new_id    <= flush_entry + 1'b1;
      end

      // Other entries end meanwhile
      if (flush_end_count > 1) begin
        flush_end_count <= flush_end_count - 1;
        if (chance(30)) begin
          evb_end_valid <= 1'b1;
          evb_end_id    <= flush_entry ^ EVB_W'($urandom_range(EVB_ENTRIES - 1, 1));
        end
      end else if (flush_end_count == 1) begin
        flush_end_count       <= -1;
        evb_end_valid         <= 1'b1;
        evb_end_id            <= flush_entry;
        flush_entry_end_cycle <= cycle + 1;
      end
    end
  end

  // Start one flush through FLUSH and wait until it is done, checking
  // STATUS.flush_busy and FLUSH.start on the way.
  task automatic run_flush(input int set, input int way, input int retries, input int kind,
                           input string name);
    logic [31:0] status;
    int lookups_before = flush_lookups;
    int done_before = flush_done_count;
    flush_retries         = retries;
    flush_kind            = kind;
    flush_answers         = 0;
    flush_end_delay       = $urandom_range(40, 8);
    flush_entry_end_cycle = -1;
    apb_write(12'h014, {1'b1, 11'd0, 4'(way), 5'd0, 11'(set)});
    apb_read(12'h008, status);
    if (status[1] !== 1'b1 && flush_done_count == done_before)
      fail($sformatf("%s: STATUS.flush_busy low right after the start", name));
    while (flush_done_count == done_before) begin
      apb_read(12'h014, status);
      if (status[31] !== 1'b1 && flush_done_count == done_before)
        fail($sformatf("%s: FLUSH.start reads 0 while the flush runs", name));
    end
    repeat (2) @(posedge clk);
    expect_reg(12'h008, 32'h1, {name, ": STATUS after the flush"});
    apb_read(12'h01C, status);
    if (status[1] !== 1'b1) fail($sformatf("%s: IRQ_STATUS[1] not set", name));
    apb_write(12'h01C, 32'h2);
    if (flush_lookups - lookups_before != retries + 1)
      fail($sformatf(
           "%s: %0d lookups, expected %0d", name, flush_lookups - lookups_before, retries + 1));
    if (flush_last_set != SET_W'(set) || flush_last_way != WAY_W'(way))
      fail($sformatf("%s: lookup of set %0d way %0d", name, flush_last_set, flush_last_way));
    if (kind != 0 && (flush_entry_end_cycle < 0 || flush_done_cycle < flush_entry_end_cycle))
      fail($sformatf(
           "%s: done in cycle %0d before the entry ended in cycle %0d",
           name,
           flush_done_cycle,
           flush_entry_end_cycle
           ));
    if (flush_done_count != done_before + 1) fail($sformatf("%s: flush done more than once", name));
  endtask

  // ==========================================================================
  // Patrol pipeline model
  // ==========================================================================
  // A taken visit leaves D3 three cycles later, cancelled at the given rate.
  int patrol_free_rate = 30;
  int patrol_cancel_rate = 0;
  int patrol_visits = 0;
  int patrol_cancels = 0;
  int patrol_offers_off = 0;
  int patrol_last_take = -1;
  int patrol_min_spacing = 1 << 30;
  bit patrol_expect_same = 0;
  logic [SET_W-1:0] patrol_last_set;
  logic [SET_W-1:0] patrol_flight_set;
  bit patrol_flight_cancel;
  int patrol_flight_age = -1;

  always @(negedge clk) begin
    pat_done_valid  = 1'b0;
    pat_done_cancel = 1'b0;
    if (!rst_n) begin
      pat_ready         = 1'b0;
      patrol_flight_age = -1;
    end else begin
      if (patrol_flight_age >= 0) begin
        patrol_flight_age++;
        if (patrol_flight_age == 3) begin
          pat_done_valid    = 1'b1;
          pat_done_cancel   = patrol_flight_cancel;
          patrol_flight_age = -1;
        end
      end
      pat_ready = pat_valid && (pat_urgent || chance(patrol_free_rate));
    end
  end

  always @(posedge clk) begin
    if (rst_n && pat_valid && patrol_period == 16'd0) patrol_offers_off++;
    if (rst_n && pat_valid && pat_ready) begin
      if (patrol_visits > 0) begin
        if (patrol_expect_same && pat_set != patrol_last_set)
          fail($sformatf("patrol set %0d after a cancel of set %0d", pat_set, patrol_last_set));
        if (!patrol_expect_same && pat_set != SET_W'(patrol_last_set + 1))
          fail($sformatf("patrol set %0d after set %0d", pat_set, patrol_last_set));
        if (int'(cycle) - patrol_last_take < patrol_min_spacing)
          patrol_min_spacing = int'(cycle) - patrol_last_take;
      end
      patrol_visits++;
      patrol_last_take     <= int'(cycle);
      patrol_last_set      <= pat_set;
      patrol_flight_set    <= pat_set;
      patrol_flight_cancel <= chance(patrol_cancel_rate);
      patrol_flight_age    <= 0;
    end
    if (pat_done_valid) begin
      patrol_expect_same <= pat_done_cancel;
      if (pat_done_cancel) patrol_cancels++;
    end
  end

  // ==========================================================================
  // APB requester
  // ==========================================================================
  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= strobe;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    read_data = prdata;
    error     = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, '0, 4'h0, data, error);
    if (error) fail($sformatf("PSLVERR on read of %h", address));
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic error;
    logic [31:0] unused;
    apb_access(1'b1, address, data, strobe, unused, error);
    if (error) fail($sformatf("PSLVERR on write of %h", address));
  endtask

  // Write, then read next cycle
  task automatic apb_write_read(input logic [11:0] write_address, input logic [31:0] data,
                                input logic [11:0] read_address, output logic [31:0] read_data);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= write_address;
    pwdata  <= data;
    pstrb   <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    if (pslverr) fail($sformatf("PSLVERR on write of %h", write_address));
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= read_address;
    pwdata  <= '0;
    pstrb   <= '0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    read_data = prdata;
    if (pslverr) fail($sformatf("PSLVERR on read of %h", read_address));
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] want, input string name);
    logic [31:0] got;
    apb_read(address, got);
    if (got !== want) fail($sformatf("%s read %h, expected %h", name, got, want));
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  // With apb_across set, an ID read starts its setup phase in the last reset
  // cycle and must complete with the right data after reset.
  task automatic do_reset(input bit apb_across = 0);
    rst_n   <= 1'b0;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= '0;
    pwdata  <= '0;
    pstrb   <= '0;
    repeat (3) @(posedge clk);
    if (apb_across) psel <= 1'b1;
    @(posedge clk);
    expected_trk.delete();
    expected_evq.delete();
    expected_crt.delete();
    expected_txc.delete();
    expected_aack.delete();
    expected_cmp.delete();
    expected_err_req.delete();
    expected_err_rsp.delete();
    expected_sresp.delete();
    expected_cack.delete();
    expected_dat_in.delete();
    sent_rsp.delete();
    sent_snp.delete();
    sent_dat.delete();
    rst_n <= 1'b1;
    if (apb_across) begin
      penable <= 1'b1;
      @(posedge clk);
      while (!pready) @(posedge clk);
      if (prdata !== 32'h4248_4E01 || pslverr) fail("ID read across reset");
      psel    <= 1'b0;
      penable <= 1'b0;
      @(posedge clk);
    end
  endtask

  task automatic check_credits_home();
    if (req_credits != 8) fail($sformatf("mesh holds %0d REQ credits, expected 8", req_credits));
    if (rsp_credits != 4) fail($sformatf("mesh holds %0d RSP credits, expected 4", rsp_credits));
    if (dat_credits != 4) fail($sformatf("mesh holds %0d DAT credits, expected 4", dat_credits));
  endtask

  task automatic check_drained();
    if (expected_txc.size())
      fail($sformatf("%0d transaction control requests left", expected_txc.size()));
    if (expected_aack.size()) fail($sformatf("%0d AbortAcks left", expected_aack.size()));
    if (expected_trk.size() || expected_evq.size() || expected_crt.size() || expected_cmp.size())
      fail($sformatf(
           "requests left: trk %0d evq %0d crt %0d cmp %0d",
           expected_trk.size(),
           expected_evq.size(),
           expected_crt.size(),
           expected_cmp.size()
           ));
    if (expected_err_req.size() || expected_err_rsp.size()) fail("error events left");
    if (expected_sresp.size() || expected_cack.size() || expected_dat_in.size())
      fail("RSP or DAT left");
    if (sent_rsp.size() || sent_snp.size() || sent_dat.size()) fail("egress flits left");
    if (rsp_trk_valid || rsp_evq_valid || rsp_txe_valid || snp_snp_valid || snp_abt_valid ||
        dat_xfr_valid || rsp_err_valid)
      fail("egress sources still valid");
  endtask

  task automatic run_traffic(input int cycles);
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
    traffic_on = 0;
    repeat (200) @(posedge clk);
  endtask

  logic [31:0] value;
  logic        error;

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    tb_err_valid = '0;
    tb_err_lost  = '0;

    // ------------------------------------------------------------------------
    // Reset, initialization and credits
    // ------------------------------------------------------------------------
    do_reset();
    expect_reg(12'h000, 32'h4248_4E01, "ID in the first cycle after reset");
    expect_reg(12'h004, {4'd0, SLICE, 1'b1, 4'd10, 4'd3, 8'd24, 8'd16}, "BUILD");
    wait (init_done);
    repeat (20) @(posedge clk);
    if (req_credit_seen_before_init) fail("REQ credit before init_done");
    check_credits_home();
    expect_reg(12'h008, 32'h1, "STATUS");

    // ------------------------------------------------------------------------
    // Register reset values and access
    // ------------------------------------------------------------------------
    expect_reg(12'h00C, 32'h0, "POLICY");
    expect_reg(12'h010, 32'h0, "SCRUB");
    expect_reg(12'h014, 32'h0, "FLUSH");
    expect_reg(12'h018, 32'h0, "IRQ_ENABLE");
    expect_reg(12'h01C, 32'h0, "IRQ_STATUS");
    expect_reg(12'h020, 32'h0, "ERR_INFO");
    for (int offset = 'h40; offset <= 'h60; offset += 4) expect_reg(12'(offset), 32'h0, "counter");
    apb_write(12'h00C, 32'hFFFF_FFFF);
    expect_reg(12'h00C, 32'h1, "POLICY");
    if (!older_wins) fail("older_wins not driven");
    apb_write(12'h00C, 32'h0, 4'h0);
    expect_reg(12'h00C, 32'h1, "POLICY after strobe-less write");
    apb_write(12'h010, 32'hFFFF_FFFF);
    expect_reg(12'h010, 32'h3F, "SCRUB");
    apb_write(12'h014, 32'h0003_0123, 4'b0101);
    expect_reg(12'h014, 32'h0003_0023, "FLUSH byte strobes");
    flush_hold <= 1;
    apb_write(12'h014, 32'h800F_07FF);
    expect_reg(12'h014, 32'h8007_03FF, "FLUSH masked to the build, busy");
    if (flush_starts != 1) fail("FLUSH start gave no flush_start pulse");
    repeat (10) @(posedge clk);
    apb_write(12'h014, 32'h8001_0001);
    expect_reg(12'h014, 32'h8007_03FF, "FLUSH while busy");
    if (flush_starts != 1) fail("FLUSH start accepted while busy");
    expect_reg(12'h008, 32'h3, "STATUS while flushing");
    flush_hold <= 0;
    wait (flush_done_count == 1);
    repeat (2) @(posedge clk);
    if (flush_lookups != 1 || flush_last_set != 10'h3FF || flush_last_way != 3'h7)
      fail("flush lookup of the masked set and way");
    expect_reg(12'h01C, 32'h2, "IRQ_STATUS after flush done");
    expect_reg(12'h008, 32'h1, "STATUS after flush done");
    apb_write(12'h01C, 32'h2, 4'h0);
    expect_reg(12'h01C, 32'h2, "IRQ_STATUS after strobe-less clear");
    apb_write(12'h01C, 32'h2);
    expect_reg(12'h01C, 32'h0, "IRQ_STATUS after clear");
    apb_access(1'b0, 12'h03C, '0, '0, value, error);
    if (!error) fail("no PSLVERR on unmapped read");
    apb_access(1'b1, 12'h7FC, 32'h1, 4'hF, value, error);
    if (!error) fail("no PSLVERR on unmapped write");
    expect_reg(12'h003, 32'h4248_4E01, "ID at a byte offset");

    // ------------------------------------------------------------------------
    // Directory ECC registers
    // ------------------------------------------------------------------------
    expect_reg(12'h030, 32'h0, "PATROL");
    expect_reg(12'h034, 32'h0, "ECC_INJECT");
    expect_reg(12'h038, 32'h0, "ECC_CE_INFO");
    expect_reg(12'h068, 32'h0, "CNT_ECC_CORRECTED");
    expect_reg(12'h06C, 32'h0, "CNT_ECC_UNCORRECTED");
    apb_write(12'h030, 32'hFFFF_1234, 4'b0001);
    expect_reg(12'h030, 32'h0000_0034, "PATROL low byte");
    apb_write(12'h030, 32'hFFFF_ABCD);
    expect_reg(12'h030, 32'h0000_ABCD, "PATROL");
    if (patrol_period !== 16'hABCD) fail("patrol_period not driven");
    apb_write(12'h030, 32'h0);

    // Injection fields, arming and done
    apb_write(12'h034, 32'h001F_BF7F, 4'b0111);
    expect_reg(12'h034, 32'h001F_BF7F, "ECC_INJECT fields");
    if (inj_armed || inj_bit0 !== 7'h7F || inj_bit1 !== 7'h3F || !inj_double ||
        inj_way !== 4'hF || !inj_target)
      fail("injection fields not driven");
    apb_write(12'h034, 32'hFFE0_0A05);
    expect_reg(12'h034, 32'h8000_0A05, "ECC_INJECT armed");
    if (!inj_armed || inj_bit0 !== 7'h05 || inj_bit1 !== 7'h0A || inj_double || inj_way !== 4'h0 ||
        inj_target)
      fail("armed injection not driven");
    repeat (3) @(posedge clk);
    expect_reg(12'h034, 32'h8000_0A05, "ECC_INJECT held armed");
    @(negedge clk);
    inj_done = 1'b1;
    @(negedge clk);
    inj_done = 1'b0;
    if (inj_armed) fail("injection still armed after it was applied");
    expect_reg(12'h034, 32'h4000_0A05, "ECC_INJECT done");
    @(negedge clk);
    inj_done = 1'b1;
    @(negedge clk);
    inj_done = 1'b0;
    expect_reg(12'h034, 32'h4000_0A05, "ECC_INJECT after a flip while disarmed");
    apb_write(12'h034, 32'h8000_0003);
    expect_reg(12'h034, 32'h8000_0003, "ECC_INJECT armed again clears done");
    apb_write(12'h034, 32'h0000_0003);
    expect_reg(12'h034, 32'h0000_0003, "ECC_INJECT disarmed by a write");

    // Corrected, hard and uncorrectable events
    apb_write(12'h02C, 32'h1);
    apb_write(12'h01C, 32'hF);
    @(negedge clk);
    ecc_valid       = 1'b1;
    ecc_ce_count    = 4'd3;
    ecc_set         = SET_W'(10'h2A5);
    ecc_ce_way      = WAY_W'(3'd6);
    ecc_ce_syndrome = 8'h8C;
    @(negedge clk);
    ecc_valid = 1'b0;
    repeat (4) @(posedge clk);
    expect_reg(12'h068, 32'd3, "CNT_ECC_CORRECTED");
    expect_reg(12'h038, 32'h808C_62A5, "ECC_CE_INFO");
    expect_reg(12'h020, 32'h0, "ERR_INFO after corrected errors");
    expect_reg(12'h01C, 32'h0, "IRQ_STATUS after corrected errors");
    @(negedge clk);
    ecc_valid       = 1'b1;
    ecc_ce_count    = 4'd1;
    ecc_hard        = 1'b1;
    ecc_set         = SET_W'(10'h011);
    ecc_ce_way      = WAY_W'(3'd2);
    ecc_ce_syndrome = 8'h13;
    @(negedge clk);
    ecc_valid       = 1'b1;
    ecc_ce_count    = 4'd2;
    ecc_ue_count    = 4'd8;
    ecc_hard        = 1'b0;
    ecc_set         = SET_W'(10'h3C3);
    ecc_ce_way      = WAY_W'(3'd1);
    ecc_ce_syndrome = 8'h29;
    ecc_ue_way      = WAY_W'(3'd0);
    @(negedge clk);
    ecc_valid    = 1'b0;
    ecc_ce_count = '0;
    ecc_ue_count = '0;
    repeat (4) @(posedge clk);
    expect_reg(12'h068, 32'd6, "CNT_ECC_CORRECTED, every way");
    expect_reg(12'h06C, 32'd8, "CNT_ECC_UNCORRECTED, every way");
    expect_reg(12'h038, 32'h8029_13C3, "ECC_CE_INFO, latest event");
    expect_reg(12'h020, {17'd0, 3'd4, 6'd0, 4'hE, 1'b1, 1'b1}, "ERR_INFO of a hard error");
    expect_reg(12'h024, 32'h0002_0011, "ERR_ADDR_LO of a hard error");
    expect_reg(12'h01C, 32'h9, "IRQ_STATUS after an uncorrectable error");
    apb_write(12'h02C, 32'h1);
    apb_write(12'h01C, 32'hF);

    // Hard and uncorrectable in one lookup, next to a port error
    @(negedge clk);
    ecc_valid    = 1'b1;
    ecc_ce_count = 4'd1;
    ecc_ue_count = 4'd2;
    ecc_hard     = 1'b1;
    ecc_set      = SET_W'(10'h101);
    ecc_ce_way   = WAY_W'(3'd3);
    ecc_ue_way   = WAY_W'(3'd5);
    @(negedge clk);
    ecc_valid    = 1'b0;
    ecc_ce_count = '0;
    ecc_ue_count = '0;
    ecc_hard     = 1'b0;
    repeat (4) @(posedge clk);
    expect_reg(12'h020, {17'd0, 3'd4, 6'd0, 4'hD, 1'b0, 1'b1}, "ERR_INFO, uncorrectable first");
    expect_reg(12'h024, 32'h0005_0101, "ERR_ADDR_LO, lowest uncorrectable way");
    apb_write(12'h02C, 32'h1);
    @(negedge clk);
    ecc_valid    = 1'b1;
    ecc_ue_count = 4'd1;
    tb_err_valid = 3'b001;
    tb_err_code  = {8'd0, `BHN_ERR_AXI_READ};
    tb_err_node  = '0;
    tb_err_chan  = {4'd0, 2'd3};
    tb_err_addr  = {96'd0, 48'h40};
    @(negedge clk);
    ecc_valid    = 1'b0;
    ecc_ue_count = '0;
    tb_err_valid = 3'b000;
    repeat (4) @(posedge clk);
    expect_reg(12'h020, {17'd0, 3'd3, 6'd0, `BHN_ERR_AXI_READ, 1'b1, 1'b1},
               "ERR_INFO, port error ahead of a directory error in one cycle");
    apb_write(12'h01C, 32'h8);
    expect_reg(12'h01C, 32'h1, "IRQ_STATUS after clearing fatal");
    apb_write(12'h064, 32'h1);
    expect_reg(12'h068, 32'd0, "CNT_ECC_CORRECTED cleared");
    expect_reg(12'h06C, 32'd0, "CNT_ECC_UNCORRECTED cleared");
    expect_reg(12'h038, 32'h8129_3101, "ECC_CE_INFO kept by a counter clear");
    apb_write(12'h02C, 32'h1);
    apb_write(12'h01C, 32'hF);

    // Patrol: short period counts as 64, cancelled set offered again
    patrol_cancel_rate = 25;
    apb_write(12'h030, 32'd5);
    repeat (64 * 40) @(posedge clk);
    apb_write(12'h030, 32'd0);
    repeat (10) @(posedge clk);
    patrol_offers_off = 0;
    repeat (300) @(posedge clk);
    if (patrol_offers_off != 0) fail("patrol offered a visit with PATROL zero");
    if (patrol_visits < 30 || patrol_visits > 41)
      fail($sformatf("%0d patrol visits in 40 periods of 64 cycles", patrol_visits));
    if (patrol_min_spacing < 64)
      fail($sformatf("patrol visits %0d cycles apart", patrol_min_spacing));
    if (patrol_cancels == 0) fail("no patrol visit was cancelled");
    $display("patrol: %0d visits, %0d cancelled, closest %0d cycles apart", patrol_visits,
             patrol_cancels, patrol_min_spacing);
    patrol_cancel_rate = 0;

    // ------------------------------------------------------------------------
    // Random traffic
    // ------------------------------------------------------------------------
    apb_write(12'h018, 32'h7);
    counters_on = 1;
    run_traffic(TRAFFIC_CYCLES);
    counters_on = 0;
    repeat (5) @(posedge clk);
    check_drained();
    check_credits_home();
    $display("traffic: %0d requests checked, %0d errors logged", req_checked, error_seen);
    if (atomic_checked == 0) fail("no far atomic reached the tracker");
    if (misaligned_seen == 0) fail("no misaligned atomic was logged");

    // Counters
    for (int index = 0; index < 9; index++)
    expect_reg(12'(32'h40 + 4 * index), 32'(counter_expected[index]), "counter");
    apb_write(12'h064, 32'h1);
    for (int index = 0; index < 9; index++) begin
      expect_reg(12'(32'h40 + 4 * index), 32'h0, "cleared counter");
      counter_expected[index] = 0;
    end

    // First ingress error kept
    if (error_seen > 0) begin
      expect_reg(
          12'h020, {
          18'd0, first_error.chan, first_error.node, first_error.code, 1'(error_seen > 1), 1'b1},
          "ERR_INFO");
      expect_reg(12'h024, first_error.addr[31:0], "ERR_ADDR_LO");
      expect_reg(12'h028, {16'd0, first_error.addr[47:32]}, "ERR_ADDR_HI");
      if (!irq) fail("irq not raised by the error");
    end else begin
      fail("traffic logged no error");
    end

    // Counter wrap from near limit
    apb_write(12'h01C, 32'h7);
    force u_regs.g_counter[2].value_reg = 32'hFFFF_FFFE;
    @(posedge clk);
    release u_regs.g_counter[2].value_reg;
    counter_wrap_pulses = 3;
    repeat (10) @(posedge clk);
    expect_reg(12'h048, 32'h1, "CNT_LOOKUPS after wrap");
    apb_read(12'h01C, value);
    if (value[2] !== 1'b1) fail("counter wrap did not set IRQ_STATUS[2]");
    apb_write(12'h01C, 32'h4);
    apb_write_read(12'h064, 32'h1, 12'h048, value);
    if (value !== 32'h0) fail($sformatf("CNT_LOOKUPS read %h right after a clear", value));
    apb_write_read(12'h00C, 32'h1, 12'h00C, value);
    if (value !== 32'h1) fail("POLICY read back to back after its write");
    apb_write(12'h00C, 32'h0);

    // Multi-bit increments across the wrap
    force u_regs.g_counter[4].value_reg = 32'hFFFF_FFF8;
    @(posedge clk);
    release u_regs.g_counter[4].value_reg;
    apb_write(12'h01C, 32'h4);
    counter_wrap_pulses = 3;
    repeat (10) @(posedge clk);
    expect_reg(12'h050, 32'(64'h1_0000_0000 - 8 + 3 * NUM_CORES), "CNT_ABORT_CONFLICT after wrap");
    apb_read(12'h01C, value);
    if (value[2] !== 1'b1) fail("multi-bit counter wrap did not set IRQ_STATUS[2]");
    apb_write(12'h01C, 32'h4);
    apb_write(12'h064, 32'h1);

    // Simultaneous errors from several ports
    apb_write(12'h02C, 32'h1);
    apb_write(12'h01C, 32'h7);
    apb_read(12'h020, value);
    if (value[1:0] != 2'b00) fail("ERR_INFO valid or overflow after clear");
    @(posedge clk);
    tb_err_valid <= 3'b111;
    tb_err_code  <= {`BHN_ERR_DMA, `BHN_ERR_AXI_WRITE, `BHN_ERR_AXI_READ};
    tb_err_node  <= {6'd12, 6'd9, 6'd3};
    tb_err_chan  <= {2'd3, 2'd3, 2'd3};
    tb_err_addr  <= {48'h0000_0000_0040, 48'hBEEF_0000_1240, 48'h1234_5678_9AC0};
    @(posedge clk);
    tb_err_valid <= 3'b000;
    repeat (4) @(posedge clk);
    apb_read(12'h020, value);
    if (value[1:0] != 2'b11) fail($sformatf("ERR_INFO %h after three events in one cycle", value));
    if (!(value[13:2] inside {{2'd3, 6'd3, `BHN_ERR_AXI_READ}, {2'd3, 6'd9, `BHN_ERR_AXI_WRITE},
                               {2'd3, 6'd12, `BHN_ERR_DMA}}))
      fail($sformatf("ERR_INFO %h logs none of the three events", value));
    expect_reg(12'h01C, 32'h1, "IRQ_STATUS");

    // Back-to-back events, first kept
    apb_write(12'h02C, 32'h1);
    apb_write(12'h01C, 32'h7);
    @(posedge clk);
    tb_err_valid <= 3'b010;
    tb_err_code  <= {4'd0, `BHN_ERR_UNEXP_DAT, 4'd0};
    tb_err_node  <= {6'd0, 6'd5, 6'd0};
    tb_err_chan  <= {2'd0, 2'd2, 2'd0};
    tb_err_addr  <= '0;
    @(posedge clk);
    tb_err_code <= {4'd0, `BHN_ERR_UNEXP_RSP, 4'd0};
    tb_err_node <= {6'd0, 6'd7, 6'd0};
    tb_err_chan <= {2'd0, 2'd1, 2'd0};
    @(posedge clk);
    tb_err_valid <= 3'b000;
    repeat (4) @(posedge clk);
    expect_reg(12'h020, {18'd0, 2'd2, 6'd5, `BHN_ERR_UNEXP_DAT, 1'b1, 1'b1},
               "ERR_INFO back to back");

    // Drop with an empty log
    apb_write(12'h02C, 32'h1);
    apb_write(12'h01C, 32'h7);
    @(posedge clk);
    tb_err_lost <= 3'b100;
    @(posedge clk);
    tb_err_lost <= 3'b000;
    repeat (4) @(posedge clk);
    expect_reg(12'h01C, 32'h1, "IRQ_STATUS after a dropped event");
    apb_read(12'h020, value);
    if (value[1:0] != 2'b00) fail("ERR_INFO valid after a dropped event alone");
    tb_err_valid <= 3'b100;
    tb_err_code  <= {`BHN_ERR_DMA, 8'd0};
    tb_err_node  <= '0;
    tb_err_chan  <= {2'd3, 4'd0};
    tb_err_addr  <= {48'h0000_0000_0080, 96'd0};
    @(posedge clk);
    tb_err_valid <= 3'b000;
    repeat (4) @(posedge clk);
    expect_reg(12'h020, {18'd0, 2'd3, 6'd0, `BHN_ERR_DMA, 1'b1, 1'b1}, "ERR_INFO after a drop");
    expect_reg(12'h024, 32'h0000_0080, "ERR_ADDR_LO after a drop");

    // Drop with a full log
    apb_write(12'h02C, 32'h1);
    @(posedge clk);
    tb_err_valid <= 3'b001;
    tb_err_code  <= {8'd0, `BHN_ERR_AXI_READ};
    tb_err_chan  <= {4'd0, 2'd3};
    @(posedge clk);
    tb_err_valid <= 3'b000;
    repeat (4) @(posedge clk);
    apb_read(12'h020, value);
    if (value[1:0] != 2'b01) fail("ERR_INFO after one event");
    tb_err_lost <= 3'b001;
    @(posedge clk);
    tb_err_lost <= 3'b000;
    repeat (4) @(posedge clk);
    apb_read(12'h020, value);
    if (value[1:0] != 2'b11) fail("dropped event with a full log did not set overflow");

    // Clear racing an event
    apb_write(12'h01C, 32'h1);
    fork
      apb_write(12'h02C, 32'h1);
      begin
        // The event reaches the log in the cycle the clear acts.
        @(posedge clk);
        tb_err_valid <= 3'b010;
        tb_err_code  <= {4'd0, `BHN_ERR_UNEXP_DAT, 4'd0};
        tb_err_node  <= {6'd0, 6'd4, 6'd0};
        tb_err_chan  <= {2'd0, 2'd2, 2'd0};
        @(posedge clk);
        tb_err_valid <= 3'b000;
      end
    join
    repeat (4) @(posedge clk);
    apb_read(12'h020, value);
    if (value[0] !== 1'b1 || value[13:2] != {2'd2, 6'd4, `BHN_ERR_UNEXP_DAT})
      fail($sformatf("ERR_INFO %h, event next to a clear lost", value));
    apb_write(12'h02C, 32'h1);
    apb_write(12'h01C, 32'h7);

    // Flush sequences: retries, I way, eviction with the insertion in the
    // lookup's last cycle or the next one
    run_flush(5, 2, 0, 0, "flush of an I way");
    run_flush(1023, 7, 3, 0, "flush after retries");
    run_flush(17, 1, 0, 1, "flush with eviction");
    run_flush(600, 4, 2, 2, "flush with a late insertion");
    for (int round = 0; round < 6; round++)
    run_flush($urandom_range(SETS - 1), $urandom_range(WAYS - 1), $urandom_range(3), $urandom_range(
              2), "random flush");
    apb_write(12'h018, 32'h7);
    apb_write(12'h018, 32'h0);
    repeat (2) @(posedge clk);
    if (irq) fail("irq with every source disabled");
    apb_write(12'h01C, 32'h1);
    expect_reg(12'h01C, 32'h0, "IRQ_STATUS after clear");
    apb_write_read(12'h02C, 32'h1, 12'h020, value);
    if (value[1:0] !== 2'b00) fail("ERR_INFO valid or overflow right after a clear");

    // ------------------------------------------------------------------------
    // Reset in mid-traffic, then traffic again
    // ------------------------------------------------------------------------
    traffic_on = 1;
    repeat (300) @(posedge clk);
    traffic_on = 0;
    do_reset(1);
    expect_reg(12'h020, 32'h0, "ERR_INFO after reset");
    wait (init_done);
    repeat (20) @(posedge clk);
    check_credits_home();
    run_traffic(TRAFFIC_CYCLES / 2);
    check_drained();
    check_credits_home();

    if (errors == 0) $display("PASS tb_front");
    else $error("FAIL tb_front: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $error("FAIL tb_front: watchdog");
    $finish;
  end

endmodule
