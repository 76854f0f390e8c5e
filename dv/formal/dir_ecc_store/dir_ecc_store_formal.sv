// ============================================================================
// dir_ecc_store_formal.sv : corrected-row store reads the fault-free row
// ============================================================================
module dir_ecc_store_props #(
    parameter SETS   = 2,
    parameter WAYS   = 2,
    parameter SLOT_W = 8
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    init_active,
    // lookups entering D0
    input wire                    d0_valid,
    input wire [$clog2(SETS)-1:0] d0_set,
    // faults on the array read in D1
    input wire [ WAYS*SLOT_W-1:0] row_fault,
    input wire [      WAYS*8-1:0] check_fault,
    // D3 writes of lookups that were not cancelled
    input wire                    write_update,
    input wire [ WAYS*SLOT_W-1:0] update_row,
    input wire                    has_target,
    input wire [$clog2(WAYS)-1:0] target_way,
    // error injection
    input wire                    inj_armed,
    input wire [             6:0] inj_bit0,
    input wire [             6:0] inj_bit1,
    input wire                    inj_double,
    input wire [             3:0] inj_way,
    input wire                    inj_target
);

  localparam SET_W = $clog2(SETS);
  localparam ROW_BITS = WAYS * SLOT_W;
  localparam CHECK_BITS = WAYS * 8;

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // ==========================================================================
  // Lookup stages D1 to D3
  // ==========================================================================
  reg                   d1_valid_reg;
  reg                   d2_valid_reg;
  reg                   d3_valid_reg;
  reg  [     SET_W-1:0] d1_set_reg;
  reg  [     SET_W-1:0] d2_set_reg;
  reg  [     SET_W-1:0] d3_set_reg;
  reg                   d1_store_reg;
  reg                   d2_store_reg;
  reg                   d3_cancel_reg;
  reg  [  ROW_BITS-1:0] d2_row_reg;
  reg  [  ROW_BITS-1:0] d3_fixed_reg;

  wire                  d0_store_hit;
  wire                  d2_cancel;
  wire [  ROW_BITS-1:0] d1_store_row;
  wire [  ROW_BITS-1:0] d1_array_row;
  wire [CHECK_BITS-1:0] d1_check_row;
  wire [  ROW_BITS-1:0] d2_row_fixed;

  always @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_reg  <= 1'b0;
      d2_valid_reg  <= 1'b0;
      d3_valid_reg  <= 1'b0;
      d3_cancel_reg <= 1'b0;
    end else begin
      d1_valid_reg  <= d0_valid;
      d2_valid_reg  <= d1_valid_reg;
      d3_valid_reg  <= d2_valid_reg;
      d3_cancel_reg <= d2_cancel;
    end
  end

  always @(posedge clk) begin
    d1_set_reg   <= d0_set;
    d2_set_reg   <= d1_set_reg;
    d3_set_reg   <= d2_set_reg;
    d1_store_reg <= d0_store_hit;
    d2_store_reg <= d1_store_reg;
    d2_row_reg   <= (d1_array_row & {ROW_BITS{!d1_store_reg}}) | d1_store_row;
    d3_fixed_reg <= d2_row_fixed;
  end

  // The set interlock keeps one lookup of a set in D1 to D3, and no lookup
  // runs during initialization.
  always @(*) begin
    if (d0_valid) begin
      assume (!(d1_valid_reg && (d1_set_reg == d0_set)));
      assume (!(d2_valid_reg && (d2_set_reg == d0_set)));
      assume (!(d3_valid_reg && (d3_set_reg == d0_set)));
    end
    if (init_active) begin
      assume (!d0_valid && !d1_valid_reg && !d2_valid_reg && !d3_valid_reg);
    end
  end

  // A cancel writes its corrected row, any other lookup may write its own
  wire                   d3_write = d3_cancel_reg || (d3_valid_reg && write_update);
  wire    [ROW_BITS-1:0] d3_row = d3_cancel_reg ? d3_fixed_reg : update_row;

  // ==========================================================================
  // Fault-free array
  // ==========================================================================
  // Each set's row as the lookups wrote it. A cancel's write-back changes
  // nothing here, and initialization writes zeros.
  reg     [ROW_BITS-1:0] intended_reg                                               [0:SETS-1];
  integer                set_index;

  always @(posedge clk) begin
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
      if (init_active) begin
        intended_reg[set_index] <= {ROW_BITS{1'b0}};
      end else if (d3_write && !d3_cancel_reg && (d3_set_reg == set_index)) begin
        intended_reg[set_index] <= d3_row;
      end
    end
  end

  wire [ROW_BITS-1:0] d1_intended = intended_reg[d1_set_reg];
  wire [ROW_BITS-1:0] d2_intended = intended_reg[d2_set_reg];

  // The array read holds at most one wrong bit in each way's codeword: a
  // stuck cell, an injected flip or any other single fault.
  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [7:0] check;
      wire [SLOT_W+7:0] fault = {check_fault[way*8+:8], row_fault[way*SLOT_W+:SLOT_W]};

      bhn_secded #(
          .DATA_W(SLOT_W)
      ) u_check (
          .enc_data       (d1_intended[way*SLOT_W+:SLOT_W]),
          .enc_check      (check),
          .dec_syndrome   (8'd0),
          .dec_data       ({SLOT_W{1'b0}}),
          .dec_check      (8'd0),
          .dec_data_fixed (),
          .dec_check_fixed(),
          .dec_single     (),
          .dec_double     ()
      );

      always @(*) begin
        assume ((fault & (fault - 1'b1)) == {(SLOT_W + 8) {1'b0}});
      end

      assign d1_array_row[way*SLOT_W+:SLOT_W] = d1_intended[way*SLOT_W+:SLOT_W]
          ^ row_fault[way*SLOT_W+:SLOT_W];
      assign d1_check_row[way*8+:8] = check ^ check_fault[way*8+:8];
    end
  endgenerate

  // ==========================================================================
  // Design under proof
  // ==========================================================================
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
      .d1_valid       (d1_valid_reg),
      .d1_array_row   (d1_array_row),
      .d1_check_row   (d1_check_row),
      .d1_store_row   (d1_store_row),
      .d2_valid       (d2_valid_reg),
      .d2_row         (d2_row_reg),
      .d2_cancel      (d2_cancel),
      .d2_row_fixed   (d2_row_fixed),
      .d3_valid       (d3_valid_reg),
      .d3_cancel      (d3_cancel_reg),
      .d3_write       (d3_write),
      .d3_set         (d3_set_reg),
      .d3_row         (d3_row),
      .d3_resolved_row(d3_row),
      .d3_entry_check (8'd0),
      .d3_target      ({WAYS{1'b0}}),
      .d3_has_target  (has_target),
      .d3_way         (target_way),
      .wr_row         (),
      .wr_check       (),
      .inj_armed      (inj_armed),
      .inj_bit0       (inj_bit0),
      .inj_bit1       (inj_bit1),
      .inj_double     (inj_double),
      .inj_way        (inj_way),
      .inj_target     (inj_target),
      .inj_done       (),
      .ecc_valid      (),
      .ecc_ce_count   (),
      .ecc_ue_count   (),
      .ecc_hard       (),
      .ecc_set        (),
      .ecc_ce_way     (),
      .ecc_ce_syndrome(),
      .ecc_ue_way     ()
  );

  // Store entries inside the unit
  wire [      1:0] store_valid = u_ecc.store_valid;
  wire [SET_W-1:0] store_set0 = u_ecc.store_set[0];
  wire [SET_W-1:0] store_set1 = u_ecc.store_set[1];
  wire [      1:0] fill = u_ecc.fill;
  wire [      1:0] d3_match = u_ecc.d3_match;

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A lookup of a held set always reads the store, so a cancel never finds
  // its own set held.
  always @(*) begin
    if (reset_seen && rst_n) begin
      a_store_read : assert (!(d1_valid_reg && d1_store_reg) || (d1_store_row == d1_intended));
      a_store_not_cancelled : assert (!(d2_valid_reg && d2_store_reg) || !d2_cancel);
      a_decided_row : assert (!d2_valid_reg || (d2_row_fixed == d2_intended));
      a_fill_free : assert (((fill & store_valid) == 2'b00) && (fill != 2'b11));
      a_sets_distinct : assert ((store_valid != 2'b11) || (store_set0 != store_set1));
      a_held_not_cancelled : assert (!(d3_valid_reg && d3_cancel_reg) || (d3_match == 2'b00));
    end
  end

endmodule

module dir_ecc_store_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        init_active,
    input wire        d0_valid,
    input wire [ 1:0] d0_set,
    input wire [15:0] row_fault,
    input wire [15:0] check_fault,
    input wire        write_update,
    input wire [15:0] update_row,
    input wire        has_target,
    input wire        target_way,
    input wire        inj_armed,
    input wire [ 6:0] inj_bit0,
    input wire [ 6:0] inj_bit1,
    input wire        inj_double,
    input wire [ 3:0] inj_way,
    input wire        inj_target
);

  // ==========================================================================
  // Proof build's 2 sets, and 4 sets
  // ==========================================================================
  // With 2 sets the two store entries always leave a free entry for a fill,
  // so a cancel that finds both entries held, and goes to the array only,
  // needs 4 sets.
  dir_ecc_store_props #(
      .SETS(2)
  ) u_sets2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_active (init_active),
      .d0_valid    (d0_valid),
      .d0_set      (d0_set[0]),
      .row_fault   (row_fault),
      .check_fault (check_fault),
      .write_update(write_update),
      .update_row  (update_row),
      .has_target  (has_target),
      .target_way  (target_way),
      .inj_armed   (inj_armed),
      .inj_bit0    (inj_bit0),
      .inj_bit1    (inj_bit1),
      .inj_double  (inj_double),
      .inj_way     (inj_way),
      .inj_target  (inj_target)
  );

  dir_ecc_store_props #(
      .SETS(4)
  ) u_sets4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_active (init_active),
      .d0_valid    (d0_valid),
      .d0_set      (d0_set),
      .row_fault   (row_fault),
      .check_fault (check_fault),
      .write_update(write_update),
      .update_row  (update_row),
      .has_target  (has_target),
      .target_way  (target_way),
      .inj_armed   (inj_armed),
      .inj_bit0    (inj_bit0),
      .inj_bit1    (inj_bit1),
      .inj_double  (inj_double),
      .inj_way     (inj_way),
      .inj_target  (inj_target)
  );

endmodule
