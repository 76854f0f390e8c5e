// ============================================================================
// bhn_tx_rsp.v : round-robin Comp answers of the transaction records
// ============================================================================
`include "bhn_defs.vh"

module bhn_tx_rsp #(
    parameter NUM_CORES = 64
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // answers waiting in the records
    input  wire [              NUM_CORES-1:0] ans_valid,
    input  wire [   `BHN_TAG_W*NUM_CORES-1:0] ans_tag,
    input  wire [`BHN_STATUS_W*NUM_CORES-1:0] ans_status,
    output wire [              NUM_CORES-1:0] ans_take,
    // Comp flits to egress
    output wire                               rsp_txe_valid,
    input  wire                               rsp_txe_ready,
    output wire [             `BHN_RSP_W-1:0] rsp_txe_flit
);

  // ==========================================================================
  // Choice
  // ==========================================================================
  // The winner moves into the output register in the cycle it is chosen, so
  // one answer leaves per cycle while egress keeps taking them.
  wire    [    NUM_CORES-1:0] grant;
  wire                        any_answer;
  wire                        room;
  wire                        load;
  reg     [   `BHN_TAG_W-1:0] sel_tag;
  reg     [`BHN_STATUS_W-1:0] sel_status;
  reg     [  `BHN_NODE_W-1:0] sel_node;

  reg                         out_valid_reg;
  reg     [   `BHN_TAG_W-1:0] out_tag_reg;
  reg     [`BHN_STATUS_W-1:0] out_status_reg;
  reg     [  `BHN_NODE_W-1:0] out_node_reg;

  integer                     c;

  bhn_tracker_arb #(
      .N(NUM_CORES)
  ) u_answer_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ans_valid),
      .advance(load),
      .grant  (grant),
      .any    (any_answer)
  );

  always @(*) begin
    sel_tag    = {`BHN_TAG_W{1'b0}};
    sel_status = {`BHN_STATUS_W{1'b0}};
    sel_node   = {`BHN_NODE_W{1'b0}};
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      sel_tag = sel_tag | ({`BHN_TAG_W{grant[c]}} & ans_tag[`BHN_TAG_W*c+:`BHN_TAG_W]);
      sel_status = sel_status |
          ({`BHN_STATUS_W{grant[c]}} & ans_status[`BHN_STATUS_W*c+:`BHN_STATUS_W]);
      sel_node = sel_node | ({`BHN_NODE_W{grant[c]}} & c[`BHN_NODE_W-1:0]);
    end
  end

  // A grant implies an answer, so the take leaves out the wide request OR
  assign room     = !out_valid_reg || rsp_txe_ready;
  assign load     = any_answer && room;
  assign ans_take = {NUM_CORES{room}} & grant;

  // ==========================================================================
  // Output register
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (load) begin
      out_valid_reg <= 1'b1;
    end else if (rsp_txe_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_tag_reg    <= sel_tag;
      out_status_reg <= sel_status;
      out_node_reg   <= sel_node;
    end
  end

  assign rsp_txe_valid                 = out_valid_reg;
  assign rsp_txe_flit[`BHN_RSP_OP]     = `BHN_RSP_COMP;
  assign rsp_txe_flit[`BHN_RSP_NODE]   = out_node_reg;
  assign rsp_txe_flit[`BHN_RSP_TAG]    = out_tag_reg;
  assign rsp_txe_flit[`BHN_RSP_STATUS] = out_status_reg;
  assign rsp_txe_flit[`BHN_RSP_STATE]  = `BHN_CS_I;
  assign rsp_txe_flit[`BHN_RSP_FWD]    = 1'b0;
  assign rsp_txe_flit[`BHN_RSP_DIRTY]  = 1'b0;
  assign rsp_txe_flit[`BHN_RSP_ADDR]   = {`BHN_ADDR_W{1'b0}};
  assign rsp_txe_flit[`BHN_RSP_DBID]   = {`BHN_TAG_W{1'b0}};

endmodule
