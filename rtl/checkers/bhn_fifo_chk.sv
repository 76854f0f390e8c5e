// ============================================================================
// bhn_fifo_chk.sv : FIFO occupancy and handshake assertions
// ============================================================================
module bhn_fifo_chk #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [          WIDTH-1:0] read_entry,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_count_range :
  assert property (int'(count) <= DEPTH);

  a_empty_flag :
  assert property ((count == '0) == !out_valid);

  a_full_flag :
  assert property ((int'(count) == DEPTH) == !in_ready);

  a_count_step :
  assert property (1 |=> int'(count) == int'($past(count)) + int'($past(push)) - int'($past(pop)));

  // ==========================================================================
  // Output handshake
  // ==========================================================================
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // The output is the entry at the read pointer, also when a head register
  // holds it
  a_out_entry :
  assert property (out_valid |-> out_data == read_entry);

  c_full :
  cover property (!in_ready);

endmodule

bind bhn_fifo bhn_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_bhn_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .read_entry(mem[rd_ptr_reg]),
    .count     (count)
);
