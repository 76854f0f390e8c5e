// ============================================================================
// bhn_tracker_fifo.v : small flop FIFO with registered flags
// ============================================================================
module bhn_tracker_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire             empty,
    output wire             full
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam integer DEPTH_TOTAL = DEPTH;
  localparam [CNT_W-1:0] DEPTH_COUNT = DEPTH_TOTAL[CNT_W-1:0];

  reg [WIDTH-1:0] data_reg[0:DEPTH-1];
  reg [PTR_W-1:0] read_reg;
  reg [PTR_W-1:0] write_reg;
  reg [CNT_W-1:0] count_reg;

  wire do_push = push && (count_reg != DEPTH_COUNT);
  wire do_pop = pop && (count_reg != {CNT_W{1'b0}});

  assign head  = data_reg[read_reg];
  assign empty = (count_reg == {CNT_W{1'b0}});
  assign full  = (count_reg == DEPTH_COUNT);

  // ==========================================================================
  // Pointers and count
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      read_reg  <= {PTR_W{1'b0}};
      write_reg <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        write_reg <= (write_reg == LAST) ? {PTR_W{1'b0}} : write_reg + 1'b1;
      end
      if (do_pop) begin
        read_reg <= (read_reg == LAST) ? {PTR_W{1'b0}} : read_reg + 1'b1;
      end
      case ({
        do_push, do_pop
      })
        2'b10:   count_reg <= count_reg + 1'b1;
        2'b01:   count_reg <= count_reg - 1'b1;
        default: count_reg <= count_reg;
      endcase
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  always @(posedge clk) begin
    if (do_push) begin
      data_reg[write_reg] <= push_data;
    end
  end

endmodule
