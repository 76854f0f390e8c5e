// ============================================================================
// dir_ecc_clean.v : error-free directory row check for the M47 proof
// ============================================================================
// The row check, store and injection are left out of the M47 miter, which
// did not finish with their code trees. The pipeline then sees arrays that
// hold no error and a store that is never used.
module bhn_dir_ecc #(
    parameter SETS       = 2048,
    parameter WAYS       = 16,
    parameter SLOT_W     = 64,
    parameter D0_SOURCES = 1
) (
    input wire clk,
    input wire rst_n,
    input wire init_active,

    input  wire [           $clog2(SETS)-1:0] d0_set,
    input  wire [D0_SOURCES*$clog2(SETS)-1:0] d0_source_set,
    input  wire [             D0_SOURCES-1:0] d0_source_take,
    output wire [             D0_SOURCES-1:0] d0_source_hit,
    output wire                               d0_store_hit,

    input  wire                   d1_valid,
    input  wire [WAYS*SLOT_W-1:0] d1_array_row,
    input  wire [     WAYS*8-1:0] d1_check_row,
    output wire [WAYS*SLOT_W-1:0] d1_store_row,

    input  wire                   d2_valid,
    input  wire [WAYS*SLOT_W-1:0] d2_row,
    output wire                   d2_cancel,
    output wire [WAYS*SLOT_W-1:0] d2_row_fixed,

    input  wire                    d3_valid,
    input  wire                    d3_cancel,
    input  wire                    d3_write,
    input  wire [$clog2(SETS)-1:0] d3_set,
    input  wire [ WAYS*SLOT_W-1:0] d3_row,
    input  wire [ WAYS*SLOT_W-1:0] d3_resolved_row,
    input  wire [             7:0] d3_entry_check,
    input  wire [        WAYS-1:0] d3_target,
    input  wire                    d3_has_target,
    input  wire [$clog2(WAYS)-1:0] d3_way,
    output wire [ WAYS*SLOT_W-1:0] wr_row,
    output wire [      WAYS*8-1:0] wr_check,

    input  wire       inj_armed,
    input  wire [6:0] inj_bit0,
    input  wire [6:0] inj_bit1,
    input  wire       inj_double,
    input  wire [3:0] inj_way,
    input  wire       inj_target,
    output wire       inj_done,

    output wire                      ecc_valid,
    output wire [$clog2(WAYS+1)-1:0] ecc_ce_count,
    output wire [$clog2(WAYS+1)-1:0] ecc_ue_count,
    output wire                      ecc_hard,
    output wire [  $clog2(SETS)-1:0] ecc_set,
    output wire [  $clog2(WAYS)-1:0] ecc_ce_way,
    output wire [               7:0] ecc_ce_syndrome,
    output wire [  $clog2(WAYS)-1:0] ecc_ue_way
);

  assign d0_source_hit   = {D0_SOURCES{1'b0}};
  assign d0_store_hit    = 1'b0;
  assign d1_store_row    = {(WAYS * SLOT_W) {1'b0}};
  assign d2_cancel       = 1'b0;
  assign d2_row_fixed    = d2_row;
  assign wr_row          = d3_row;
  assign wr_check        = {(WAYS * 8) {1'b0}};
  assign inj_done        = 1'b0;
  assign ecc_valid       = 1'b0;
  assign ecc_ce_count    = {$clog2(WAYS + 1) {1'b0}};
  assign ecc_ue_count    = {$clog2(WAYS + 1) {1'b0}};
  assign ecc_hard        = 1'b0;
  assign ecc_set         = d3_set;
  assign ecc_ce_way      = {$clog2(WAYS) {1'b0}};
  assign ecc_ce_syndrome = 8'd0;
  assign ecc_ue_way      = {$clog2(WAYS) {1'b0}};

endmodule
