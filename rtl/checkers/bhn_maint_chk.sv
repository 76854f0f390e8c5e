// ============================================================================
// bhn_maint_chk.sv : flush sequencer assertions
// ============================================================================
module bhn_maint_chk #(
    parameter SET_W = 11,
    parameter WAY_W = 4,
    parameter EVB_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_active,
    input logic             flush_start,
    input logic             flush_busy,
    input logic             flush_done,
    input logic             fl_valid,
    input logic             fl_ready,
    input logic [SET_W-1:0] fl_set,
    input logic [WAY_W-1:0] fl_way,
    input logic             fl_done_valid,
    input logic             fl_done_retry,
    input logic             fl_done_evict,
    input logic             evb_new_valid,
    input logic [EVB_W-1:0] evb_new_id,
    input logic             evb_end_valid,
    input logic [EVB_W-1:0] evb_end_id
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Model of one flush
  // ==========================================================================
  // Lookups issued and not yet answered, and the eviction entry that the
  // flush waits for.
  int               lookups_out;
  logic             entry_wait;
  logic             entry_known;
  logic             entry_open;
  logic [EVB_W-1:0] entry_id;
  logic             entry_ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookups_out <= 0;
      entry_wait  <= 1'b0;
      entry_known <= 1'b0;
      entry_open  <= 1'b0;
      entry_ended <= 1'b0;
    end else begin
      lookups_out <= lookups_out + int'(fl_valid && fl_ready) - int'(fl_done_valid);
      if (flush_start) begin
        entry_wait  <= 1'b0;
        entry_known <= 1'b0;
        entry_open  <= 1'b0;
        entry_ended <= 1'b0;
      end
      if (fl_done_valid && fl_done_evict && !fl_done_retry) begin
        entry_wait <= 1'b1;
        if (evb_new_valid) begin
          entry_known <= 1'b1;
          entry_id    <= evb_new_id;
        end
      end else if (entry_wait && !entry_known && evb_new_valid) begin
        entry_known <= 1'b1;
        entry_id    <= evb_new_id;
      end
      if (entry_known) begin
        entry_open <= 1'b1;
      end
      if (entry_open && evb_end_valid && evb_end_id == entry_id) begin
        entry_ended <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Busy from start to done, one flush at a time
  // ==========================================================================
  a_start_when_idle :
  assert property (flush_start |-> !flush_busy);

  a_busy_after_start :
  assert property (flush_start |=> flush_busy);

  a_busy_until_done :
  assert property (flush_busy |=> flush_busy || flush_done);

  a_done_drops_busy :
  assert property (flush_done |-> !flush_busy);

  a_done_after_busy :
  assert property (flush_done |-> $past(flush_busy));

  a_offer_only_busy :
  assert property (fl_valid |-> flush_busy);

  a_one_lookup :
  assert property (lookups_out >= 0 && lookups_out <= 1);

  a_no_offer_in_flight :
  assert property (fl_valid |-> lookups_out == 0);

  // ==========================================================================
  // Handshake with the pipeline
  // ==========================================================================
  a_offer_held :
  assert property (fl_valid && !fl_ready |=> fl_valid && $stable({fl_set, fl_way}));

  a_no_lookup_in_init :
  assert property (init_active |-> !fl_ready);

  a_result_expected :
  assert property (fl_done_valid |-> lookups_out == 1);

  a_retry_or_evict :
  assert property (fl_done_valid |-> !(fl_done_retry && fl_done_evict));

  a_insert_follows_evict :
  assert property (fl_done_valid && fl_done_evict && !evb_new_valid |=> evb_new_valid);

  // ==========================================================================
  // Done only after the eviction entry ended
  // ==========================================================================
  a_done_after_entry :
  assert property (flush_done && entry_wait |-> entry_ended);

  a_done_at_once :
  assert property (flush_done && !entry_wait |-> $past(fl_done_valid && !fl_done_retry));

endmodule

bind bhn_maint bhn_maint_chk #(
    .SET_W(SET_W),
    .WAY_W(WAY_W),
    .EVB_W(EVB_W)
) u_bhn_maint_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_active  (init_active),
    .flush_start  (flush_start),
    .flush_busy   (flush_busy),
    .flush_done   (flush_done),
    .fl_valid     (fl_valid),
    .fl_ready     (fl_ready),
    .fl_set       (fl_set),
    .fl_way       (fl_way),
    .fl_done_valid(fl_done_valid),
    .fl_done_retry(fl_done_retry),
    .fl_done_evict(fl_done_evict),
    .evb_new_valid(evb_new_valid),
    .evb_new_id   (evb_new_id),
    .evb_end_valid(evb_end_valid),
    .evb_end_id   (evb_end_id)
);
