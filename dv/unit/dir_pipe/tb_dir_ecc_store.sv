// ============================================================================
// tb_dir_ecc_store.sv : row check unit under random lookups and faults
// ============================================================================
module tb_dir_ecc_store;

  localparam SETS = 4;
  localparam WAYS = 2;
  localparam SLOT_W = 16;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam ROW_BITS = WAYS * SLOT_W;
  localparam CHECK_BITS = WAYS * 8;
  localparam CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ==========================================================================
  // Reference code
  // ==========================================================================
  // Data column j is the j-th odd-weight byte of weight 3 or more, by weight
  // and then by value.
  function automatic logic [7:0] encode(logic [SLOT_W-1:0] slot);
    logic [7:0] check;
    int         index;
    check = '0;
    index = 0;
    for (int weight = 3; weight <= 7; weight += 2) begin
      for (int value = 0; value < 256; value++) begin
        if (($countones(value[7:0]) == weight) && (index < SLOT_W)) begin
          if (slot[index]) check ^= value[7:0];
          index++;
        end
      end
    end
    return check;
  endfunction

  // ==========================================================================
  // Array with a stuck cell, and the rows as written
  // ==========================================================================
  logic [      ROW_BITS-1:0] array_row     [SETS];
  logic [    CHECK_BITS-1:0] array_check   [SETS];
  logic [      ROW_BITS-1:0] written_row   [SETS];
  int                        stuck_set;
  int                        stuck_bit;
  logic                      stuck_value;
  logic                      stuck_on;

  // ==========================================================================
  // Design under test and its pipeline
  // ==========================================================================
  logic                      init_active;
  logic                      d0_valid;
  logic [         SET_W-1:0] d0_set;
  logic                      d0_store_hit;
  logic                      d1_valid;
  logic [         SET_W-1:0] d1_set;
  logic                      d1_from_store;
  logic [      ROW_BITS-1:0] d1_array_row;
  logic [    CHECK_BITS-1:0] d1_check_row;
  logic [      ROW_BITS-1:0] d1_store_row;
  logic                      d2_valid;
  logic [         SET_W-1:0] d2_set;
  logic [      ROW_BITS-1:0] d2_row;
  logic                      d2_cancel;
  logic [      ROW_BITS-1:0] d2_row_fixed;
  logic                      d3_valid;
  logic [         SET_W-1:0] d3_set;
  logic                      d3_cancel;
  logic                      d3_update;
  logic [      ROW_BITS-1:0] d3_fixed;
  logic [      ROW_BITS-1:0] d3_new_row;
  logic                      d3_write;
  logic [      ROW_BITS-1:0] d3_row;
  logic                      d3_has_target;
  logic [         WAY_W-1:0] d3_way;
  logic [      ROW_BITS-1:0] wr_row;
  logic [    CHECK_BITS-1:0] wr_check;
  logic                      inj_armed;
  logic [               6:0] inj_bit0;
  logic [               6:0] inj_bit1;
  logic                      inj_double;
  logic [               3:0] inj_way;
  logic                      inj_target;
  logic                      inj_done;
  logic                      ecc_valid;
  logic [$clog2(WAYS+1)-1:0] ecc_ce_count;
  logic [$clog2(WAYS+1)-1:0] ecc_ue_count;

  bhn_dir_ecc #(
      .SETS  (SETS),
      .WAYS  (WAYS),
      .SLOT_W(SLOT_W)
  ) u_ecc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .d0_set         (d0_set),
      .d0_store_hit   (d0_store_hit),
      .d1_valid       (d1_valid),
      .d1_array_row   (d1_array_row),
      .d1_check_row   (d1_check_row),
      .d1_store_row   (d1_store_row),
      .d2_valid       (d2_valid),
      .d2_row         (d2_row),
      .d2_cancel      (d2_cancel),
      .d2_row_fixed   (d2_row_fixed),
      .d3_valid       (d3_valid),
      .d3_cancel      (d3_cancel),
      .d3_write       (d3_write),
      .d3_set         (d3_set),
      .d3_row         (d3_row),
      .d3_has_target  (d3_has_target),
      .d3_way         (d3_way),
      .wr_row         (wr_row),
      .wr_check       (wr_check),
      .inj_armed      (inj_armed),
      .inj_bit0       (inj_bit0),
      .inj_bit1       (inj_bit1),
      .inj_double     (inj_double),
      .inj_way        (inj_way),
      .inj_target     (inj_target),
      .inj_done       (inj_done),
      .ecc_valid      (ecc_valid),
      .ecc_ce_count   (ecc_ce_count),
      .ecc_ue_count   (ecc_ue_count),
      .ecc_hard       (),
      .ecc_set        (),
      .ecc_ce_way     (),
      .ecc_ce_syndrome(),
      .ecc_ue_way     ()
  );

  // Array read with the stuck cell
  always_comb begin
    d1_array_row = array_row[d1_set];
    d1_check_row = array_check[d1_set];
    if (stuck_on && (stuck_set == int'(d1_set))) d1_array_row[stuck_bit] = stuck_value;
  end

  assign d3_write = d3_cancel || (d3_valid && d3_update);
  assign d3_row   = d3_cancel ? d3_fixed : d3_new_row;

  // ==========================================================================
  // Test
  // ==========================================================================
  int errors;
  int store_reads;
  int cancels;
  int second_entry_reads;
  int injections;

  task automatic fail_check(string what);
    errors++;
    if (errors < 20) $error("%s", what);
  endtask

  // Expected array write, with the injected flips of section 7 applied
  task automatic check_write();
    logic [ROW_BITS-1:0] row;
    logic [CHECK_BITS-1:0] check;
    int flip_way;
    row = d3_row;
    for (int w = 0; w < WAYS; w++) check[w*8+:8] = encode(d3_row[w*SLOT_W+:SLOT_W]);
    if (inj_armed) begin
      flip_way = (inj_target && d3_has_target) ? int'(d3_way) : int'(inj_way);
      for (int k = 0; k < 2; k++) begin
        int code_bit;
        code_bit = (k == 0) ? int'(inj_bit0) : int'(inj_bit1);
        if ((k == 1) && !inj_double) continue;
        if ((k == 1) && (inj_bit1 == inj_bit0)) continue;
        if (flip_way >= WAYS) continue;
        if (code_bit < SLOT_W) row[flip_way*SLOT_W+code_bit] ^= 1'b1;
        else if ((code_bit >= 64) && (code_bit < 72)) check[flip_way*8+code_bit-64] ^= 1'b1;
      end
      if (!inj_done) fail_check("armed injection not applied to a row write");
    end
    if ((wr_row != row) || (wr_check != check))
      fail_check($sformatf(
                 "set %0d written %h/%h, expected %h/%h", d3_set, wr_row, wr_check, row, check));
  endtask

  logic [SETS-1:0] busy;

  initial begin
    errors             = 0;
    store_reads        = 0;
    cancels            = 0;
    second_entry_reads = 0;
    injections         = 0;
    init_active        = 1'b0;
    d0_valid           = 1'b0;
    d0_set             = '0;
    d3_update          = 1'b0;
    d3_new_row         = '0;
    d3_has_target      = 1'b0;
    d3_way             = '0;
    inj_armed          = 1'b0;
    inj_bit0           = '0;
    inj_bit1           = '0;
    inj_double         = 1'b0;
    inj_way            = '0;
    inj_target         = 1'b0;
    stuck_on           = 1'b0;
    stuck_set          = 0;
    stuck_bit          = 0;
    stuck_value        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Initialization writes zeros, whose check bits are zero
    init_active = 1'b1;
    for (int s = 0; s < SETS; s++) begin
      array_row[s]   = '0;
      array_check[s] = '0;
      written_row[s] = '0;
    end
    @(negedge clk);
    init_active = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Lookup into D0, kept apart from the sets in D1 to D3
      busy          = '0;
      busy[d1_set]  = d1_valid;
      busy[d2_set]  = busy[d2_set] || d2_valid;
      busy[d3_set]  = busy[d3_set] || d3_valid;
      d0_set        = SET_W'($urandom_range(SETS - 1, 0));
      d0_valid      = ($urandom_range(3, 0) != 0) && !busy[d0_set];

      // D3 of a lookup that is not cancelled may write a new row
      d3_update     = $urandom_range(1, 0);
      d3_new_row    = {$urandom(), $urandom()};
      d3_has_target = $urandom_range(1, 0);
      d3_way        = WAY_W'($urandom_range(WAYS - 1, 0));

      // A stuck cell now and then, and rare single-bit injections
      if ($urandom_range(199, 0) == 0) begin
        stuck_on    = !stuck_on;
        stuck_set   = $urandom_range(SETS - 1, 0);
        stuck_bit   = $urandom_range(ROW_BITS - 1, 0);
        stuck_value = $urandom_range(1, 0);
      end
      if (!inj_armed && ($urandom_range(49, 0) == 0)) begin
        inj_armed  = 1'b1;
        inj_bit0   = 7'($urandom_range(71, 0));
        inj_bit1   = inj_bit0;
        inj_double = 1'b0;
        inj_way    = 4'($urandom_range(WAYS, 0));
        inj_target = $urandom_range(1, 0);
      end

      #1;
      if (d3_write) begin
        check_write();
        if (inj_done) injections++;
      end

      @(posedge clk);
      // Array and rows as written
      if (d3_write && !init_active) begin
        array_row[d3_set]   = wr_row;
        array_check[d3_set] = wr_check;
        if (!d3_cancel) written_row[d3_set] = d3_row;
      end
      if (inj_done) inj_armed = 1'b0;

      // Stage registers of the pipeline around the unit
      d3_valid      <= d2_valid;
      d3_set        <= d2_set;
      d3_cancel     <= d2_cancel;
      d3_fixed      <= d2_row_fixed;
      d2_valid      <= d1_valid;
      d2_set        <= d1_set;
      d2_row        <= (d1_from_store ? '0 : d1_array_row) | d1_store_row;
      d1_valid      <= d0_valid;
      d1_set        <= d0_set;
      d1_from_store <= d0_store_hit;
      if (d2_cancel) cancels++;
      if (d1_valid && d1_from_store) begin
        store_reads++;
        if (u_ecc.d1_hit_reg[1]) second_entry_reads++;
      end
      @(negedge clk);
    end

    if (cancels == 0) fail_check("no lookup was cancelled");
    if (store_reads == 0) fail_check("no lookup read the store");
    if (second_entry_reads == 0) fail_check("no lookup read the second store entry");
    if (injections == 0) fail_check("no injection was applied");
    if (errors == 0)
      $display(
          "PASS tb_dir_ecc_store cycles %0d cancels %0d store reads %0d (second entry %0d)",
          CYCLES,
          cancels,
          store_reads,
          second_entry_reads
      );
    else $error("FAIL tb_dir_ecc_store with %0d errors", errors);
    $finish;
  end

  initial begin
    d1_valid      = 1'b0;
    d2_valid      = 1'b0;
    d3_valid      = 1'b0;
    d3_cancel     = 1'b0;
    d1_set        = '0;
    d2_set        = '0;
    d3_set        = '0;
    d1_from_store = 1'b0;
    d2_row        = '0;
    d3_fixed      = '0;
  end

endmodule
