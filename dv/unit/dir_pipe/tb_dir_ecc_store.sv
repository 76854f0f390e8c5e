// ============================================================================
// tb_dir_ecc_store.sv : row check unit under random lookups and faults
// ============================================================================
module tb_dir_ecc_store;

  localparam SETS = 4;
  localparam WAYS = 2;
  localparam SLOT_W = 16;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam CNT_W = $clog2(WAYS + 1);
  localparam ROW_BITS = WAYS * SLOT_W;
  localparam CHECK_BITS = WAYS * 8;
  localparam CYCLES = 20000;
  localparam logic [SLOT_W-1:0] POISON_SLOT = SLOT_W'(3);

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

  // Wrong bits of a codeword as read, against the row last written
  function automatic int code_faults(logic [SLOT_W-1:0] data, logic [7:0] check,
                                     logic [SLOT_W-1:0] intended);
    return $countones(data ^ intended) + $countones(check ^ encode(intended));
  endfunction

  // ==========================================================================
  // Array with stuck cells, and the rows as written
  // ==========================================================================
  // Each set may hold one stuck data cell. A row write rewrites the whole row,
  // so the array also holds at most one injected flip per set, and no codeword
  // reads with more than two wrong bits.
  logic [  ROW_BITS-1:0] array_row       [SETS];
  logic [CHECK_BITS-1:0] array_check     [SETS];
  logic [  ROW_BITS-1:0] written_row     [SETS];
  logic [      SETS-1:0] stuck_on;
  logic [      SETS-1:0] stuck_value;
  int                    stuck_bit       [SETS];

  // ==========================================================================
  // Design under test and its pipeline
  // ==========================================================================
  logic                  init_active;
  logic                  d0_valid;
  logic [     SET_W-1:0] d0_set;
  logic                  d0_store_hit;
  logic                  d1_valid;
  logic [     SET_W-1:0] d1_set;
  logic                  d1_from_store;
  logic [  ROW_BITS-1:0] d1_array_row;
  logic [CHECK_BITS-1:0] d1_check_row;
  logic [  ROW_BITS-1:0] d1_store_row;
  logic                  d2_valid;
  logic [     SET_W-1:0] d2_set;
  logic [  ROW_BITS-1:0] d2_row;
  logic                  d2_cancel;
  logic [  ROW_BITS-1:0] d2_row_fixed;
  logic                  d3_valid;
  logic [     SET_W-1:0] d3_set;
  logic                  d3_cancel;
  logic                  d3_update;
  logic [  ROW_BITS-1:0] d3_fixed;
  logic [  ROW_BITS-1:0] d3_new_row;
  logic                  d3_write;
  logic [  ROW_BITS-1:0] d3_row;
  logic [  ROW_BITS-1:0] d3_resolved_row;
  logic [           7:0] d3_entry_check;
  logic [    SLOT_W-1:0] d3_stale_slot;
  logic [      WAYS-1:0] d3_target;
  logic                  d3_has_target;
  logic [     WAY_W-1:0] d3_way;
  logic [  ROW_BITS-1:0] wr_row;
  logic [CHECK_BITS-1:0] wr_check;
  logic                  inj_armed;
  logic [           6:0] inj_bit0;
  logic [           6:0] inj_bit1;
  logic                  inj_double;
  logic [           3:0] inj_way;
  logic                  inj_target;
  logic                  inj_done;
  logic                  ecc_valid;
  logic [     CNT_W-1:0] ecc_ce_count;
  logic [     CNT_W-1:0] ecc_ue_count;
  logic                  ecc_hard;
  logic [     SET_W-1:0] ecc_set;
  logic [     WAY_W-1:0] ecc_ce_way;
  logic [           7:0] ecc_ce_syndrome;
  logic [     WAY_W-1:0] ecc_ue_way;

  bhn_dir_ecc #(
      .SETS  (SETS),
      .WAYS  (WAYS),
      .SLOT_W(SLOT_W)
  ) u_ecc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .d0_set         (d0_set),
      .d0_source_set  (d0_set),
      .d0_source_take (d0_valid),
      .d0_source_hit  (),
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
      .d3_resolved_row(d3_resolved_row),
      .d3_entry_check (d3_entry_check),
      .d3_target      (d3_target),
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
      .ecc_hard       (ecc_hard),
      .ecc_set        (ecc_set),
      .ecc_ce_way     (ecc_ce_way),
      .ecc_ce_syndrome(ecc_ce_syndrome),
      .ecc_ue_way     (ecc_ue_way)
  );

  // Array read with the stuck cells
  always_comb begin
    d1_array_row = array_row[d1_set];
    d1_check_row = array_check[d1_set];
    if (stuck_on[d1_set]) d1_array_row[stuck_bit[d1_set]] = stuck_value[d1_set];
  end

  assign d3_write = d3_cancel || (d3_valid && d3_update);
  assign d3_row   = d3_cancel ? d3_fixed : d3_new_row;

  // The target way takes the new entry with its check bits, so its resolved
  // slot may differ
  always_comb begin
    d3_target       = '0;
    d3_entry_check  = encode(d3_row[d3_way*SLOT_W+:SLOT_W]);
    d3_resolved_row = d3_row;
    if (d3_has_target && !d3_cancel) begin
      d3_target[d3_way]                      = 1'b1;
      d3_resolved_row[d3_way*SLOT_W+:SLOT_W] = d3_stale_slot;
    end
  end

  // ==========================================================================
  // Store model
  // ==========================================================================
  // A cancel whose set is not held fills a free entry, entry 0 first, unless
  // its write carries an injected flip. A completed lookup of a held set frees
  // its entry, and so does an injected write. Every write of a held set
  // updates its row.
  logic [         1:0] model_valid;
  logic [         1:0] model_watch;
  logic [   SET_W-1:0] model_set    [2];
  logic [ROW_BITS-1:0] model_row    [2];
  logic [         1:0] model_d1_hit;
  logic [         1:0] d0_match;
  logic [         1:0] d3_match;
  logic                inject;
  logic                fill_any;
  logic [         1:0] fill;

  always_comb begin
    for (int entry = 0; entry < 2; entry++) begin
      d0_match[entry] = d0_valid && model_valid[entry] && (model_set[entry] == d0_set);
      d3_match[entry] = model_valid[entry] && (model_set[entry] == d3_set);
    end
    inject   = inj_armed && d3_write;
    fill_any = d3_valid && d3_cancel && !inject && (d3_match == 2'b00);
    fill[0]  = fill_any && !model_valid[0];
    fill[1]  = fill_any && model_valid[0] && !model_valid[1];
  end

  // ==========================================================================
  // Expected results carried down the pipeline
  // ==========================================================================
  logic [      WAYS-1:0] d1_single;
  logic [      WAYS-1:0] d1_double;
  logic [CHECK_BITS-1:0] d1_syndrome;
  logic                  d1_stuck_error;
  logic                  d1_watch;
  logic                  d2_from_store;
  logic [      WAYS-1:0] d2_single;
  logic [      WAYS-1:0] d2_double;
  logic [CHECK_BITS-1:0] d2_syndrome;
  logic                  d2_stuck_error;
  logic                  d2_watch;
  logic                  d2_hard;
  logic                  d3_hard;
  logic [      WAYS-1:0] d3_single;
  logic [      WAYS-1:0] d3_double;
  logic [CHECK_BITS-1:0] d3_syndrome;
  logic                  d3_stuck_error;

  // ==========================================================================
  // Test
  // ==========================================================================
  int                    errors;
  int                    store_reads;
  int                    cancels;
  int                    second_entry_reads;
  int                    injections;

  // Required rows
  int                    match_beside_fill;
  int                    full_store_cancels;
  int                    fills_after_full;
  int                    held_injections;
  int                    hard_reports;

  logic [      SETS-1:0] went_to_array;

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

  // Store entries, D0 hit and fill choice against the model
  task automatic check_store();
    if (d0_store_hit !== (d0_match != 2'b00))
      fail_check($sformatf("set %0d store hit %b, expected %b", d0_set, d0_store_hit, d0_match));
    if (u_ecc.fill !== fill)
      fail_check($sformatf("set %0d filled entries %b, expected %b", d3_set, u_ecc.fill, fill));
    if ((u_ecc.store_valid !== model_valid) || (u_ecc.store_watch !== model_watch))
      fail_check($sformatf(
                 "store valid %b watch %b, expected %b %b",
                 u_ecc.store_valid,
                 u_ecc.store_watch,
                 model_valid,
                 model_watch
                 ));
    for (int entry = 0; entry < 2; entry++) begin
      if (model_valid[entry] && ((u_ecc.store_set[entry] !== model_set[entry])
          || (u_ecc.store_row[entry] !== model_row[entry])))
        fail_check($sformatf(
                   "store entry %0d holds set %0d row %h, expected set %0d row %h",
                   entry,
                   u_ecc.store_set[entry],
                   u_ecc.store_row[entry],
                   model_set[entry],
                   model_row[entry]
                   ));
    end
  endtask

  // D1 store read, and the faults of the array read
  task automatic check_d1();
    logic [ROW_BITS-1:0] intended;
    int faults;
    intended       = written_row[d1_set];
    d1_single      = '0;
    d1_double      = '0;
    d1_syndrome    = '0;
    d1_stuck_error = 1'b0;
    d1_watch       = (model_d1_hit & model_watch) != 2'b00;
    if (!d1_valid) return;
    if (d1_store_row !== ((model_d1_hit != 2'b00) ? intended : '0))
      fail_check($sformatf(
                 "set %0d store read %h, expected %h (entries %b)",
                 d1_set,
                 d1_store_row,
                 intended,
                 model_d1_hit
                 ));
    for (int w = 0; w < WAYS; w++) begin
      faults = code_faults(d1_array_row[w*SLOT_W+:SLOT_W], d1_check_row[w*8+:8],
                           intended[w*SLOT_W+:SLOT_W]);
      if (faults > 2)
        fail_check($sformatf("set %0d way %0d read with %0d faults", d1_set, w, faults));
      d1_single[w]        = faults == 1;
      d1_double[w]        = faults == 2;
      d1_syndrome[w*8+:8] = encode(d1_array_row[w*SLOT_W+:SLOT_W]) ^ d1_check_row[w*8+:8];
    end
    d1_stuck_error = stuck_on[d1_set]
        && (array_row[d1_set][stuck_bit[d1_set]] != stuck_value[d1_set]);
  endtask

  // D2 cancel and decision row
  task automatic check_d2();
    logic [ROW_BITS-1:0] expected;
    logic error;
    d2_hard = 1'b0;
    if (!d2_valid) return;
    error    = (d2_single | d2_double) != '0;
    expected = written_row[d2_set];
    if (!d2_from_store) begin
      for (int w = 0; w < WAYS; w++) if (d2_double[w]) expected[w*SLOT_W+:SLOT_W] = POISON_SLOT;
    end
    if (d2_cancel !== (error && !d2_from_store))
      fail_check($sformatf(
                 "set %0d cancel %b, expected %b", d2_set, d2_cancel, error && !d2_from_store));
    if (d2_row_fixed !== expected)
      fail_check($sformatf("set %0d decision row %h, expected %h", d2_set, d2_row_fixed, expected));
    d2_hard = d2_from_store && d2_watch && error;
  endtask

  // D3 error event
  task automatic check_d3();
    int ce_way;
    int ue_way;
    if (ecc_valid !== (d3_cancel || d3_hard))
      fail_check($sformatf("set %0d event %b, expected %b", d3_set, ecc_valid, d3_cancel || d3_hard
                 ));
    if (ecc_valid !== 1'b1) return;
    ce_way = 0;
    ue_way = 0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (d3_single[w]) ce_way = w;
      if (d3_double[w]) ue_way = w;
    end
    if ((ecc_hard !== d3_hard) || (ecc_set !== d3_set) || (ecc_ce_count !== CNT_W'($countones(
            d3_single
        ))) || (ecc_ue_count !== CNT_W'($countones(
            d3_double
        ))))
      fail_check($sformatf(
                 "set %0d event hard %b ce %0d ue %0d, expected hard %b ce %0d ue %0d",
                 d3_set,
                 ecc_hard,
                 ecc_ce_count,
                 ecc_ue_count,
                 d3_hard,
                 $countones(
                     d3_single
                 ),
                 $countones(
                     d3_double
                 )
                 ));
    if ((d3_single != '0) && ((ecc_ce_way !== WAY_W'(ce_way))
        || (ecc_ce_syndrome !== d3_syndrome[ce_way*8+:8])))
      fail_check($sformatf(
                 "set %0d corrected way %0d syndrome %h, expected %0d %h",
                 d3_set,
                 ecc_ce_way,
                 ecc_ce_syndrome,
                 ce_way,
                 d3_syndrome[ce_way*8+:8]
                 ));
    if ((d3_double != '0) && (ecc_ue_way !== WAY_W'(ue_way)))
      fail_check($sformatf("set %0d uncorrectable way %0d, expected %0d", d3_set, ecc_ue_way, ue_way
                 ));
  endtask

  // Model state after the clock edge
  task automatic update_model();
    logic [1:0] hit;
    logic [1:0] matched;
    logic [1:0] filled;
    logic       injected;
    hit      = model_d1_hit;
    matched  = d3_match;
    filled   = fill;
    injected = inject;
    for (int entry = 0; entry < 2; entry++) begin
      if (filled[entry]) begin
        model_valid[entry] = 1'b1;
        model_watch[entry] = 1'b1;
        model_set[entry]   = d3_set;
      end else if (d3_write && matched[entry] && injected) begin
        model_valid[entry] = 1'b0;
        model_watch[entry] = 1'b0;
      end else begin
        if (d3_valid && !d3_cancel && matched[entry]) model_valid[entry] = 1'b0;
        if (d3_valid && d3_cancel && matched[entry]) model_watch[entry] = 1'b1;
        else if (d1_valid && hit[entry]) model_watch[entry] = 1'b0;
      end
      if (filled[entry] || (d3_write && matched[entry])) model_row[entry] = d3_row;
    end
    model_d1_hit = d0_match;
  endtask

  // Required rows seen in this cycle, before the clock edge
  task automatic count_rows();
    if (d0_valid && ((d0_match[0] && fill[1]) || (d0_match[1] && fill[0]))) match_beside_fill++;
    if (d3_valid && d3_cancel && (d3_match != 2'b00)) fail_check("lookup of a held set cancelled");
    if (d3_write && inject && (d3_match != 2'b00)) held_injections++;
    if (ecc_valid && ecc_hard && d3_hard && d3_stuck_error) hard_reports++;

    // Cancel with both entries held, then a fill of its set
    if ((fill != 2'b00) && went_to_array[d3_set]) fills_after_full++;
    if (d3_valid) went_to_array[d3_set] = 1'b0;
    if (d3_valid && d3_cancel && !inject && (d3_match == 2'b00) && (model_valid == 2'b11)) begin
      full_store_cancels++;
      went_to_array[d3_set] = 1'b1;
    end
  endtask

  logic [SETS-1:0] busy;

  initial begin
    errors             = 0;
    store_reads        = 0;
    cancels            = 0;
    second_entry_reads = 0;
    injections         = 0;
    match_beside_fill  = 0;
    full_store_cancels = 0;
    fills_after_full   = 0;
    held_injections    = 0;
    hard_reports       = 0;
    went_to_array      = '0;
    init_active        = 1'b0;
    d0_valid           = 1'b0;
    d0_set             = '0;
    d3_update          = 1'b0;
    d3_new_row         = '0;
    d3_stale_slot      = '0;
    d3_has_target      = 1'b0;
    d3_way             = '0;
    inj_armed          = 1'b0;
    inj_bit0           = '0;
    inj_bit1           = '0;
    inj_double         = 1'b0;
    inj_way            = '0;
    inj_target         = 1'b0;
    stuck_on           = '0;
    stuck_value        = '0;
    model_valid        = '0;
    model_watch        = '0;
    model_d1_hit       = '0;
    for (int s = 0; s < SETS; s++) stuck_bit[s] = 0;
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
      d3_stale_slot = SLOT_W'($urandom());
      d3_has_target = $urandom_range(1, 0);
      d3_way        = WAY_W'($urandom_range(WAYS - 1, 0));

      // Stuck cells come and go, one set at a time, and single-bit injections
      if ($urandom_range(63, 0) == 0) begin
        int chosen;
        chosen              = $urandom_range(SETS - 1, 0);
        stuck_on[chosen]    = !stuck_on[chosen];
        stuck_bit[chosen]   = $urandom_range(ROW_BITS - 1, 0);
        stuck_value[chosen] = $urandom_range(1, 0);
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
      check_store();
      check_d1();
      check_d2();
      check_d3();
      if (d3_write) begin
        check_write();
        if (inj_done) injections++;
      end
      count_rows();

      // Writes that drive the unit are nonblocking, to avoid a race with its
      // registers at the same edge
      @(posedge clk);
      if (d3_write && !init_active) begin
        array_row[d3_set]   <= wr_row;
        array_check[d3_set] <= wr_check;
        written_row[d3_set] <= d3_row;
      end
      if (inj_done) inj_armed <= 1'b0;
      update_model();

      // Stage registers of the pipeline around the unit
      d3_valid       <= d2_valid;
      d3_set         <= d2_set;
      d3_cancel      <= d2_cancel;
      d3_fixed       <= d2_row_fixed;
      d3_hard        <= d2_hard;
      d3_single      <= d2_single;
      d3_double      <= d2_double;
      d3_syndrome    <= d2_syndrome;
      d3_stuck_error <= d2_stuck_error;
      d2_valid       <= d1_valid;
      d2_set         <= d1_set;
      d2_row         <= (d1_from_store ? '0 : d1_array_row) | d1_store_row;
      d2_from_store  <= d1_from_store;
      d2_single      <= d1_single;
      d2_double      <= d1_double;
      d2_syndrome    <= d1_syndrome;
      d2_stuck_error <= d1_stuck_error;
      d2_watch       <= d1_watch;
      d1_valid       <= d0_valid;
      d1_set         <= d0_set;
      d1_from_store  <= d0_store_hit;
      if (d2_cancel) cancels++;
      if (d1_valid && d1_from_store) begin
        store_reads++;
        if (model_d1_hit[1]) second_entry_reads++;
      end
      @(negedge clk);
    end

    $display("tb_dir_ecc_store rows: D0 match beside a fill %0d, cancel with both entries held %0d",
             match_beside_fill, full_store_cancels);
    $display("tb_dir_ecc_store rows: fill after both held %0d", fills_after_full);
    $display("tb_dir_ecc_store rows: injected write to a held set %0d, hard error report %0d",
             held_injections, hard_reports);
    if (cancels == 0) fail_check("no lookup was cancelled");
    if (store_reads == 0) fail_check("no lookup read the store");
    if (second_entry_reads == 0) fail_check("no lookup read the second store entry");
    if (injections == 0) fail_check("no injection was applied");
    if (match_beside_fill == 0) fail_check("no D0 store match beside a fill of the other entry");
    if (fills_after_full == 0) fail_check("no fill of a set whose cancel found both entries held");
    if (held_injections == 0) fail_check("no injected write to a held set");
    if (hard_reports == 0) fail_check("no hard error report over a stuck cell");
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
    d1_valid       = 1'b0;
    d2_valid       = 1'b0;
    d3_valid       = 1'b0;
    d3_cancel      = 1'b0;
    d1_set         = '0;
    d2_set         = '0;
    d3_set         = '0;
    d1_from_store  = 1'b0;
    d2_row         = '0;
    d3_fixed       = '0;
    d2_from_store  = 1'b0;
    d2_single      = '0;
    d2_double      = '0;
    d2_syndrome    = '0;
    d2_stuck_error = 1'b0;
    d2_watch       = 1'b0;
    d3_hard        = 1'b0;
    d3_single      = '0;
    d3_double      = '0;
    d3_syndrome    = '0;
    d3_stuck_error = 1'b0;
  end

endmodule
