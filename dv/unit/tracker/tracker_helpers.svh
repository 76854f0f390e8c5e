// ============================================================================
// tracker_helpers.svh : line lookup, random chance and error count
// ============================================================================
  function automatic int line_index_of(logic [LINE_W-1:0] line);
    for (int l = 0; l < LINES; l++) begin
      if (line_addr(l) [`BHN_ADDR_W-1:6] == line) return l;
    end
    return -1;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask
