// ============================================================================
// bhn_tracker_rsp.v : completion arbiter, response register and error events
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_rsp #(
    parameter NUM_CORES = 64,
    parameter TRACKERS  = 64
) (
    input  wire                                                          clk,
    input  wire                                                          rst_n,
    // credit grants
    input  wire                                                          grant_valid,
    output wire                                                          grant_pop,
    input  wire [         ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] grant_core,
    // answers without a tracker
    input  wire                                                          ans_valid,
    output wire                                                          ans_pop,
    input  wire [                                     `BHN_RSP_OP_W-1:0] ans_op,
    input  wire [                                     `BHN_STATUS_W-1:0] ans_status,
    input  wire [         ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ans_src,
    input  wire [                                        `BHN_TAG_W-1:0] ans_tag,
    input  wire [                                       `BHN_ADDR_W-1:0] ans_addr,
    // completions from the entries
    input  wire [                                          TRACKERS-1:0] ent_req_rsp,
    input  wire [                            `BHN_RSP_OP_W*TRACKERS-1:0] ent_rsp_op,
    input  wire [                            `BHN_STATUS_W*TRACKERS-1:0] ent_rsp_status,
    input  wire [                             `BHN_STATE_W*TRACKERS-1:0] ent_rsp_state,
    input  wire [TRACKERS*((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ent_src,
    input  wire [                               `BHN_TAG_W*TRACKERS-1:0] ent_tag,
    input  wire [                              `BHN_ADDR_W*TRACKERS-1:0] ent_addr,
    output wire [                                          TRACKERS-1:0] rsp_grant_vec,
    // to egress
    output wire                                                          rsp_trk_valid,
    input  wire                                                          rsp_trk_ready,
    output wire [                                        `BHN_RSP_W-1:0] rsp_trk_flit,
    // error sources
    input  wire                                                          req_error,
    input  wire [                                                   3:0] req_error_code,
    input  wire [         ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] req_src,
    input  wire [                                       `BHN_ADDR_W-1:0] req_addr,
    input  wire                                                          crt_error,
    input  wire [         ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] crt_src,
    input  wire                                                          unexp_ack,
    input  wire [         ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ack_src,
    input  wire [                                       `BHN_LINE_W-1:0] ack_line,
    output wire                                                          req_err_busy,
    output wire                                                          crt_err_busy,
    output wire                                                          err_valid,
    output wire [                                                   3:0] err_code,
    output wire [                                       `BHN_NODE_W-1:0] err_node,
    output wire [                                                   1:0] err_chan,
    output wire [                                       `BHN_ADDR_W-1:0] err_addr
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam LINE_W = `BHN_LINE_W;

  localparam [1:0] CHAN_REQ = 2'd0;
  localparam [1:0] CHAN_RSP = 2'd1;

  wire                        rsp_load;
  wire    [              2:0] rsp_src_pick;
  wire                        rsp_src_any;
  wire                        ent_rsp_fire;

  integer                     i;

  // ==========================================================================
  // Entry completions
  // ==========================================================================
  // The winning entry is copied into a holding register and leaves its
  // response state at once. The source choice below then starts from flops
  // only, which keeps every entry's state out of the grant-queue update.
  reg                         comp_valid_reg;
  reg     [        TRK_W-1:0] comp_id_reg;
  reg     [`BHN_RSP_OP_W-1:0] comp_op_reg;
  reg     [`BHN_STATUS_W-1:0] comp_status_reg;
  reg     [ `BHN_STATE_W-1:0] comp_state_reg;
  reg     [       CORE_W-1:0] comp_src_reg;
  reg     [   `BHN_TAG_W-1:0] comp_tag_reg;
  reg     [  `BHN_ADDR_W-1:0] comp_addr_reg;
  wire    [     TRACKERS-1:0] rsp_pick;
  wire                        rsp_any;
  wire                        comp_load;

  assign comp_load = !comp_valid_reg || ent_rsp_fire;

  bhn_tracker_arb2 #(
      .N(TRACKERS)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_rsp),
      .advance(comp_load),
      .grant  (rsp_pick),
      .any    (rsp_any)
  );

  assign rsp_grant_vec = rsp_pick & {TRACKERS{comp_load}};

  // Winner's fields
  reg [        TRK_W-1:0] rsp_id_mux;
  reg [`BHN_RSP_OP_W-1:0] rsp_op_mux;
  reg [`BHN_STATUS_W-1:0] rsp_status_mux;
  reg [ `BHN_STATE_W-1:0] rsp_state_mux;
  reg [       CORE_W-1:0] rsp_src_mux;
  reg [   `BHN_TAG_W-1:0] rsp_tag_mux;
  reg [  `BHN_ADDR_W-1:0] rsp_addr_mux;

  always @(*) begin
    rsp_id_mux     = {TRK_W{1'b0}};
    rsp_op_mux     = {`BHN_RSP_OP_W{1'b0}};
    rsp_status_mux = {`BHN_STATUS_W{1'b0}};
    rsp_state_mux  = {`BHN_STATE_W{1'b0}};
    rsp_src_mux    = {CORE_W{1'b0}};
    rsp_tag_mux    = {`BHN_TAG_W{1'b0}};
    rsp_addr_mux   = {`BHN_ADDR_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (rsp_pick[i]) begin
        rsp_id_mux     = rsp_id_mux | i[TRK_W-1:0];
        rsp_op_mux     = rsp_op_mux | ent_rsp_op[i*`BHN_RSP_OP_W+:`BHN_RSP_OP_W];
        rsp_status_mux = rsp_status_mux | ent_rsp_status[i*`BHN_STATUS_W+:`BHN_STATUS_W];
        rsp_state_mux  = rsp_state_mux | ent_rsp_state[i*`BHN_STATE_W+:`BHN_STATE_W];
        rsp_src_mux    = rsp_src_mux | ent_src[i*CORE_W+:CORE_W];
        rsp_tag_mux    = rsp_tag_mux | ent_tag[i*`BHN_TAG_W+:`BHN_TAG_W];
        rsp_addr_mux   = rsp_addr_mux | ent_addr[i*`BHN_ADDR_W+:`BHN_ADDR_W];
      end
    end
  end

  // Holding register
  always @(posedge clk) begin
    if (!rst_n) begin
      comp_valid_reg <= 1'b0;
    end else if (comp_load) begin
      comp_valid_reg <= rsp_any;
    end
  end

  always @(posedge clk) begin
    if (comp_load) begin
      comp_id_reg     <= rsp_id_mux;
      comp_op_reg     <= rsp_op_mux;
      comp_status_reg <= rsp_status_mux;
      comp_state_reg  <= rsp_state_mux;
      comp_src_reg    <= rsp_src_mux;
      comp_tag_reg    <= rsp_tag_mux;
      comp_addr_reg   <= rsp_addr_mux;
    end
  end

  // ==========================================================================
  // Response register
  // ==========================================================================
  reg                    rsp_valid_reg;
  reg  [ `BHN_RSP_W-1:0] rsp_flit_reg;
  reg  [ `BHN_RSP_W-1:0] rsp_flit_next;
  reg  [`BHN_NODE_W-1:0] node_ext;

  // Source select
  // Credit grants go first, and the retry queue and the entries take turns
  // behind them. A decided grant therefore leaves before any later RetryAck,
  // and the order on RSP matches the grant queue.
  wire [            1:0] rest_pick;
  wire                   rest_any;

  assign rsp_load = !rsp_valid_reg || rsp_trk_ready;

  bhn_tracker_arb #(
      .N(2)
  ) u_rsp_src_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({comp_valid_reg, ans_valid}),
      .advance(rsp_load && !grant_valid),
      .grant  (rest_pick),
      .any    (rest_any)
  );

  assign rsp_src_pick = grant_valid ? 3'b001 : {rest_pick, 1'b0};
  assign rsp_src_any  = grant_valid || rest_any;

  assign grant_pop    = rsp_load && rsp_src_pick[0];
  assign ans_pop      = rsp_load && rsp_src_pick[1];
  assign ent_rsp_fire = rsp_load && rsp_src_pick[2];

  // Flit
  always @(*) begin
    rsp_flit_next = {`BHN_RSP_W{1'b0}};
    node_ext      = {`BHN_NODE_W{1'b0}};
    if (rsp_src_pick[0]) begin
      node_ext[CORE_W-1:0]         = grant_core;
      rsp_flit_next[`BHN_RSP_OP]   = `BHN_RSP_CRD_GRANT;
      rsp_flit_next[`BHN_RSP_NODE] = node_ext;
    end else if (rsp_src_pick[1]) begin
      node_ext[CORE_W-1:0]           = ans_src;
      rsp_flit_next[`BHN_RSP_OP]     = ans_op;
      rsp_flit_next[`BHN_RSP_NODE]   = node_ext;
      rsp_flit_next[`BHN_RSP_TAG]    = ans_tag;
      rsp_flit_next[`BHN_RSP_STATUS] = ans_status;
      rsp_flit_next[`BHN_RSP_ADDR]   = ans_addr;
    end else begin
      node_ext[CORE_W-1:0]           = comp_src_reg;
      rsp_flit_next[`BHN_RSP_OP]     = comp_op_reg;
      rsp_flit_next[`BHN_RSP_NODE]   = node_ext;
      rsp_flit_next[`BHN_RSP_TAG]    = comp_tag_reg;
      rsp_flit_next[`BHN_RSP_STATUS] = comp_status_reg;
      rsp_flit_next[`BHN_RSP_STATE]  = comp_state_reg;
      rsp_flit_next[`BHN_RSP_ADDR]   = comp_addr_reg;
      rsp_flit_next[`BHN_RSP_DBID]   = {{(`BHN_TAG_W - TRK_W) {1'b0}}, comp_id_reg};
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      if (rsp_load) begin
        rsp_valid_reg <= rsp_src_any;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_load && rsp_src_any) begin
      rsp_flit_reg <= rsp_flit_next;
    end
  end

  assign rsp_trk_valid = rsp_valid_reg;
  assign rsp_trk_flit  = rsp_flit_reg;

  // ==========================================================================
  // Error events
  // ==========================================================================
  // One event leaves per cycle and each source holds one. An unexpected
  // CompAck cannot be held back, so it goes first and its register is free
  // again every cycle. Requests and credit returns are stalled while their
  // event waits, so no event is ever dropped.
  reg                    req_err_valid_reg;
  reg  [            3:0] req_err_code_reg;
  reg  [     CORE_W-1:0] req_err_src_reg;
  reg  [`BHN_ADDR_W-1:0] req_err_addr_reg;
  reg                    crt_err_valid_reg;
  reg  [     CORE_W-1:0] crt_err_src_reg;
  reg                    rsp_err_valid_reg;
  reg  [     CORE_W-1:0] rsp_err_src_reg;
  reg  [     LINE_W-1:0] rsp_err_line_reg;
  reg  [`BHN_NODE_W-1:0] err_node_mux;
  wire                   req_err_out;
  wire                   crt_err_out;
  wire                   rsp_err_out;

  // Output order
  assign rsp_err_out  = rsp_err_valid_reg;
  assign req_err_out  = req_err_valid_reg && !rsp_err_valid_reg;
  assign crt_err_out  = crt_err_valid_reg && !rsp_err_valid_reg && !req_err_valid_reg;
  assign req_err_busy = req_err_valid_reg && !req_err_out;
  assign crt_err_busy = crt_err_valid_reg && !crt_err_out;

  // Event registers
  always @(posedge clk) begin
    if (!rst_n) begin
      req_err_valid_reg <= 1'b0;
      crt_err_valid_reg <= 1'b0;
      rsp_err_valid_reg <= 1'b0;
    end else begin
      if (req_error && (!req_err_valid_reg || req_err_out)) begin
        req_err_valid_reg <= 1'b1;
      end else if (req_err_out) begin
        req_err_valid_reg <= 1'b0;
      end
      if (crt_error && (!crt_err_valid_reg || crt_err_out)) begin
        crt_err_valid_reg <= 1'b1;
      end else if (crt_err_out) begin
        crt_err_valid_reg <= 1'b0;
      end
      if (unexp_ack && (!rsp_err_valid_reg || rsp_err_out)) begin
        rsp_err_valid_reg <= 1'b1;
      end else if (rsp_err_out) begin
        rsp_err_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (req_error && (!req_err_valid_reg || req_err_out)) begin
      req_err_code_reg <= req_error_code;
      req_err_src_reg  <= req_src;
      req_err_addr_reg <= req_addr;
    end
    if (crt_error && (!crt_err_valid_reg || crt_err_out)) begin
      crt_err_src_reg <= crt_src;
    end
    if (unexp_ack && (!rsp_err_valid_reg || rsp_err_out)) begin
      rsp_err_src_reg  <= ack_src;
      rsp_err_line_reg <= ack_line;
    end
  end

  // Error log outputs
  always @(*) begin
    err_node_mux = {`BHN_NODE_W{1'b0}};
    if (rsp_err_out) begin
      err_node_mux[CORE_W-1:0] = rsp_err_src_reg;
    end else if (req_err_out) begin
      err_node_mux[CORE_W-1:0] = req_err_src_reg;
    end else begin
      err_node_mux[CORE_W-1:0] = crt_err_src_reg;
    end
  end

  assign err_valid = req_err_valid_reg || crt_err_valid_reg || rsp_err_valid_reg;
  assign err_code = rsp_err_out ? `BHN_ERR_UNEXP_RSP :
      (req_err_out ? req_err_code_reg : `BHN_ERR_BAD_CREDIT);
  assign err_node = err_node_mux;
  assign err_chan = rsp_err_out ? CHAN_RSP : CHAN_REQ;
  assign err_addr = req_err_out ? req_err_addr_reg :
      (crt_err_out ? {`BHN_ADDR_W{1'b0}} : {rsp_err_line_reg, 6'b0});

endmodule
