// ============================================================================
// bhn_tracker_rsp.v : response output register and error events
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_rsp #(
    parameter NUM_CORES = 64,
    parameter TRACKERS  = 64
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    // credit grants
    input  wire                                                 grant_valid,
    output wire                                                 grant_pop,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] grant_core,
    // answers without a tracker
    input  wire                                                 ans_valid,
    output wire                                                 ans_pop,
    input  wire [                            `BHN_RSP_OP_W-1:0] ans_op,
    input  wire [                            `BHN_STATUS_W-1:0] ans_status,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ans_src,
    input  wire [                               `BHN_TAG_W-1:0] ans_tag,
    input  wire [                              `BHN_ADDR_W-1:0] ans_addr,
    // completions from the entries
    input  wire                                                 ent_rsp_valid,
    output wire                                                 ent_rsp_fire,
    input  wire [                            `BHN_RSP_OP_W-1:0] ent_rsp_op,
    input  wire [                            `BHN_STATUS_W-1:0] ent_rsp_status,
    input  wire [                             `BHN_STATE_W-1:0] ent_rsp_state,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ent_rsp_src,
    input  wire [                               `BHN_TAG_W-1:0] ent_rsp_tag,
    input  wire [                              `BHN_ADDR_W-1:0] ent_rsp_addr,
    input  wire [  ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] ent_rsp_id,
    // to egress
    output wire                                                 rsp_trk_valid,
    input  wire                                                 rsp_trk_ready,
    output wire [                               `BHN_RSP_W-1:0] rsp_trk_flit,
    // error sources
    input  wire                                                 req_error,
    input  wire [                                          3:0] req_error_code,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] req_src,
    input  wire [                              `BHN_ADDR_W-1:0] req_addr,
    input  wire                                                 crt_error,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] crt_src,
    input  wire                                                 unexp_ack,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ack_src,
    input  wire [                              `BHN_LINE_W-1:0] ack_line,
    output wire                                                 err_valid,
    output wire [                                          3:0] err_code,
    output wire [                              `BHN_NODE_W-1:0] err_node,
    output wire [                                          1:0] err_chan,
    output wire [                              `BHN_ADDR_W-1:0] err_addr
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam LINE_W = `BHN_LINE_W;

  localparam [1:0] CHAN_REQ = 2'd0;
  localparam [1:0] CHAN_RSP = 2'd1;

  wire                   rsp_load;
  wire [            2:0] rsp_src_req;
  wire [            2:0] rsp_src_pick;
  wire                   rsp_src_any;

  // ==========================================================================
  // Response register
  // ==========================================================================
  reg                    rsp_valid_reg;
  reg  [ `BHN_RSP_W-1:0] rsp_flit_reg;
  reg  [ `BHN_RSP_W-1:0] rsp_flit_next;
  reg  [`BHN_NODE_W-1:0] node_ext;

  // sources: 0 credit grants, 1 retry queue, 2 entries
  assign rsp_src_req = {ent_rsp_valid, ans_valid, grant_valid};
  assign rsp_load    = !rsp_valid_reg || rsp_trk_ready;

  bhn_tracker_arb #(
      .N(3)
  ) u_rsp_src_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rsp_src_req),
      .advance(rsp_load),
      .grant  (rsp_src_pick),
      .any    (rsp_src_any)
  );

  assign grant_pop    = rsp_load && rsp_src_pick[0];
  assign ans_pop      = rsp_load && rsp_src_pick[1];
  assign ent_rsp_fire = rsp_load && rsp_src_pick[2];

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
      node_ext[CORE_W-1:0]           = ent_rsp_src;
      rsp_flit_next[`BHN_RSP_OP]     = ent_rsp_op;
      rsp_flit_next[`BHN_RSP_NODE]   = node_ext;
      rsp_flit_next[`BHN_RSP_TAG]    = ent_rsp_tag;
      rsp_flit_next[`BHN_RSP_STATUS] = ent_rsp_status;
      rsp_flit_next[`BHN_RSP_STATE]  = ent_rsp_state;
      rsp_flit_next[`BHN_RSP_ADDR]   = ent_rsp_addr;
      rsp_flit_next[`BHN_RSP_DBID]   = {{(`BHN_TAG_W - TRK_W) {1'b0}}, ent_rsp_id};
    end
  end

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
  // One event leaves per cycle. A source whose previous event is still held
  // drops the new one, which only matters once the log already holds an
  // error and will mark overflow.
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

  assign req_err_out = req_err_valid_reg;
  assign crt_err_out = crt_err_valid_reg && !req_err_valid_reg;
  assign rsp_err_out = rsp_err_valid_reg && !req_err_valid_reg && !crt_err_valid_reg;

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

  always @(*) begin
    err_node_mux = {`BHN_NODE_W{1'b0}};
    if (req_err_out) begin
      err_node_mux[CORE_W-1:0] = req_err_src_reg;
    end else if (crt_err_out) begin
      err_node_mux[CORE_W-1:0] = crt_err_src_reg;
    end else begin
      err_node_mux[CORE_W-1:0] = rsp_err_src_reg;
    end
  end

  assign err_valid = req_err_valid_reg || crt_err_valid_reg || rsp_err_valid_reg;
  assign err_code = req_err_out ? req_err_code_reg :
      (crt_err_out ? `BHN_ERR_BAD_CREDIT : `BHN_ERR_UNEXP_RSP);
  assign err_node = err_node_mux;
  assign err_chan = rsp_err_out ? CHAN_RSP : CHAN_REQ;
  assign err_addr = req_err_out ? req_err_addr_reg :
      (crt_err_out ? {`BHN_ADDR_W{1'b0}} : {rsp_err_line_reg, 6'b0});

endmodule
