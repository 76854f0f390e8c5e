// ============================================================================
// bhn_secded_chk.sv : SECDED encoder and decoder assertions
// ============================================================================
module bhn_secded_chk #(
    parameter DATA_W = 64
) (
    input logic [DATA_W-1:0] enc_data,
    input logic [       7:0] enc_check,
    input logic [       7:0] dec_syndrome,
    input logic [DATA_W-1:0] dec_data,
    input logic [       7:0] dec_check,
    input logic [DATA_W-1:0] dec_data_fixed,
    input logic [       7:0] dec_check_fixed,
    input logic              dec_single,
    input logic              dec_double
);

  localparam CODE_W = DATA_W + 8;

  // ==========================================================================
  // Reference code
  // ==========================================================================
  // Codeword bit p below DATA_W is data bit p, with the p-th odd-weight column
  // of weight 3 or more (by weight, then by value). Check bit i is e_i.
  function automatic logic [8*CODE_W-1:0] column_list();
    logic [8*CODE_W-1:0] list;
    int                  count;
    list  = '0;
    count = 0;
    for (int weight = 3; weight <= 7; weight += 2) begin
      for (int value = 0; value < 256; value++) begin
        if (($countones(value[7:0]) == weight) && (count < DATA_W)) begin
          list[8*count+:8] = value[7:0];
          count++;
        end
      end
    end
    for (int i = 0; i < 8; i++) list[8*(DATA_W+i)+:8] = 8'(1 << i);
    return list;
  endfunction

  localparam logic [8*CODE_W-1:0] COLUMNS = column_list();

  logic [       7:0] reference_check;
  logic [CODE_W-1:0] named_bit;

  always_comb begin
    reference_check = '0;
    for (int j = 0; j < DATA_W; j++) begin
      if (enc_data[j]) reference_check ^= COLUMNS[8*j+:8];
    end
    for (int p = 0; p < CODE_W; p++) begin
      named_bit[p] = (dec_syndrome == COLUMNS[8*p+:8]);
    end
  end

  wire known_enc = !$isunknown({enc_data, enc_check});
  wire known_dec = !$isunknown(
      {dec_syndrome, dec_data, dec_check, dec_data_fixed, dec_check_fixed, dec_single, dec_double}
  );
  wire [CODE_W-1:0] read_word = {dec_check, dec_data};
  wire [CODE_W-1:0] fixed_word = {dec_check_fixed, dec_data_fixed};

  // ==========================================================================
  // Encoder and decoder
  // ==========================================================================
  // The unit has no clock, so every property is sampled whenever one of its
  // inputs changes, on the settled values of the time step before.
  default clocking cb @(enc_data or dec_syndrome or dec_data or dec_check);
  endclocking

  a_encode :
  assert property (known_enc |-> enc_check == reference_check);

  a_clean_passes :
  assert property (known_dec && (dec_syndrome == 8'd0) |->
      !dec_single && !dec_double && (fixed_word == read_word));

  a_single_fixed :
  assert property (known_dec && (named_bit != '0) |->
      dec_single && !dec_double && (fixed_word == (read_word ^ named_bit)));

  a_double_found :
  assert property (known_dec && (dec_syndrome != 8'd0) && !(^dec_syndrome) |->
      dec_double && !dec_single);

endmodule

bind bhn_secded bhn_secded_chk #(
    .DATA_W(DATA_W)
) u_secded_chk (
    .enc_data       (enc_data),
    .enc_check      (enc_check),
    .dec_syndrome   (dec_syndrome),
    .dec_data       (dec_data),
    .dec_check      (dec_check),
    .dec_data_fixed (dec_data_fixed),
    .dec_check_fixed(dec_check_fixed),
    .dec_single     (dec_single),
    .dec_double     (dec_double)
);
