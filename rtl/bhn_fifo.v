// ============================================================================
// bhn_fifo.v : synchronous valid/ready FIFO in flops
// ============================================================================
module bhn_fifo #(
    parameter DEPTH    = 4,
    parameter WIDTH    = 8,
    parameter HEAD_REG = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_WORD[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_LAST = LAST_WORD[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Pointers and count
  // ==========================================================================
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] wr_ptr_next;
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_next;
  reg  [CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count_next;
  reg              full_reg;
  reg              full_next;
  reg              empty_reg;
  reg              empty_next;

  wire             push = in_valid && !full_reg;
  wire             pop = out_ready && !empty_reg;

  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;

    if (push) begin
      wr_ptr_next = (wr_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end

    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end

    // The flags are decoded from the current count and only selected by
    // push and pop, which can arrive late.
    full_next  = full_reg;
    empty_next = empty_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
      full_next  = (count_reg == CNT_LAST);
      empty_next = 1'b0;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
      full_next  = 1'b0;
      empty_next = (count_reg == CNT_ONE);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
      full_reg   <= 1'b0;
      empty_reg  <= 1'b1;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
      full_reg   <= full_next;
      empty_reg  <= empty_next;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= in_data;
    end
  end

  assign in_ready  = !full_reg;
  assign out_valid = !empty_reg;
  assign count     = count_reg;

  // ==========================================================================
  // Head
  // ==========================================================================
  // With HEAD_REG set, a head register follows the entry at the read pointer
  // through each write of that entry and each move of the pointer, so the
  // output comes from flops instead of a select by the read pointer. While
  // out_valid is high, the output is the same as without HEAD_REG.
  generate
    if (HEAD_REG != 0) begin : g_head_reg
      reg  [WIDTH-1:0] head_reg;
      wire [PTR_W-1:0] rd_ptr_step = (rd_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;

      // The entry after the head, which a push writes in this cycle when the
      // head is the only entry, is chosen ahead of the pop, which can arrive
      // late. A push into an empty FIFO writes the entry at the read pointer.
      wire [WIDTH-1:0] after_pop = (push && (count_reg == CNT_ONE)) ? in_data : mem[rd_ptr_step];

      always @(posedge clk) begin
        if (pop) begin
          head_reg <= after_pop;
        end else if (push && empty_reg) begin
          head_reg <= in_data;
        end
      end

      assign out_data = head_reg;
    end else begin : g_head_mem
      assign out_data = mem[rd_ptr_reg];
    end
  endgenerate

endmodule
