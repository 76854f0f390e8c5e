// ============================================================================
// bhn_secded.v : Hsiao SECDED encoder and decoder
// ============================================================================
module bhn_secded #(
    parameter DATA_W = 64
) (
    input  wire [DATA_W-1:0] enc_data,
    output wire [       7:0] enc_check,
    input  wire [       7:0] dec_syndrome,
    input  wire [DATA_W-1:0] dec_data,
    input  wire [       7:0] dec_check,
    output wire [DATA_W-1:0] dec_data_fixed,
    output wire [       7:0] dec_check_fixed,
    output wire              dec_single,
    output wire              dec_double
);

  localparam CHECK_W = 8;
  localparam MAX_DATA_W = 120;

  // ==========================================================================
  // Parity check matrix
  // ==========================================================================
  // Data column j is the j-th odd-weight byte of weight 3 or more, taken by
  // weight and then by value: the 56 weight-3 columns, the 56 weight-5
  // columns, then the 8 weight-7 columns that only slots past 112 bits use.
  function [CHECK_W*MAX_DATA_W-1:0] column_table;
    input integer total;
    integer weight;
    integer value;
    integer position;
    integer ones;
    integer count;
    begin
      column_table = {(CHECK_W * MAX_DATA_W) {1'b0}};
      count        = 0;
      for (weight = 3; weight < CHECK_W; weight = weight + 2) begin
        for (value = 0; value < (1 << CHECK_W); value = value + 1) begin
          ones = 0;
          for (position = 0; position < CHECK_W; position = position + 1) begin
            ones = ones + ((value >> position) & 1);
          end
          if ((ones == weight) && (count < total)) begin
            column_table[count*CHECK_W+:CHECK_W] = value[CHECK_W-1:0];
            count = count + 1;
          end
        end
      end
    end
  endfunction

  localparam [CHECK_W*MAX_DATA_W-1:0] COLUMNS = column_table(MAX_DATA_W);

  // Data bits that check bit i covers
  function [DATA_W-1:0] row_mask;
    input integer row;
    integer index;
    begin
      row_mask = {DATA_W{1'b0}};
      for (index = 0; index < DATA_W; index = index + 1) begin
        row_mask[index] = COLUMNS[index*CHECK_W+row];
      end
    end
  endfunction

  // ==========================================================================
  // Encoder
  // ==========================================================================
  genvar g;
  generate
    for (g = 0; g < CHECK_W; g = g + 1) begin : g_encode
      localparam [DATA_W-1:0] MASK = row_mask(g);
      assign enc_check[g] = ^(enc_data & MASK);
    end
  endgenerate

  // ==========================================================================
  // Decoder
  // ==========================================================================
  wire [ DATA_W-1:0] data_hit;
  wire [CHECK_W-1:0] check_hit;

  generate
    for (g = 0; g < DATA_W; g = g + 1) begin : g_data_hit
      assign data_hit[g] = (dec_syndrome == COLUMNS[g*CHECK_W+:CHECK_W]);
    end
    for (g = 0; g < CHECK_W; g = g + 1) begin : g_check_hit
      assign check_hit[g] = (dec_syndrome == (8'd1 << g));
    end
  endgenerate

  assign dec_data_fixed  = dec_data ^ data_hit;
  assign dec_check_fixed = dec_check ^ check_hit;
  assign dec_single      = (|data_hit) || (|check_hit);
  assign dec_double      = (dec_syndrome != 8'd0) && !dec_single;

endmodule
