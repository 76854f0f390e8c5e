// ============================================================================
// bhn_req_queue_chk.sv : request queue order, bounds and head checks
// ============================================================================
module bhn_req_queue_chk #(
    parameter ENTRIES = 8,
    parameter WIDTH   = 74
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           push,
    input logic [              WIDTH-1:0] push_data,
    input logic                           pop,
    input logic                           head_valid,
    input logic [              WIDTH-1:0] head_data,
    input logic [$clog2(ENTRIES + 1)-1:0] count,
    input logic                           full
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam PTR_W = $clog2(ENTRIES);

  // ==========================================================================
  // Reference queue
  // ==========================================================================
  logic [WIDTH-1:0] model_data  [ENTRIES];
  logic [PTR_W-1:0] model_read;
  logic [PTR_W-1:0] model_write;
  int               model_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_read  <= '0;
      model_write <= '0;
      model_count <= 0;
    end else begin
      if (push) begin
        model_data[model_write] <= push_data;
        model_write <= (model_write == PTR_W'(ENTRIES - 1)) ? '0 : model_write + 1'b1;
      end
      if (pop) begin
        model_read <= (model_read == PTR_W'(ENTRIES - 1)) ? '0 : model_read + 1'b1;
      end
      model_count <= model_count + int'(push) - int'(pop);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_no_overflow :
  assert property (push |-> (!full || pop))
  else $error("request queue written while full");

  a_pop_valid :
  assert property (pop |-> head_valid)
  else $error("request queue read while empty");

  a_count_matches :
  assert property (int'(count) == model_count)
  else $error("request queue count differs from its pushes and pops");

  a_head_valid_exact :
  assert property (head_valid == (model_count != 0))
  else $error("request queue head valid differs from its occupancy");

  a_fifo_order :
  assert property (head_valid |-> (head_data == model_data[model_read]))
  else $error("request queue head is not the oldest request");

endmodule

bind bhn_req_queue bhn_req_queue_chk #(
    .ENTRIES(ENTRIES),
    .WIDTH  (WIDTH)
) u_req_queue_chk (.*);
