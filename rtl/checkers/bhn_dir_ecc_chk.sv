// ============================================================================
// bhn_dir_ecc_chk.sv : corrected-row store and error event assertions
// ============================================================================
module bhn_dir_ecc_chk #(
    parameter SETS   = 2048,
    parameter WAYS   = 16,
    parameter SLOT_W = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      init_active,
    input logic [  $clog2(SETS)-1:0] d0_set,
    input logic                      d1_valid,
    input logic [               1:0] d1_hit,
    input logic [          WAYS-1:0] d1_hit0,
    input logic [          WAYS-1:0] d1_hit1,
    input logic                      d2_valid,
    input logic                      d2_cancel,
    input logic                      d2_from_store,
    input logic [               1:0] store_valid,
    input logic [               1:0] store_watch,
    input logic [  $clog2(SETS)-1:0] store_set0,
    input logic [  $clog2(SETS)-1:0] store_set1,
    input logic [   WAYS*SLOT_W-1:0] store_row0,
    input logic [   WAYS*SLOT_W-1:0] store_row1,
    input logic [               1:0] fill,
    input logic                      d3_write,
    input logic                      inj_done,
    input logic                      ecc_valid,
    input logic [$clog2(WAYS+1)-1:0] ecc_ce_count,
    input logic [$clog2(WAYS+1)-1:0] ecc_ue_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Store entries
  // ==========================================================================
  watch_needs_valid :
  assert property ((store_watch & ~store_valid) == 2'b00)
  else $error("store entry watched while invalid");

  sets_distinct :
  assert property (store_valid == 2'b11 |-> store_set0 != store_set1)
  else $error("two store entries hold one set");

  fill_free :
  assert property ($onehot0(fill) && ((fill & store_valid) == 2'b00))
  else $error("store fill took a valid entry or two entries");

  init_clears :
  assert property (init_active |=> store_valid == 2'b00)
  else $error("store entry valid after initialization");

  // ==========================================================================
  // Store reads
  // ==========================================================================
  one_entry_read :
  assert property (d1_valid |-> $onehot0(d1_hit))
  else $error("lookup read two store entries");

  hit_copies_agree :
  assert property (d1_valid |-> d1_hit0 == {WAYS{d1_hit[0]}} && d1_hit1 == {WAYS{d1_hit[1]}})
  else $error("store hit copies differ");

  read_entry0_unchanged :
  assert property (d1_valid && d1_hit[0] |-> store_valid[0] && store_set0 == $past(
      d0_set
  ) && $stable(
      store_row0
  ))
  else $error("store entry 0 changed between its match and its read");

  read_entry1_unchanged :
  assert property (d1_valid && d1_hit[1] |-> store_valid[1] && store_set1 == $past(
      d0_set
  ) && $stable(
      store_row1
  ))
  else $error("store entry 1 changed between its match and its read");

  store_row_never_cancels :
  assert property (d2_valid && d2_from_store |-> !d2_cancel)
  else $error("lookup served by the store was cancelled");

  // ==========================================================================
  // Injection and events
  // ==========================================================================
  injection_on_write :
  assert property (inj_done |-> d3_write && !init_active)
  else $error("injection applied without a row write");

  event_counts_ways :
  assert property (ecc_valid |-> (ecc_ce_count != '0) || (ecc_ue_count != '0))
  else $error("error event without a corrected or uncorrectable way");

endmodule

bind bhn_dir_ecc bhn_dir_ecc_chk #(
    .SETS  (SETS),
    .WAYS  (WAYS),
    .SLOT_W(SLOT_W)
) u_dir_ecc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_active  (init_active),
    .d0_set       (d0_set),
    .d1_valid     (d1_valid),
    .d1_hit       (d1_hit_reg),
    .d1_hit0      (d1_hit0_reg),
    .d1_hit1      (d1_hit1_reg),
    .d2_valid     (d2_valid),
    .d2_cancel    (d2_cancel),
    .d2_from_store(d2_from_store_reg),
    .store_valid  (store_valid),
    .store_watch  (store_watch),
    .store_set0   (store_set[0]),
    .store_set1   (store_set[1]),
    .store_row0   (store_row[0]),
    .store_row1   (store_row[1]),
    .fill         (fill),
    .d3_write     (d3_write),
    .inj_done     (inj_done),
    .ecc_valid    (ecc_valid),
    .ecc_ce_count (ecc_ce_count),
    .ecc_ue_count (ecc_ue_count)
);
