// ============================================================================
// bhn_evict_queue.v : Evict requests and their completions
// ============================================================================
`include "bhn_defs.vh"

module bhn_evict_queue #(
    parameter NUM_CORES   = 64,
    parameter EVQ_ENTRIES = 4
) (
    input wire clk,
    input wire rst_n,

    // Evict requests in
    input  wire                         in_valid,
    output wire                         in_ready,
    input  wire [$clog2(NUM_CORES)-1:0] in_src,
    input  wire [       `BHN_TAG_W-1:0] in_tag,
    input  wire [      `BHN_ADDR_W-1:0] in_addr,

    // Head to the pipeline
    output wire                         head_valid,
    output wire [$clog2(NUM_CORES)-1:0] head_src,
    output wire [       `BHN_TAG_W-1:0] head_tag,
    output wire [      `BHN_ADDR_W-1:0] head_addr,
    input  wire                         head_take,

    // Completions from the pipeline
    input wire                         done_valid,
    input wire [$clog2(NUM_CORES)-1:0] done_src,
    input wire [       `BHN_TAG_W-1:0] done_tag,
    input wire [      `BHN_ADDR_W-1:0] done_addr,

    // Comp responses
    output wire                  rsp_valid,
    input  wire                  rsp_ready,
    output wire [`BHN_RSP_W-1:0] rsp_flit
);

  localparam CORE_W = $clog2(NUM_CORES);
  localparam ITEM_W = CORE_W + `BHN_TAG_W + `BHN_ADDR_W;
  localparam CNT_W = $clog2(EVQ_ENTRIES + 1);
  localparam [31:0] ENTRIES_WORD = EVQ_ENTRIES;
  localparam [CNT_W-1:0] CNT_FULL = ENTRIES_WORD[CNT_W-1:0];

  // ==========================================================================
  // Request queue
  // ==========================================================================
  wire              request_valid;
  wire [ITEM_W-1:0] request_item;
  reg  [ CNT_W-1:0] reserved_reg;
  reg  [ CNT_W-1:0] reserved_next;

  // The handshake alone paces this queue, so its occupancy is not used. Its
  // head is a register, so the fields that the pipeline's source choice
  // compares and selects come from flops, not from a select by the read
  // pointer.
  /* verilator lint_off PINCONNECTEMPTY */
  bhn_fifo #(
      .DEPTH   (EVQ_ENTRIES),
      .WIDTH   (ITEM_W),
      .HEAD_REG(1)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({in_src, in_tag, in_addr}),
      .out_valid(request_valid),
      .out_ready(head_take),
      .out_data (request_item),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The head leaves only with a completion slot reserved for its Comp, so
  // D3 never finds the completion queue full.
  assign head_valid                      = request_valid && (reserved_reg != CNT_FULL);
  assign {head_src, head_tag, head_addr} = request_item;

  // ==========================================================================
  // Completion slot reservations
  // ==========================================================================
  wire rsp_take = rsp_valid && rsp_ready;

  always @(*) begin
    reserved_next = reserved_reg;
    if (head_take && !rsp_take) begin
      reserved_next = reserved_reg + 1'b1;
    end else if (rsp_take && !head_take) begin
      reserved_next = reserved_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {CNT_W{1'b0}};
    end else begin
      reserved_reg <= reserved_next;
    end
  end

  // ==========================================================================
  // Completion queue
  // ==========================================================================
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   done_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     ITEM_W-1:0] comp_item;
  wire [     CORE_W-1:0] comp_src;
  wire [ `BHN_TAG_W-1:0] comp_tag;
  wire [`BHN_ADDR_W-1:0] comp_addr;

  // A reserved slot always exists when D3 completes an Evict. Occupancy is
  // not needed because the reservation count covers both queues.
  /* verilator lint_off PINCONNECTEMPTY */
  bhn_fifo #(
      .DEPTH(EVQ_ENTRIES),
      .WIDTH(ITEM_W)
  ) u_completion (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (done_valid),
      .in_ready (done_ready),
      .in_data  ({done_src, done_tag, done_addr}),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (comp_item),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {comp_src, comp_tag, comp_addr} = comp_item;

  // ==========================================================================
  // Comp flit
  // ==========================================================================
  reg [`BHN_RSP_W-1:0] flit;

  always @(*) begin
    flit                  = {`BHN_RSP_W{1'b0}};
    flit[`BHN_RSP_OP]     = `BHN_RSP_COMP;
    flit[`BHN_RSP_NODE]   = {{(`BHN_NODE_W - CORE_W) {1'b0}}, comp_src};
    flit[`BHN_RSP_TAG]    = comp_tag;
    flit[`BHN_RSP_STATUS] = `BHN_ST_OK;
    flit[`BHN_RSP_STATE]  = `BHN_CS_I;
    flit[`BHN_RSP_ADDR]   = comp_addr;
  end

  assign rsp_flit = flit;

endmodule
