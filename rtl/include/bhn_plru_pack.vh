// ============================================================================
// bhn_plru_pack.vh : PLRU sets packed per 64-bit row
// ============================================================================
// This function is included inside a module body. Sets are packed in powers
// of two, so a set's slot is its low set bits, and at least two rows are kept
// because the RAM wrapper needs an address bit.
function integer bhn_plru_sets_per_row;
  input integer ways;
  input integer sets;
  integer fit;
  begin
    fit                   = 64 / (ways - 1);
    bhn_plru_sets_per_row = 1;
    while ((bhn_plru_sets_per_row * 2 <= fit) && (bhn_plru_sets_per_row * 2 <= sets / 2)) begin
      bhn_plru_sets_per_row = bhn_plru_sets_per_row * 2;
    end
  end
endfunction
