// ============================================================================
// bhn_dir_ecc.v : directory row check, correction and store
// ============================================================================
module bhn_dir_ecc #(
    parameter SETS       = 2048,
    parameter WAYS       = 16,
    parameter SLOT_W     = 64,
    parameter D0_SOURCES = 1
) (
    input wire clk,
    input wire rst_n,
    input wire init_active,

    // ------------------------------------------------------------------------
    // D0: corrected-row store compare
    // ------------------------------------------------------------------------
    // The chosen set is read by the bound checkers only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           $clog2(SETS)-1:0] d0_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [D0_SOURCES*$clog2(SETS)-1:0] d0_source_set,
    input  wire [             D0_SOURCES-1:0] d0_source_take,
    output wire [             D0_SOURCES-1:0] d0_source_hit,
    output wire                               d0_store_hit,

    // ------------------------------------------------------------------------
    // D1: syndromes and store read
    // ------------------------------------------------------------------------
    input  wire                   d1_valid,
    input  wire [WAYS*SLOT_W-1:0] d1_array_row,
    input  wire [     WAYS*8-1:0] d1_check_row,
    output wire [WAYS*SLOT_W-1:0] d1_store_row,

    // ------------------------------------------------------------------------
    // D2: cancel and correction
    // ------------------------------------------------------------------------
    input  wire                   d2_valid,
    input  wire [WAYS*SLOT_W-1:0] d2_row,
    output wire                   d2_cancel,
    output wire [WAYS*SLOT_W-1:0] d2_row_fixed,

    // ------------------------------------------------------------------------
    // D3: row write and store upkeep
    // ------------------------------------------------------------------------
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

    // ------------------------------------------------------------------------
    // Error injection
    // ------------------------------------------------------------------------
    input  wire       inj_armed,
    input  wire [6:0] inj_bit0,
    input  wire [6:0] inj_bit1,
    input  wire       inj_double,
    input  wire [3:0] inj_way,
    input  wire       inj_target,
    output wire       inj_done,

    // ------------------------------------------------------------------------
    // Error events at D3
    // ------------------------------------------------------------------------
    output wire                      ecc_valid,
    output wire [$clog2(WAYS+1)-1:0] ecc_ce_count,
    output wire [$clog2(WAYS+1)-1:0] ecc_ue_count,
    output wire                      ecc_hard,
    output wire [  $clog2(SETS)-1:0] ecc_set,
    output wire [  $clog2(WAYS)-1:0] ecc_ce_way,
    output wire [               7:0] ecc_ce_syndrome,
    output wire [  $clog2(WAYS)-1:0] ecc_ue_way
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam CNT_W = $clog2(WAYS + 1);
  localparam ROW_BITS = WAYS * SLOT_W;
  localparam CHECK_W = 8;
  localparam CODE_W = 64 + CHECK_W;
  localparam FLIP_DATA_W = (SLOT_W < 64) ? SLOT_W : 64;
  localparam [31:0] WAYS_WORD = WAYS;
  localparam [1:0] STATE_POISON = 2'd3;
  localparam [SLOT_W-1:0] POISON_SLOT = {{(SLOT_W - 2) {1'b0}}, STATE_POISON};

  genvar way;
  genvar entry;
  genvar code_bit;
  genvar source;

  // ==========================================================================
  // D0: store compare
  // ==========================================================================
  wire [           1:0] store_valid;
  wire [           1:0] store_watch;
  wire [     SET_W-1:0] store_set     [0:1];
  wire [  ROW_BITS-1:0] store_row     [0:1];

  wire [           1:0] d0_match;

  // Each source's set meets both entries beside the source choice, and the
  // one-hot take selects the results, so no compare follows the choice. A
  // cycle without a lookup matches no entry.
  wire [D0_SOURCES-1:0] source_match0;
  wire [D0_SOURCES-1:0] source_match1;

  generate
    for (source = 0; source < D0_SOURCES; source = source + 1) begin : g_source
      wire [SET_W-1:0] set = d0_source_set[source*SET_W+:SET_W];

      assign source_match0[source] = store_valid[0] && (store_set[0] == set);
      assign source_match1[source] = store_valid[1] && (store_set[1] == set);
    end
  endgenerate

  assign d0_match[0]   = (source_match0 & d0_source_take) != {D0_SOURCES{1'b0}};
  assign d0_match[1]   = (source_match1 & d0_source_take) != {D0_SOURCES{1'b0}};
  assign d0_source_hit = source_match0 | source_match1;

  assign d0_store_hit  = d0_match != 2'b00;

  // Each way slot of the store read has its own copy of the hit, because a
  // single register would load every bit of the row.
  (* keep *) reg [WAYS-1:0] d1_hit0_reg;
  (* keep *) reg [WAYS-1:0] d1_hit1_reg;
  reg [1:0] d1_hit_reg;

  always @(posedge clk) begin
    d1_hit0_reg <= {WAYS{d0_match[0]}};
    d1_hit1_reg <= {WAYS{d0_match[1]}};
    d1_hit_reg  <= d0_match;
  end

  // ==========================================================================
  // D1: syndromes and store read
  // ==========================================================================
  wire [WAYS*CHECK_W-1:0] d1_syndrome;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_check
      wire [CHECK_W-1:0] check;

      /* verilator lint_off PINCONNECTEMPTY */
      bhn_secded #(
          .DATA_W(SLOT_W)
      ) u_syndrome (
          .enc_data       (d1_array_row[way*SLOT_W+:SLOT_W]),
          .enc_check      (check),
          .dec_syndrome   ({CHECK_W{1'b0}}),
          .dec_data       ({SLOT_W{1'b0}}),
          .dec_check      ({CHECK_W{1'b0}}),
          .dec_data_fixed (),
          .dec_check_fixed(),
          .dec_single     (),
          .dec_double     ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign d1_syndrome[way*CHECK_W+:CHECK_W] = check ^ d1_check_row[way*CHECK_W+:CHECK_W];

      assign d1_store_row[way*SLOT_W+:SLOT_W] =
          (store_row[0][way*SLOT_W+:SLOT_W] & {SLOT_W{d1_hit0_reg[way]}})
          | (store_row[1][way*SLOT_W+:SLOT_W] & {SLOT_W{d1_hit1_reg[way]}});
    end
  endgenerate

  reg [WAYS*CHECK_W-1:0] d2_syndrome_reg;
  reg                    d2_error_reg;
  reg                    d2_from_store_reg;
  reg                    d2_watch_reg;

  always @(posedge clk) begin
    d2_syndrome_reg   <= d1_syndrome;
    d2_error_reg      <= d1_syndrome != {(WAYS * CHECK_W) {1'b0}};
    d2_from_store_reg <= d1_hit_reg != 2'b00;
    d2_watch_reg      <= (d1_hit_reg & store_watch) != 2'b00;
  end

  // ==========================================================================
  // D2: cancel, correction and poisoned ways
  // ==========================================================================
  // A row read from the store is already correct, so the array's syndrome
  // only reports on it and never changes it.
  wire [WAYS-1:0] single;
  wire [WAYS-1:0] double;

  assign d2_cancel = d2_valid && d2_error_reg && !d2_from_store_reg;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_fix
      wire [SLOT_W-1:0] slot = d2_row[way*SLOT_W+:SLOT_W];
      wire [SLOT_W-1:0] fixed;

      /* verilator lint_off PINCONNECTEMPTY */
      bhn_secded #(
          .DATA_W(SLOT_W)
      ) u_correct (
          .enc_data       ({SLOT_W{1'b0}}),
          .enc_check      (),
          .dec_syndrome   (d2_syndrome_reg[way*CHECK_W+:CHECK_W]),
          .dec_data       (slot),
          .dec_check      ({CHECK_W{1'b0}}),
          .dec_data_fixed (fixed),
          .dec_check_fixed(),
          .dec_single     (single[way]),
          .dec_double     (double[way])
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign d2_row_fixed[way*SLOT_W+:SLOT_W] = d2_from_store_reg ? slot
          : double[way] ? POISON_SLOT : fixed;
    end
  endgenerate

  // Event summary
  wire                  d2_hard = d2_valid && d2_from_store_reg && d2_watch_reg && d2_error_reg;
  wire    [  CNT_W-1:0] ce_count;
  wire    [  CNT_W-1:0] ue_count;
  reg     [  WAY_W-1:0] ce_way;
  reg     [  WAY_W-1:0] ue_way;
  reg     [CHECK_W-1:0] ce_syndrome;
  integer               scan;

  bhn_popcount #(
      .WIDTH(WAYS)
  ) u_ce_count (
      .in_vec(single),
      .count (ce_count)
  );

  bhn_popcount #(
      .WIDTH(WAYS)
  ) u_ue_count (
      .in_vec(double),
      .count (ue_count)
  );

  // Lowest way of each kind
  always @(*) begin
    ce_way      = {WAY_W{1'b0}};
    ue_way      = {WAY_W{1'b0}};
    ce_syndrome = {CHECK_W{1'b0}};
    for (scan = WAYS - 1; scan >= 0; scan = scan - 1) begin
      if (single[scan]) begin
        ce_way      = scan[WAY_W-1:0];
        ce_syndrome = d2_syndrome_reg[scan*CHECK_W+:CHECK_W];
      end
      if (double[scan]) begin
        ue_way = scan[WAY_W-1:0];
      end
    end
  end

  reg               d3_event_reg;
  reg               d3_hard_reg;
  reg [  CNT_W-1:0] d3_ce_count_reg;
  reg [  CNT_W-1:0] d3_ue_count_reg;
  reg [  WAY_W-1:0] d3_ce_way_reg;
  reg [  WAY_W-1:0] d3_ue_way_reg;
  reg [CHECK_W-1:0] d3_ce_syndrome_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d3_event_reg <= 1'b0;
    end else begin
      d3_event_reg <= d2_cancel || d2_hard;
    end
  end

  always @(posedge clk) begin
    d3_hard_reg        <= d2_hard;
    d3_ce_count_reg    <= ce_count;
    d3_ue_count_reg    <= ue_count;
    d3_ce_way_reg      <= ce_way;
    d3_ue_way_reg      <= ue_way;
    d3_ce_syndrome_reg <= ce_syndrome;
  end

  assign ecc_valid       = d3_event_reg;
  assign ecc_ce_count    = d3_ce_count_reg;
  assign ecc_ue_count    = d3_ue_count_reg;
  assign ecc_hard        = d3_hard_reg;
  assign ecc_set         = d3_set;
  assign ecc_ce_way      = d3_ce_way_reg;
  assign ecc_ce_syndrome = d3_ce_syndrome_reg;
  assign ecc_ue_way      = d3_ue_way_reg;

  // ==========================================================================
  // D3: check bits and injected flips
  // ==========================================================================
  // The new entry arrives with its check bits, and each resolved slot is
  // encoded here. The target way selects finished check bits.
  wire inject = inj_armed && d3_write && !init_active;
  wire [WAY_W-1:0] flip_way = (inj_target && d3_has_target) ? d3_way : inj_way[WAY_W-1:0];
  wire flip_way_valid = (inj_target && d3_has_target) || ({28'd0, inj_way} < WAYS_WORD);

  wire [CODE_W-1:0] flip_bits;

  assign inj_done = inject;

  generate
    for (code_bit = 0; code_bit < CODE_W; code_bit = code_bit + 1) begin : g_flip_bit
      localparam [31:0] BIT_WORD = code_bit;
      assign flip_bits[code_bit] = (inj_bit0 == BIT_WORD[6:0])
          || (inj_double && (inj_bit1 == BIT_WORD[6:0]));
    end

    for (way = 0; way < WAYS; way = way + 1) begin : g_write
      localparam [31:0] WAY_WORD = way;
      wire [CHECK_W-1:0] resolved_check;
      wire [CHECK_W-1:0] check = d3_target[way] ? d3_entry_check : resolved_check;
      wire flip = inject && flip_way_valid && (flip_way == WAY_WORD[WAY_W-1:0]);
      wire [SLOT_W-1:0] data_flip;

      /* verilator lint_off PINCONNECTEMPTY */
      bhn_secded #(
          .DATA_W(SLOT_W)
      ) u_encode (
          .enc_data       (d3_resolved_row[way*SLOT_W+:SLOT_W]),
          .enc_check      (resolved_check),
          .dec_syndrome   ({CHECK_W{1'b0}}),
          .dec_data       ({SLOT_W{1'b0}}),
          .dec_check      ({CHECK_W{1'b0}}),
          .dec_data_fixed (),
          .dec_check_fixed(),
          .dec_single     (),
          .dec_double     ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      if (SLOT_W > FLIP_DATA_W) begin : g_wide
        assign data_flip = {{(SLOT_W - FLIP_DATA_W) {1'b0}}, flip_bits[FLIP_DATA_W-1:0]};
      end else begin : g_narrow
        assign data_flip = flip_bits[FLIP_DATA_W-1:0];
      end

      assign wr_row[way*SLOT_W+:SLOT_W] = d3_row[way*SLOT_W+:SLOT_W] ^ (data_flip & {SLOT_W{flip}});
      assign wr_check[way*CHECK_W+:CHECK_W] = check ^ (flip_bits[64+:CHECK_W] & {CHECK_W{flip}});
    end
  endgenerate

  // ==========================================================================
  // Corrected-row store
  // ==========================================================================
  // A cancelled lookup parks its corrected row here until its next attempt
  // completes, so that attempt reads a good row even over a stuck cell. The
  // entry is then freed, because a row served from the store hides later
  // errors of its array row from every lookup. Every write of a held set keeps
  // the copy current.
  //
  // A fill takes a free entry, entry 0 first. The entry that D0 matches is
  // valid in that cycle, so no fill replaces it before its D1 read, and the
  // set interlock keeps every other write of its set out of D3 in that cycle.
  // The load of the row registers therefore depends on D3 alone and never on
  // the choice of D0.
  wire [1:0] d3_match;
  wire [1:0] fill;
  wire       fill_any = d3_valid && d3_cancel && !inject && (d3_match == 2'b00);

  assign d3_match[0] = store_valid[0] && (store_set[0] == d3_set);
  assign d3_match[1] = store_valid[1] && (store_set[1] == d3_set);
  assign fill[0]     = fill_any && !store_valid[0];
  assign fill[1]     = fill_any && store_valid[0] && !store_valid[1];

  generate
    for (entry = 0; entry < 2; entry = entry + 1) begin : g_store
      reg                 valid_reg;
      reg                 watch_reg;
      reg  [   SET_W-1:0] set_reg;
      reg  [ROW_BITS-1:0] row_reg;

      wire                hit_read = d1_valid && d1_hit_reg[entry];
      wire                written = d3_write && d3_match[entry];
      wire                completed = d3_valid && !d3_cancel && d3_match[entry];
      wire                recancel = d3_valid && d3_cancel && d3_match[entry];

      always @(posedge clk) begin
        if (!rst_n || init_active) begin
          valid_reg <= 1'b0;
          watch_reg <= 1'b0;
        end else if (fill[entry]) begin
          valid_reg <= 1'b1;
          watch_reg <= 1'b1;
        end else if (written && inject) begin
          valid_reg <= 1'b0;
          watch_reg <= 1'b0;
        end else begin
          if (completed) begin
            valid_reg <= 1'b0;
          end
          if (recancel) begin
            watch_reg <= 1'b1;
          end else if (hit_read) begin
            watch_reg <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (fill[entry]) begin
          set_reg <= d3_set;
        end
        if (fill[entry] || written) begin
          row_reg <= d3_row;
        end
      end

      assign store_valid[entry] = valid_reg;
      assign store_watch[entry] = watch_reg;
      assign store_set[entry]   = set_reg;
      assign store_row[entry]   = row_reg;
    end
  endgenerate

endmodule
