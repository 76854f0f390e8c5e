// ============================================================================
// tb_dir_victim.sv : victim way choice against a reference model
// ============================================================================
module tb_dir_victim #(
    parameter WAYS       = 16,
    parameter CNT_W      = 7,
    parameter ITERATIONS = 100000
);

  localparam WAY_W = $clog2(WAYS);

  reg  [      WAYS-1:0] way_valid;
  reg  [      WAYS-1:0] locked;
  reg  [      WAYS-1:0] live_spec;
  reg  [      WAYS-1:0] dead_way;
  reg  [      WAYS-1:0] own_live;
  reg  [WAYS*CNT_W-1:0] count;
  reg  [ WAYS*WAYS-1:0] count_gt;
  reg  [      WAYS-2:0] plru;
  wire                  found;
  wire [      WAYS-1:0] victim;
  wire [     WAY_W-1:0] victim_way;
  wire                  victim_valid;

  bhn_dir_victim #(
      .WAYS(WAYS)
  ) dut (
      .way_valid   (way_valid),
      .locked      (locked),
      .live_spec   (live_spec),
      .dead_way    (dead_way),
      .own_live    (own_live),
      .count_gt    (count_gt),
      .plru        (plru),
      .found       (found),
      .victim      (victim),
      .victim_way  (victim_way),
      .victim_valid(victim_valid)
  );

  // ==========================================================================
  // Reference choice
  // ==========================================================================
  // Node bit 1 sends the walk to the upper half when that half has a
  // candidate.
  function automatic int walk(bit [WAYS-2:0] bits, bit [WAYS-1:0] pool);
    int node = 0, lo = 0, span = WAYS;
    while (span > 1) begin
      int half = span / 2;
      bit any_lo = 0, any_hi = 0, right;
      for (int w = lo; w < lo + half; w++) any_lo |= pool[w];
      for (int w = lo + half; w < lo + span; w++) any_hi |= pool[w];
      right = bits[node] ? any_hi : !any_lo;
      node  = right ? 2 * node + 2 : 2 * node + 1;
      lo    = right ? lo + half : lo;
      span  = half;
    end
    return lo;
  endfunction

  function automatic int reference(output bit expected_found, output bit expected_valid);
    bit [WAYS-1:0] pool = '0, fewest = '0, allowed;
    int least = 1 << CNT_W;
    // Never a locked way or one with the requester's own live bits.
    allowed = ~locked & ~own_live;
    expected_found = (allowed != '0);
    expected_valid = 1;
    for (int w = 0; w < WAYS; w++) begin
      if (allowed[w] && !way_valid[w]) begin
        expected_valid = 0;
        return w;
      end
    end
    for (int w = 0; w < WAYS; w++) begin
      if (allowed[w] && dead_way[w]) begin
        expected_valid = 0;
        return w;
      end
    end
    for (int w = 0; w < WAYS; w++) pool[w] = allowed[w] && !live_spec[w];
    if (pool == 0) pool = allowed;
    for (int w = 0; w < WAYS; w++) begin
      if (pool[w] && int'(count[w*CNT_W+:CNT_W]) < least) least = int'(count[w*CNT_W+:CNT_W]);
    end
    for (int w = 0; w < WAYS; w++) fewest[w] = pool[w] && (int'(count[w*CNT_W+:CNT_W]) == least);
    return walk(plru, fewest);
  endfunction

  // ==========================================================================
  // Random ways with a bias towards few candidates
  // ==========================================================================
  int errors;
  int cases  [string];

  initial begin
    errors = 0;
    for (int i = 0; i < ITERATIONS; i++) begin
      automatic bit expected_found, expected_valid;
      automatic int expected_way;
      way_valid = ($urandom_range(3, 0) == 0) ? WAYS'($urandom()) : '1;
      locked    = WAYS'($urandom()) & WAYS'($urandom());
      if ($urandom_range(15, 0) == 0) locked = '1;
      live_spec = ($urandom_range(1, 0) == 0) ? WAYS'($urandom()) : '0;
      dead_way = ($urandom_range(3, 0) == 0) ? (WAYS'($urandom()) & WAYS'($urandom()) & way_valid) :
          '0;
      own_live = ($urandom_range(3, 0) == 0) ? (WAYS'($urandom()) & live_spec & ~dead_way) : '0;
      if ($urandom_range(31, 0) == 0) own_live = ~locked & way_valid & ~dead_way;
      for (int w = 0; w < WAYS; w++) count[w*CNT_W+:CNT_W] = CNT_W'($urandom_range(4, 0));
      for (int w = 0; w < WAYS; w++) begin
        for (int v = 0; v < WAYS; v++) begin
          count_gt[w*WAYS+v] = count[w*CNT_W+:CNT_W] > count[v*CNT_W+:CNT_W];
        end
      end
      plru = (WAYS - 1)'($urandom());
      #1;
      expected_way = reference(expected_found, expected_valid);
      if (found !== expected_found) begin
        errors++;
        $error("found %b expected %b", found, expected_found);
      end else if (expected_found) begin
        if (victim_way !== WAY_W'(expected_way) || victim !== (WAYS'(1) << expected_way) || victim_valid !== expected_valid) begin
          errors++;
          $error("valid %b locked %b live %b plru %b: way %0d expected %0d", way_valid, locked,
                 live_spec, plru, victim_way, expected_way);
        end
        if (!expected_valid && way_valid[expected_way]) cases["dead_way"]++;
        else if (!expected_valid) cases["free_way"]++;
        else if ((own_live & ~locked) != '0) cases["own_ways_skipped"]++;
        else if ((live_spec & ~locked) == '0) cases["no_live_way"]++;
        else if ((~live_spec & ~locked) == '0) cases["every_way_live"]++;
        else cases["live_ways_skipped"]++;
      end else begin
        cases[(locked=='1)?"all_locked" : "all_own"]++;
      end
      if (errors > 20) break;
    end
    foreach (cases[k]) $display("coverage %s %0d", k, cases[k]);
    if (cases.size() != 8) begin
      errors++;
      $error("a victim case was never reached");
    end
    if (errors == 0) $display("PASS tb_dir_victim ways %0d iterations %0d", WAYS, ITERATIONS);
    else $error("FAIL tb_dir_victim with %0d errors", errors);
    $finish;
  end

endmodule
