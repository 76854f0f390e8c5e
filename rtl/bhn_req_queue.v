// ============================================================================
// bhn_req_queue.v : request queue ahead of tracker allocation
// ============================================================================
module bhn_req_queue #(
    parameter ENTRIES = 8,
    parameter WIDTH   = 74
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           push,
    input  wire [              WIDTH-1:0] push_data,
    input  wire                           pop,
    output wire                           head_valid,
    output wire [              WIDTH-1:0] head_data,
    output wire [$clog2(ENTRIES + 1)-1:0] count,
    output wire                           full
);

  localparam PTR_W = $clog2(ENTRIES);
  localparam CNT_W = $clog2(ENTRIES + 1);
  localparam integer LAST_INDEX = ENTRIES - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam integer ENTRY_TOTAL = ENTRIES;
  localparam [CNT_W-1:0] ENTRY_COUNT = ENTRY_TOTAL[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = 1;

  reg              head_valid_reg;
  reg  [WIDTH-1:0] head_data_reg;
  reg  [PTR_W-1:0] read_reg;
  reg  [PTR_W-1:0] write_reg;
  reg  [CNT_W-1:0] array_count_reg;
  reg              last_write_reg;
  reg  [PTR_W-1:0] last_addr_reg;
  reg  [WIDTH-1:0] last_data_reg;

  wire             head_free;
  wire             array_has;
  wire             bypass;
  wire             array_write;
  wire             array_take;
  wire [CNT_W-1:0] count_up;
  wire [CNT_W-1:0] count_down;
  wire [CNT_W-1:0] count_next;
  wire             step_up;
  wire             step_down;
  wire [PTR_W-1:0] read_next;
  wire [PTR_W-1:0] write_next;
  wire [WIDTH-1:0] array_rdata;
  wire [WIDTH-1:0] array_head;

  // ==========================================================================
  // Head register and array order
  // ==========================================================================
  // The oldest request sits in the head register and the rest in the array.
  // The array is read every cycle at the entry after the head, so a popped
  // head is replaced in the same cycle. An entry written in the previous
  // cycle comes from a copy of that write, because the read raced with it.
  assign head_free = !head_valid_reg || pop;
  assign array_has = (array_count_reg != {CNT_W{1'b0}});
  assign bypass = head_free && !array_has && push;
  assign array_take = head_free && array_has;
  assign array_write = push && !bypass;

  assign read_next = !array_take ? read_reg :
      ((read_reg == LAST) ? {PTR_W{1'b0}} : read_reg + 1'b1);
  assign write_next = !array_write ? write_reg :
      ((write_reg == LAST) ? {PTR_W{1'b0}} : write_reg + 1'b1);
  assign array_head = (last_write_reg && (last_addr_reg == read_reg)) ? last_data_reg : array_rdata;

  // The push is decided late in the cycle, behind the dispatch decode and the
  // admission, so the count's stepped values are formed from the register
  // alone. The step is an AND-OR of the three values rather than a mux,
  // which keeps synthesis from folding both steps into one adder whose
  // carry waits for the push. A push steps up only behind a busy head.
  assign count_up = array_count_reg + CNT_ONE;
  assign count_down = array_count_reg - CNT_ONE;
  assign step_up = push && !head_free;
  assign step_down = array_take && !push;
  assign count_next = ({CNT_W{step_up}} & count_up) | ({CNT_W{step_down}} & count_down) |
      ({CNT_W{!step_up && !step_down}} & array_count_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      read_reg        <= {PTR_W{1'b0}};
      write_reg       <= {PTR_W{1'b0}};
      array_count_reg <= {CNT_W{1'b0}};
      last_write_reg  <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid_reg <= array_has || push;
      end
      read_reg <= read_next;
      write_reg <= write_next;
      array_count_reg <= count_next;
      last_write_reg <= array_write;
    end
  end

  // The head register loads whenever it is free, so only registers select
  // its source. A free head with no request left stays invalid, and its data
  // are not read. The copy of the last write loads in every cycle, because
  // it is used only behind the flag of an array write.
  always @(posedge clk) begin
    if (head_free) begin
      head_data_reg <= array_has ? array_head : push_data;
    end
    last_addr_reg <= write_reg;
    last_data_reg <= push_data;
  end

  // ==========================================================================
  // Array
  // ==========================================================================
  bhn_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WIDTH)
  ) u_array (
      .clk  (clk),
      .re   (1'b1),
      .raddr(read_next),
      .rdata(array_rdata),
      .we   (array_write),
      .waddr(write_reg),
      .wdata(push_data),
      .wmask({WIDTH{1'b1}})
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign head_valid = head_valid_reg;
  assign head_data  = head_data_reg;
  assign count      = array_count_reg + {{(CNT_W - 1) {1'b0}}, head_valid_reg};
  assign full       = (count == ENTRY_COUNT);

endmodule
