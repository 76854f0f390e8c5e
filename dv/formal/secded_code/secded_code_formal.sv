// ============================================================================
// secded_code_formal.sv : SECDED correction and detection, any word
// ============================================================================
module secded_code_props #(
    parameter DATA_W = 64
) (
    input wire [          DATA_W-1:0] data,
    input wire [$clog2(DATA_W+8)-1:0] position,
    input wire [$clog2(DATA_W+8)-1:0] first,
    input wire [$clog2(DATA_W+8)-1:0] second
);

  localparam CODE_W = DATA_W + 8;

  // ==========================================================================
  // Error patterns
  // ==========================================================================
  // One free bit position of the codeword, and a pair of them
  always @(*) begin
    assume (position < CODE_W);
    assume (first < CODE_W);
    assume (second < CODE_W);
    assume (first < second);
  end

  wire [CODE_W-1:0] single_flip = {{(CODE_W - 1) {1'b0}}, 1'b1} << position;
  wire [CODE_W-1:0] double_flip = ({{(CODE_W - 1) {1'b0}}, 1'b1} << first) |
      ({{(CODE_W - 1) {1'b0}}, 1'b1} << second);

  // ==========================================================================
  // Stored word
  // ==========================================================================
  wire [7:0] check;

  bhn_secded #(
      .DATA_W(DATA_W)
  ) u_store (
      .enc_data       (data),
      .enc_check      (check),
      .dec_syndrome   (8'd0),
      .dec_data       ({DATA_W{1'b0}}),
      .dec_check      (8'd0),
      .dec_data_fixed (),
      .dec_check_fixed(),
      .dec_single     (),
      .dec_double     ()
  );

  // ==========================================================================
  // Read back clean, with one flip and with two flips
  // ==========================================================================
  wire [CODE_W-1:0] clean_word = {check, data};
  wire [CODE_W-1:0] single_word = clean_word ^ single_flip;
  wire [CODE_W-1:0] double_word = clean_word ^ double_flip;

  wire [CODE_W-1:0] clean_fixed;
  wire [CODE_W-1:0] single_fixed;
  wire              clean_single;
  wire              clean_double;
  wire              single_single;
  wire              single_double;
  wire              double_single;
  wire              double_double;

  secded_code_read #(
      .DATA_W(DATA_W)
  ) u_clean (
      .word  (clean_word),
      .fixed (clean_fixed),
      .single(clean_single),
      .double(clean_double)
  );

  secded_code_read #(
      .DATA_W(DATA_W)
  ) u_single (
      .word  (single_word),
      .fixed (single_fixed),
      .single(single_single),
      .double(single_double)
  );

  secded_code_read #(
      .DATA_W(DATA_W)
  ) u_double (
      .word  (double_word),
      .fixed (),
      .single(double_single),
      .double(double_double)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(*) begin
    a_clean_passes : assert ((clean_fixed == clean_word) && !clean_single && !clean_double);
    a_single_fixed : assert ((single_fixed == clean_word) && single_single && !single_double);
    a_double_found : assert (double_double && !double_single);
  end

endmodule

// Syndrome from the read word, then the decoder
module secded_code_read #(
    parameter DATA_W = 64
) (
    input  wire [DATA_W+7:0] word,
    output wire [DATA_W+7:0] fixed,
    output wire              single,
    output wire              double
);

  wire [7:0] check;

  bhn_secded #(
      .DATA_W(DATA_W)
  ) u_secded (
      .enc_data       (word[DATA_W-1:0]),
      .enc_check      (check),
      .dec_syndrome   (check ^ word[DATA_W+:8]),
      .dec_data       (word[DATA_W-1:0]),
      .dec_check      (word[DATA_W+:8]),
      .dec_data_fixed (fixed[DATA_W-1:0]),
      .dec_check_fixed(fixed[DATA_W+:8]),
      .dec_single     (single),
      .dec_double     (double)
  );

endmodule

module secded_code_formal (
    input wire [72:0] data,
    input wire [ 6:0] position,
    input wire [ 6:0] first,
    input wire [ 6:0] second
);

  // ==========================================================================
  // Shipped slot and the proof build's format 0 slot
  // ==========================================================================
  secded_code_props #(
      .DATA_W(64)
  ) u_slot64 (
      .data    (data[63:0]),
      .position(position),
      .first   (first),
      .second  (second)
  );

  secded_code_props #(
      .DATA_W(73)
  ) u_slot73 (
      .data    (data),
      .position(position),
      .first   (first),
      .second  (second)
  );

endmodule
