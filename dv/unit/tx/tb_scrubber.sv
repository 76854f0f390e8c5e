// ============================================================================
// tb_scrubber.sv : scrubber against a set map and pipeline model
// ============================================================================
module tb_scrubber #(
    parameter SETS   = 2048,
    parameter CYCLES = 40000
);

  localparam int SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int VISIT_DONE = 4;
  localparam int PASS_GAP = 10;
  localparam int INTERLOCK = 3;

  `include "tx_clock.svh"

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic             init_active = 1'b1;
  logic [      5:0] scrub_period = 6'd0;
  logic             tx_held = 1'b0;
  logic [ SETS-1:0] spec_set_map = '0;
  logic             scr_valid;
  logic             scr_urgent;
  logic [SET_W-1:0] scr_set;
  logic             scr_ready = 1'b0;
  logic             scr_done_valid = 1'b0;
  logic             scr_done_cancel = 1'b0;
  logic             scrub_pass_end;
  logic             scrub_parity;

  bhn_scrubber #(
      .SETS(SETS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .scrub_period_next   (scrub_period),
      .tx_held        (tx_held),
      .spec_set_map   (spec_set_map),
      .scr_valid      (scr_valid),
      .scr_urgent     (scr_urgent),
      .scr_set        (scr_set),
      .scr_ready      (scr_ready),
      .scr_done_valid (scr_done_valid),
      .scr_done_cancel(scr_done_cancel),
      .scrub_pass_end (scrub_pass_end),
      .scrub_parity   (scrub_parity)
  );

  // ==========================================================================
  // Set map and pipeline model
  // ==========================================================================
  // Marks come from D3 writes of other lookups. A visit taken in D0 reaches
  // D3 three cycles later and clears its mark unless speculative bits stay.
  // The pipeline takes a plain visit in a free slot and an urgent one after
  // at most the three cycles of the set interlock. A visit that finds an
  // error in its row is cancelled in D3 and writes nothing.
  int mark_rate = 20;
  int free_rate = 10;
  int keep_rate = 30;
  int cancel_rate = 10;
  int urgent_wait = 0;
  int urgent_delay = 0;
  bit traffic_on = 0;
  int visit_set[4];
  bit visit_clear[4];
  bit visit_cancel[4];
  bit visit_valid[4];

  always @(posedge clk) begin
    if (!rst_n) begin
      spec_set_map <= '0;
      for (int k = 0; k < 4; k++) visit_valid[k] = 0;
    end else begin
      // Visit reaching D3
      for (int k = 3; k > 0; k--) begin
        visit_valid[k] = visit_valid[k-1];
        visit_set[k] = visit_set[k-1];
        visit_clear[k] = visit_clear[k-1];
        visit_cancel[k] = visit_cancel[k-1];
      end
      if (visit_valid[3] && visit_clear[3] && !visit_cancel[3]) spec_set_map[visit_set[3]] <= 1'b0;
      visit_valid[0]  = scr_valid && scr_ready;
      visit_set[0]    = scr_set;
      visit_clear[0]  = ($urandom_range(0, 99) >= keep_rate);
      visit_cancel[0] = ($urandom_range(0, 99) < cancel_rate);
      // Marks from other lookups
      if (traffic_on && $urandom_range(0, 99) < mark_rate) begin
        int marked_set;
        marked_set = $urandom_range(0, SETS - 1);
        if (!(visit_valid[3] && visit_set[3] == marked_set)) spec_set_map[marked_set] <= 1'b1;
      end
    end
  end

  // The visit in D3 reports its completion.
  always @(negedge clk) begin
    scr_done_valid  = rst_n && visit_valid[2];
    scr_done_cancel = rst_n && visit_valid[2] && visit_cancel[2];
  end

  always @(negedge clk) begin
    if (!rst_n || !scr_valid) begin
      scr_ready   = 0;
      urgent_wait = 0;
    end else if (scr_urgent) begin
      if (urgent_wait == 0) urgent_delay = $urandom_range(0, INTERLOCK);
      scr_ready = (urgent_wait >= urgent_delay);
      urgent_wait++;
    end else begin
      scr_ready   = ($urandom_range(0, 99) < free_rate);
      urgent_wait = 0;
    end
    if (scr_ready) urgent_wait = 0;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  bit [SETS-1:0] due;
  bit [SETS-1:0] visited;
  int since_take;
  int gap;
  int held_gap;
  int since_pass;
  int worst_gap;
  int passes;
  int visits;
  int urgent_visits;
  int cancels;
  bit in_flight;
  bit parity_model;
  int last_period;

  function automatic int period_of(logic [5:0] field);
    return (field == 0) ? 64 : int'(field);
  endfunction

  always @(posedge clk) begin
    int period;
    int limit;
    if (!rst_n) begin
      due = '0;
      visited = '0;
      since_take = VISIT_DONE;
      gap = 0;
      held_gap = 0;
      since_pass = 0;
      in_flight = 0;
      parity_model = 0;
      last_period = period_of(scrub_period);
    end else begin
      period = period_of(scrub_period);
      limit  = (period > PASS_GAP + INTERLOCK) ? period : PASS_GAP + INTERLOCK;
      if (period != last_period) begin
        gap = 0;
        held_gap = 0;
      end
      if (scrub_parity !== parity_model) fail("pass parity differs from the count of pass ends");
      if (init_active && scr_valid) fail("visit offered during initialization");
      if (scr_urgent && !scr_valid) fail("urgent without a visit");

      // Visits, counted when they leave D3 without a cancel
      if (scr_done_valid) begin
        if (!in_flight) fail("visit done with none in flight");
        in_flight = 0;
        if (scr_done_cancel) begin
          cancels++;
        end else begin
          visited[visit_set[2]] = 1;
          due[visit_set[2]] = 0;
        end
      end
      if (scr_valid && scr_ready) begin
        visits++;
        if (in_flight) fail("visit offered while another is in flight");
        in_flight = 1;
        if (scr_urgent) urgent_visits++;
        if (!spec_set_map[scr_set]) fail($sformatf("visit of unmarked set %0d", scr_set));
        if (visited[scr_set]) fail($sformatf("set %0d visited twice in one pass", scr_set));
        if (gap > worst_gap) worst_gap = gap;
      end

      // Rate while sets are marked
      if (gap > limit) fail($sformatf("no visit for %0d cycles at period %0d", gap, period));
      if (held_gap > ((period < 16) ? limit : 16))
        fail($sformatf("no visit for %0d cycles while a TxBegin is held", held_gap));

      // Passes
      if (scrub_pass_end) begin
        passes++;
        if (due != 0) fail("pass ended before visiting every set marked at its start");
        if (since_take < VISIT_DONE) fail("pass ended before the D3 write of its last visit");
        if (in_flight) fail("pass ended with a visit in flight");
        due = spec_set_map;
        visited = '0;
        parity_model = !parity_model;
        since_pass = 0;
      end else begin
        since_pass++;
      end
      if (spec_set_map == 0 && since_pass > 16 && !init_active)
        fail("no pass end while the map is empty");

      since_take = (scr_valid && scr_ready) ? 1 : since_take + 1;
      if ((scr_valid && scr_ready) || spec_set_map == 0 || init_active) gap = 0;
      else gap++;
      if ((scr_valid && scr_ready) || spec_set_map == 0 || init_active || !tx_held) held_gap = 0;
      else held_gap++;
      last_period = period;
    end
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic run(int cycles, int period, bit held, int marks, int free);
    @(negedge clk);
    scrub_period = period;
    tx_held = held;
    mark_rate = marks;
    free_rate = free;
    traffic_on = 1;
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    do_reset(4);
    init_active = 1;
    repeat (20) @(negedge clk);
    init_active = 0;

    // Period settings and densities
    run(200, 0, 0, 0, 0);
    run(CYCLES / 8, 0, 0, 5, 0);
    run(CYCLES / 8, 0, 1, 5, 0);
    run(CYCLES / 8, 20, 0, 20, 5);
    run(CYCLES / 8, 3, 0, 30, 0);
    run(CYCLES / 8, 63, 1, 50, 30);
    run(CYCLES / 8, 12, 0, 2, 80);

    // Changing period and hold
    for (int k = 0; k < 40; k++) begin
      run(CYCLES / 160, $urandom_range(0, 63), $urandom_range(0, 1), $urandom_range(0, 40),
          $urandom_range(0, 50));
    end

    // Reset, then an early visit
    do_reset(3);
    init_active = 1;
    traffic_on  = 1;
    repeat (10) @(negedge clk);
    init_active = 0;
    run(CYCLES / 8, 0, 0, 20, 100);

    // Drain every mark
    keep_rate   = 0;
    cancel_rate = 0;
    run(6000, 1, 1, 0, 0);
    if (spec_set_map != 0) fail("marks left after the drain");

    $display("passes %0d, visits %0d, urgent %0d, cancelled %0d, longest gap %0d", passes, visits,
             urgent_visits, cancels, worst_gap);
    if (passes == 0 || visits == 0 || urgent_visits == 0 || cancels == 0)
      fail("no pass, visit, urgent visit or cancelled visit");
    if (errors == 0) $display("PASS tb_scrubber SETS=%0d", SETS);
    else $error("FAIL tb_scrubber SETS=%0d: %0d errors", SETS, errors);
    $finish;
  end

  initial begin
    repeat (20 * CYCLES) @(posedge clk);
    $error("FAIL tb_scrubber: watchdog");
    $finish;
  end

endmodule
