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
  //
  // The ready of egress comes late and every record take and pointer bit
  // waits on it, so the room of the output register is formed from kept
  // copies of its valid flag, one for each span of records.
  localparam STEPS = $clog2(2 * NUM_CORES);
  localparam SPAN = 16;
  localparam COPIES = (NUM_CORES + SPAN - 1) / SPAN;

  reg     [    NUM_CORES-1:0] mask_reg;
  wire    [  2*NUM_CORES-1:0] both_req;
  reg     [  2*NUM_CORES-1:0] both_below;
  wire    [  2*NUM_CORES-1:0] both_grant;
  wire    [    NUM_CORES-1:0] above_grant;
  wire    [    NUM_CORES-1:0] grant;
  wire                        any_answer;
  wire                        room;
  wire                        load;
  wire    [       COPIES-1:0] room_copy;
  wire    [       COPIES-1:0] load_copy;
  reg     [   `BHN_TAG_W-1:0] sel_tag;
  reg     [`BHN_STATUS_W-1:0] sel_status;
  reg     [  `BHN_NODE_W-1:0] sel_node;

  reg                         out_valid_reg;
  reg     [   `BHN_TAG_W-1:0] out_tag_reg;
  reg     [`BHN_STATUS_W-1:0] out_status_reg;
  reg     [  `BHN_NODE_W-1:0] out_node_reg;

  integer                     c;
  integer                     s;

  (* keep *)reg     [       COPIES-1:0] valid_copy_reg;
  genvar core;

  // Round robin over the offered answers. The lowest offer at or above the
  // pointer wins, else the lowest overall, found by one prefix OR over the
  // masked offers below a full copy. The pointer moves past the winner when
  // it is loaded.
  assign both_req = {ans_valid, ans_valid & mask_reg};

  always @(*) begin
    both_below = both_req << 1;
    for (s = 0; s < STEPS; s = s + 1) begin
      both_below = both_below | (both_below << (1 << s));
    end
  end

  assign both_grant = both_req & ~both_below;
  assign grant = both_grant[NUM_CORES-1:0] | both_grant[2*NUM_CORES-1:NUM_CORES];
  assign any_answer = |ans_valid;
  assign above_grant = both_below[NUM_CORES] ? both_below[NUM_CORES-1:0] :
      both_below[2*NUM_CORES-1:NUM_CORES];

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
  assign room      = !out_valid_reg || rsp_txe_ready;
  assign load      = any_answer && room;
  assign room_copy = ~valid_copy_reg | {COPIES{rsp_txe_ready}};
  assign load_copy = {COPIES{any_answer}} & room_copy;

  generate
    for (core = 0; core < NUM_CORES; core = core + 1) begin : g_take
      assign ans_take[core] = room_copy[core/SPAN] && grant[core];
    end
  endgenerate

  always @(posedge clk) begin
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      if (!rst_n) begin
        mask_reg[c] <= 1'b1;
      end else if (load_copy[c/SPAN]) begin
        mask_reg[c] <= above_grant[c];
      end
    end
  end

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

  // Copies of the valid flag
  always @(posedge clk) begin
    for (s = 0; s < COPIES; s = s + 1) begin
      if (!rst_n) begin
        valid_copy_reg[s] <= 1'b0;
      end else if (load_copy[s]) begin
        valid_copy_reg[s] <= 1'b1;
      end else if (rsp_txe_ready) begin
        valid_copy_reg[s] <= 1'b0;
      end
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
