// ============================================================================
// bhn_dir_ecc_store_chk.sv : store and decision rows against written rows
// ============================================================================
module bhn_dir_ecc_store_chk #(
    parameter SETS   = 2048,
    parameter WAYS   = 16,
    parameter SLOT_W = 64
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    init_active,
    input logic                    d0_store_hit,
    input logic [$clog2(SETS)-1:0] d0_set,
    input logic                    d1_valid,
    input logic [ WAYS*SLOT_W-1:0] d1_store_row,
    input logic                    d2_valid,
    input logic [ WAYS*SLOT_W-1:0] d2_row_fixed,
    input logic [        WAYS-1:0] d2_double,
    input logic                    d3_cancel,
    input logic                    d3_write,
    input logic [$clog2(SETS)-1:0] d3_set,
    input logic [ WAYS*SLOT_W-1:0] d3_row
);

  localparam SET_W = $clog2(SETS);
  localparam ROW_BITS = WAYS * SLOT_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Rows as the lookups wrote them
  // ==========================================================================
  // A cancel's write-back of a corrected row leaves the written row as it
  // is. A write-back that poisons a way replaces it, because the row is lost.
  // Sets not written since initialization hold zeros.
  logic [ROW_BITS-1:0] written_row   [SETS];
  logic [    SETS-1:0] written;
  logic                initialized;
  logic [   SET_W-1:0] d1_set;
  logic [   SET_W-1:0] d2_set;
  logic                d1_from_store;
  logic                d3_poisons;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      initialized <= 1'b0;
      written     <= '0;
    end else if (init_active) begin
      initialized <= 1'b1;
      written     <= '0;
    end else if (d3_write && (!d3_cancel || d3_poisons)) begin
      written[d3_set]     <= 1'b1;
      written_row[d3_set] <= d3_row;
    end
    d1_set        <= d0_set;
    d2_set        <= d1_set;
    d1_from_store <= d0_store_hit;
    d3_poisons    <= d2_valid && (d2_double != '0);
  end

  function automatic logic [ROW_BITS-1:0] expected(logic [SET_W-1:0] set);
    return written[set] ? written_row[set] : '0;
  endfunction

  // ==========================================================================
  // Store read and decision row
  // ==========================================================================
  a_store_read :
  assert property (initialized && d1_valid && d1_from_store |-> d1_store_row == expected(d1_set));

  a_decided_row :
  assert property (initialized && d2_valid && (d2_double == '0) |-> d2_row_fixed == expected(
      d2_set
  ));

endmodule

bind bhn_dir_ecc bhn_dir_ecc_store_chk #(
    .SETS  (SETS),
    .WAYS  (WAYS),
    .SLOT_W(SLOT_W)
) u_dir_ecc_store_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .init_active (init_active),
    .d0_store_hit(d0_store_hit),
    .d0_set      (d0_set),
    .d1_valid    (d1_valid),
    .d1_store_row(d1_store_row),
    .d2_valid    (d2_valid),
    .d2_row_fixed(d2_row_fixed),
    .d2_double   (double),
    .d3_cancel   (d3_cancel),
    .d3_write    (d3_write),
    .d3_set      (d3_set),
    .d3_row      (d3_row)
);
