// ============================================================================
// dir_pipe_victim.svh : pseudo-LRU and holder count of the directory models
// ============================================================================
  // A PLRU node bit of 1 sends the next victim to the upper half
  function automatic bit [WAYS-2:0] plru_touch(bit [WAYS-2:0] bits, int way);
    int node = 0, lo = 0, span = WAYS;
    for (int l = 0; l < LEVELS; l++) begin
      int half = span / 2;
      bit right = (way >= lo + half);
      bits[node] = !right;
      node       = right ? 2 * node + 2 : 2 * node + 1;
      lo         = right ? lo + half : lo;
      span       = half;
    end
    return bits;
  endfunction

  function automatic int plru_pick(bit [WAYS-2:0] bits, bit [WAYS-1:0] pool);
    int node = 0, lo = 0, span = WAYS;
    for (int l = 0; l < LEVELS; l++) begin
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

  // Holder counts of the victim choice saturate at four, and a coarse entry
  // counts as four.
  function automatic int holder_count(entry_t e);
    int sat = (NUM_CORES < 4) ? NUM_CORES : 4;
    int n = $countones(holders_of(e));
    if (e.dir_state != DS_I && e.coarse) return sat;
    return (n > sat) ? sat : n;
  endfunction
