// ============================================================================
// bhn_ingress.v : mesh receive buffers, credit return and decode
// ============================================================================
`include "bhn_defs.vh"

module bhn_ingress #(
    parameter NUM_CORES = 64,
    parameter CORE_W    = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] slice_id,
    input wire       init_done,

    // Mesh receive
    input  wire                  s_req_valid,
    input  wire [`BHN_REQ_W-1:0] s_req_flit,
    output wire                  s_req_credit,
    input  wire                  s_rsp_valid,
    input  wire [`BHN_RSP_W-1:0] s_rsp_flit,
    output wire                  s_rsp_credit,
    input  wire                  s_dat_valid,
    input  wire [`BHN_DAT_W-1:0] s_dat_flit,
    output wire                  s_dat_credit,

    // Requests to the tracker
    output wire                   trk_req_valid,
    input  wire                   trk_req_ready,
    output wire [  `BHN_RC_W-1:0] trk_req_class,
    output wire [     CORE_W-1:0] trk_req_src,
    output wire [  NUM_CORES-1:0] trk_req_src_hot,
    output wire [ `BHN_TAG_W-1:0] trk_req_tag,
    output wire [`BHN_ADDR_W-1:0] trk_req_addr,
    output wire                   trk_req_granted,
    output wire [            2:0] trk_req_atomic_op,

    // Credit returns and completion acks to the tracker
    output wire                   crt_valid,
    input  wire                   crt_ready,
    output wire [     CORE_W-1:0] crt_src,
    output wire                   cack_valid,
    output wire [     CORE_W-1:0] cack_src,
    output wire [`BHN_LINE_W-1:0] cack_line,

    // Transaction control and AbortAck to the transaction engine
    output wire                     txc_valid,
    input  wire                     txc_ready,
    output wire [`BHN_REQ_OP_W-1:0] txc_op,
    output wire [       CORE_W-1:0] txc_src,
    output wire [    NUM_CORES-1:0] txc_src_hot,
    output wire [   `BHN_TAG_W-1:0] txc_tag,
    output wire [  `BHN_ADDR_W-1:0] txc_addr,
    output wire                     aack_valid,
    output wire [       CORE_W-1:0] aack_src,

    // Evicts to the pipeline
    output wire                   evq_in_valid,
    input  wire                   evq_in_ready,
    output wire [     CORE_W-1:0] evq_in_src,
    output wire [ `BHN_TAG_W-1:0] evq_in_tag,
    output wire [`BHN_ADDR_W-1:0] evq_in_addr,

    // Snoop responses and inbound data
    output wire                  sresp_valid,
    output wire [`BHN_RSP_W-1:0] sresp_flit,
    output wire                  dat_in_valid,
    input  wire                  dat_in_ready,
    output wire [`BHN_DAT_W-1:0] dat_in_flit,

    // Error completions to egress
    output wire                  rsp_err_valid,
    input  wire                  rsp_err_ready,
    output wire [`BHN_RSP_W-1:0] rsp_err_flit,

    // Error log
    output wire                   err_valid,
    output wire [            3:0] err_code,
    output wire [`BHN_NODE_W-1:0] err_node,
    output wire [            1:0] err_chan,
    output wire [`BHN_ADDR_W-1:0] err_addr
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam REQ_BUF = 8;
  localparam RSP_BUF = 4;
  localparam DAT_BUF = 4;
  localparam ERR_QUEUE = 2;
  localparam REQ_CNT_W = $clog2(REQ_BUF + 1);
  localparam RSP_CNT_W = $clog2(RSP_BUF + 1);
  localparam DAT_CNT_W = $clog2(DAT_BUF + 1);

  localparam [31:0] NUM_CORES_WORD = NUM_CORES;
  localparam [`BHN_NODE_W:0] CORE_LIMIT = NUM_CORES_WORD[`BHN_NODE_W:0];
  localparam [REQ_CNT_W-1:0] REQ_CREDITS = REQ_BUF;
  localparam [RSP_CNT_W-1:0] RSP_CREDITS = RSP_BUF;
  localparam [DAT_CNT_W-1:0] DAT_CREDITS = DAT_BUF;

  // Opcodes 0x0A to 0x0F are atomic operations 0 to 5.
  localparam [2:0] ATOMIC_OP_BASE = 3'd2;

  localparam [1:0] CHAN_REQ = 2'd0;
  localparam [1:0] CHAN_RSP = 2'd1;

  // Dispatch destinations, one-hot
  localparam DEST_W = 6;
  localparam DEST_TRK = 0;
  localparam DEST_EVQ = 1;
  localparam DEST_CRT = 2;
  localparam DEST_CMP = 3;
  localparam DEST_DROP = 4;
  localparam DEST_TXC = 5;

  // ==========================================================================
  // REQ receive buffer
  // ==========================================================================
  wire                  req_head_valid;
  wire [`BHN_REQ_W-1:0] req_head_flit;
  wire                  req_head_pop;

  // The credit loop keeps the receive buffers from overflowing. Their ready
  // and count outputs are used only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  req_buffer_ready;
  wire [ REQ_CNT_W-1:0] req_buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bhn_fifo #(
      .DEPTH(REQ_BUF),
      .WIDTH(`BHN_REQ_W)
  ) u_req_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_req_valid),
      .in_ready (req_buffer_ready),
      .in_data  (s_req_flit),
      .out_valid(req_head_valid),
      .out_ready(req_head_pop),
      .out_data (req_head_flit),
      .count    (req_buffer_count)
  );

  // ==========================================================================
  // REQ decode
  // ==========================================================================
  wire [`BHN_REQ_OP_W-1:0] head_op = req_head_flit[`BHN_REQ_OP];
  wire [  `BHN_NODE_W-1:0] head_src = req_head_flit[`BHN_REQ_SRC];
  wire [  `BHN_ADDR_W-1:0] head_addr = req_head_flit[`BHN_REQ_ADDR];
  wire                     head_src_bad = ({1'b0, head_src} >= CORE_LIMIT);
  wire                     head_wrong_slice = (head_addr[8:6] != slice_id);

  reg                      head_known;
  reg                      head_atomic;
  reg                      head_line_request;
  reg  [    `BHN_RC_W-1:0] head_class;
  reg  [       DEST_W-1:0] head_dest;
  reg  [              3:0] head_err_code;
  reg  [`BHN_STATUS_W-1:0] head_status;

  // Opcode groups
  always @(*) begin
    head_known        = 1'b1;
    head_atomic       = 1'b0;
    head_line_request = 1'b1;
    head_class        = `BHN_RC_READ_SHARED;
    case (head_op)
      `BHN_OP_READ_SHARED:  head_class = `BHN_RC_READ_SHARED;
      `BHN_OP_READ_UNIQUE:  head_class = `BHN_RC_READ_UNIQUE;
      `BHN_OP_UPGRADE:      head_class = `BHN_RC_UPGRADE;
      `BHN_OP_WRITE_BACK:   head_class = `BHN_RC_WRITE_BACK;
      `BHN_OP_WRITE_CLEAN:  head_class = `BHN_RC_WRITE_CLEAN;
      `BHN_OP_EVICT:        ;
      `BHN_OP_TX_READ_SH:   head_class = `BHN_RC_TX_READ_SH;
      `BHN_OP_TX_READ_UN:   head_class = `BHN_RC_TX_READ_UN;
      `BHN_OP_TX_REG_READ:  head_class = `BHN_RC_TX_REG_READ;
      `BHN_OP_TX_REG_WRITE: head_class = `BHN_RC_TX_REG_WRITE;
      `BHN_OP_ATOM_SWAP, `BHN_OP_ATOM_CAS, `BHN_OP_ATOM_ADD, `BHN_OP_ATOM_AND,
      `BHN_OP_ATOM_OR, `BHN_OP_ATOM_XOR: begin
        head_atomic = 1'b1;
        head_class  = `BHN_RC_ATOMIC;
      end
      `BHN_OP_TX_BEGIN, `BHN_OP_COMMIT, `BHN_OP_ABORT, `BHN_OP_CREDIT_RET: begin
        head_line_request = 1'b0;
      end
      default: begin
        head_known        = 1'b0;
        head_line_request = 1'b0;
      end
    endcase
  end

  // Checks in priority order, then dispatch
  always @(*) begin
    head_dest     = {DEST_W{1'b0}};
    head_err_code = `BHN_ERR_NONE;
    head_status   = `BHN_ST_OK;
    if (head_src_bad) begin
      head_dest[DEST_DROP] = 1'b1;
      head_err_code        = `BHN_ERR_BAD_SOURCE;
    end else if (!head_known) begin
      head_dest[DEST_CMP] = 1'b1;
      head_err_code       = `BHN_ERR_BAD_OPCODE;
      head_status         = `BHN_ST_ERR;
    end else if (head_line_request && head_wrong_slice) begin
      head_dest[DEST_CMP] = 1'b1;
      head_err_code       = `BHN_ERR_WRONG_SLICE;
      head_status         = `BHN_ST_ERR;
    end else if (head_atomic && (head_addr[2:0] != 3'd0)) begin
      head_dest[DEST_CMP] = 1'b1;
      head_err_code       = `BHN_ERR_MISALIGNED;
      head_status         = `BHN_ST_ERR;
    end else if (head_op == `BHN_OP_EVICT) begin
      head_dest[DEST_EVQ] = 1'b1;
    end else if (head_op == `BHN_OP_CREDIT_RET) begin
      head_dest[DEST_CRT] = 1'b1;
    end else if (head_op == `BHN_OP_TX_BEGIN || head_op == `BHN_OP_COMMIT ||
                 head_op == `BHN_OP_ABORT) begin
      head_dest[DEST_TXC] = 1'b1;
    end else begin
      head_dest[DEST_TRK] = 1'b1;
    end
  end

  // ==========================================================================
  // REQ dispatch register
  // ==========================================================================
  reg     [       DEST_W-1:0] disp_dest_reg;
  reg     [    `BHN_RC_W-1:0] disp_class_reg;
  reg     [  `BHN_NODE_W-1:0] disp_src_reg;
  reg     [   `BHN_TAG_W-1:0] disp_tag_reg;
  reg     [  `BHN_ADDR_W-1:0] disp_addr_reg;
  reg                         disp_granted_reg;
  reg     [              3:0] disp_err_code_reg;
  reg     [`BHN_STATUS_W-1:0] disp_status_reg;
  reg     [`BHN_REQ_OP_W-1:0] disp_op_reg;
  reg     [              2:0] disp_atomic_op_reg;
  reg     [    NUM_CORES-1:0] disp_src_hot_reg;
  reg     [    NUM_CORES-1:0] head_src_hot;
  integer                     hot_core;

  // The source is also registered one-hot, so the tracker's reservation
  // lookup and the transaction records need no decode of the core number.
  always @(*) begin
    for (hot_core = 0; hot_core < NUM_CORES; hot_core = hot_core + 1) begin
      head_src_hot[hot_core] = (head_src[CORE_W-1:0] == hot_core[CORE_W-1:0]);
    end
  end

  wire err_queue_ready;
  wire rsp_err_log;
  wire disp_taken;
  wire disp_log;

  // An error completion or a dropped request waits while the RSP side logs
  // an error, so the single error port never loses an event.
  assign disp_taken = (disp_dest_reg[DEST_TRK] && trk_req_ready) ||
                      (disp_dest_reg[DEST_EVQ] && evq_in_ready) ||
                      (disp_dest_reg[DEST_CRT] && crt_ready) ||
                      (disp_dest_reg[DEST_TXC] && txc_ready) ||
                      (disp_dest_reg[DEST_CMP] && err_queue_ready && !rsp_err_log) ||
                      (disp_dest_reg[DEST_DROP] && !rsp_err_log);
  assign disp_log = (disp_dest_reg[DEST_CMP] || disp_dest_reg[DEST_DROP]) && disp_taken;

  wire disp_empty = (disp_dest_reg == {DEST_W{1'b0}});
  assign req_head_pop = req_head_valid && (disp_empty || disp_taken);

  always @(posedge clk) begin
    if (!rst_n) begin
      disp_dest_reg <= {DEST_W{1'b0}};
    end else if (disp_empty || disp_taken) begin
      disp_dest_reg <= req_head_valid ? head_dest : {DEST_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (req_head_pop) begin
      disp_class_reg     <= head_class;
      disp_src_reg       <= head_src;
      disp_src_hot_reg   <= head_src_hot;
      disp_tag_reg       <= req_head_flit[`BHN_REQ_TAG];
      disp_addr_reg      <= head_addr;
      disp_granted_reg   <= req_head_flit[`BHN_REQ_GRANTED];
      disp_err_code_reg  <= head_err_code;
      disp_status_reg    <= head_status;
      disp_op_reg        <= head_op;
      disp_atomic_op_reg <= head_atomic ? head_op[2:0] - ATOMIC_OP_BASE : 3'd0;
    end
  end

  assign trk_req_valid     = disp_dest_reg[DEST_TRK];
  assign trk_req_class     = disp_class_reg;
  assign trk_req_src       = disp_src_reg[CORE_W-1:0];
  assign trk_req_src_hot   = disp_src_hot_reg;
  assign trk_req_tag       = disp_tag_reg;
  assign trk_req_addr      = disp_addr_reg;
  assign trk_req_granted   = disp_granted_reg;
  assign trk_req_atomic_op = disp_atomic_op_reg;

  assign evq_in_valid      = disp_dest_reg[DEST_EVQ];
  assign evq_in_src        = disp_src_reg[CORE_W-1:0];
  assign evq_in_tag        = disp_tag_reg;
  assign evq_in_addr       = disp_addr_reg;

  assign crt_valid         = disp_dest_reg[DEST_CRT];
  assign crt_src           = disp_src_reg[CORE_W-1:0];

  assign txc_valid         = disp_dest_reg[DEST_TXC];
  assign txc_op            = disp_op_reg;
  assign txc_src           = disp_src_reg[CORE_W-1:0];
  assign txc_src_hot       = disp_src_hot_reg;
  assign txc_tag           = disp_tag_reg;
  assign txc_addr          = disp_addr_reg;

  // ==========================================================================
  // Error completions
  // ==========================================================================
  wire [`BHN_RSP_W-1:0] err_comp_flit;

  assign err_comp_flit[`BHN_RSP_OP]     = `BHN_RSP_COMP;
  assign err_comp_flit[`BHN_RSP_NODE]   = disp_src_reg;
  assign err_comp_flit[`BHN_RSP_TAG]    = disp_tag_reg;
  assign err_comp_flit[`BHN_RSP_STATUS] = disp_status_reg;
  assign err_comp_flit[`BHN_RSP_STATE]  = `BHN_CS_I;
  assign err_comp_flit[`BHN_RSP_FWD]    = 1'b0;
  assign err_comp_flit[`BHN_RSP_DIRTY]  = 1'b0;
  assign err_comp_flit[`BHN_RSP_ADDR]   = disp_addr_reg;
  assign err_comp_flit[`BHN_RSP_DBID]   = {`BHN_TAG_W{1'b0}};

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ERR_QUEUE+1)-1:0] err_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bhn_fifo #(
      .DEPTH(ERR_QUEUE),
      .WIDTH(`BHN_RSP_W)
  ) u_err_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (disp_dest_reg[DEST_CMP] && !rsp_err_log),
      .in_ready (err_queue_ready),
      .in_data  (err_comp_flit),
      .out_valid(rsp_err_valid),
      .out_ready(rsp_err_ready),
      .out_data (rsp_err_flit),
      .count    (err_queue_count)
  );

  // ==========================================================================
  // RSP receive register
  // ==========================================================================
  reg                  rsp_valid_reg;
  reg [`BHN_RSP_W-1:0] rsp_flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= s_rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (s_rsp_valid) begin
      rsp_flit_reg <= s_rsp_flit;
    end
  end

  wire [`BHN_RSP_OP_W-1:0] rsp_op = rsp_flit_reg[`BHN_RSP_OP];
  wire [  `BHN_NODE_W-1:0] rsp_node = rsp_flit_reg[`BHN_RSP_NODE];
  wire [  `BHN_ADDR_W-1:0] rsp_addr = rsp_flit_reg[`BHN_RSP_ADDR];
  wire                     rsp_node_bad = ({1'b0, rsp_node} >= CORE_LIMIT);
  wire                     rsp_is_snp_resp = (rsp_op == `BHN_RSP_SNP_RESP);
  wire                     rsp_is_comp_ack = (rsp_op == `BHN_RSP_COMP_ACK);
  wire                     rsp_is_abort_ack = (rsp_op == `BHN_RSP_ABORT_ACK);
  wire                     rsp_known = rsp_is_snp_resp || rsp_is_comp_ack || rsp_is_abort_ack;

  assign sresp_valid = rsp_valid_reg && !rsp_node_bad && rsp_is_snp_resp;
  assign sresp_flit  = rsp_flit_reg;
  assign cack_valid  = rsp_valid_reg && !rsp_node_bad && rsp_is_comp_ack;
  assign cack_src    = rsp_node[CORE_W-1:0];
  assign cack_line   = rsp_addr[`BHN_ADDR_W-1:6];
  assign aack_valid  = rsp_valid_reg && !rsp_node_bad && rsp_is_abort_ack;
  assign aack_src    = rsp_node[CORE_W-1:0];
  assign rsp_err_log = rsp_valid_reg && (rsp_node_bad || !rsp_known);

  // ==========================================================================
  // DAT receive buffer
  // ==========================================================================
  // A flit normally leaves in the cycle after it arrives. A line operation
  // can hold it for a few cycles, and the credit returns when it leaves.
  wire                 dat_pop = dat_in_valid && dat_in_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  wire                 dat_buffer_ready;
  wire [DAT_CNT_W-1:0] dat_buffer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bhn_fifo #(
      .DEPTH(DAT_BUF),
      .WIDTH(`BHN_DAT_W)
  ) u_dat_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_dat_valid),
      .in_ready (dat_buffer_ready),
      .in_data  (s_dat_flit),
      .out_valid(dat_in_valid),
      .out_ready(dat_in_ready),
      .out_data (dat_in_flit),
      .count    (dat_buffer_count)
  );

  // ==========================================================================
  // Error log port
  // ==========================================================================
  reg                   err_valid_reg;
  reg [            3:0] err_code_reg;
  reg [`BHN_NODE_W-1:0] err_node_reg;
  reg [            1:0] err_chan_reg;
  reg [`BHN_ADDR_W-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= rsp_err_log || disp_log;
    end
  end

  always @(posedge clk) begin
    if (rsp_err_log) begin
      err_code_reg <= rsp_node_bad ? `BHN_ERR_BAD_SOURCE : `BHN_ERR_UNEXP_RSP;
      err_node_reg <= rsp_node;
      err_chan_reg <= CHAN_RSP;
      err_addr_reg <= rsp_addr;
    end else if (disp_log) begin
      err_code_reg <= disp_err_code_reg;
      err_node_reg <= disp_src_reg;
      err_chan_reg <= CHAN_REQ;
      err_addr_reg <= disp_addr_reg;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_code  = err_code_reg;
  assign err_node  = err_node_reg;
  assign err_chan  = err_chan_reg;
  assign err_addr  = err_addr_reg;

  // ==========================================================================
  // Credit return
  // ==========================================================================
  reg [REQ_CNT_W-1:0] req_owed_reg;
  reg [RSP_CNT_W-1:0] rsp_owed_reg;
  reg [DAT_CNT_W-1:0] dat_owed_reg;
  reg req_credit_reg;
  reg rsp_credit_reg;
  reg dat_credit_reg;

  // REQ credits are held back until the directory is initialized.
  wire req_credit_send = init_done && ((req_owed_reg != {REQ_CNT_W{1'b0}}) || req_head_pop);
  wire rsp_credit_send = (rsp_owed_reg != {RSP_CNT_W{1'b0}}) || rsp_valid_reg;
  wire dat_credit_send = (dat_owed_reg != {DAT_CNT_W{1'b0}}) || dat_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_owed_reg   <= REQ_CREDITS;
      rsp_owed_reg   <= RSP_CREDITS;
      dat_owed_reg   <= DAT_CREDITS;
      req_credit_reg <= 1'b0;
      rsp_credit_reg <= 1'b0;
      dat_credit_reg <= 1'b0;
    end else begin
      req_owed_reg   <= req_owed_reg + {{(REQ_CNT_W - 1) {1'b0}}, req_head_pop}
                        - {{(REQ_CNT_W - 1) {1'b0}}, req_credit_send};
      rsp_owed_reg   <= rsp_owed_reg + {{(RSP_CNT_W - 1) {1'b0}}, rsp_valid_reg}
                        - {{(RSP_CNT_W - 1) {1'b0}}, rsp_credit_send};
      dat_owed_reg   <= dat_owed_reg + {{(DAT_CNT_W - 1) {1'b0}}, dat_pop}
                        - {{(DAT_CNT_W - 1) {1'b0}}, dat_credit_send};
      req_credit_reg <= req_credit_send;
      rsp_credit_reg <= rsp_credit_send;
      dat_credit_reg <= dat_credit_send;
    end
  end

  assign s_req_credit = req_credit_reg;
  assign s_rsp_credit = rsp_credit_reg;
  assign s_dat_credit = dat_credit_reg;

endmodule
