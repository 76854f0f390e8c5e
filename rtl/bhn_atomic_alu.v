// ============================================================================
// bhn_atomic_alu.v : far atomic arithmetic on one 64-bit word
// ============================================================================
module bhn_atomic_alu (
    input  wire         clk,
    input  wire         load,
    input  wire [  2:0] op,
    input  wire [ 63:0] line_word,
    input  wire [127:0] operand_row,
    output reg  [ 63:0] new_value
);

  localparam [2:0] OP_SWAP = 3'd0;
  localparam [2:0] OP_CAS = 3'd1;
  localparam [2:0] OP_ADD = 3'd2;
  localparam [2:0] OP_AND = 3'd3;
  localparam [2:0] OP_OR = 3'd4;
  localparam [2:0] OP_XOR = 3'd5;
  localparam HALF_W = 32;

  // ==========================================================================
  // Input register and low half of the add
  // ==========================================================================
  // The add is split at bit 32 with the carry registered, so each half is a
  // 32-bit add in its own cycle whatever adder synthesis picks.
  wire [HALF_W:0] low_sum = {1'b0, line_word[HALF_W-1:0]} + {1'b0, operand_row[HALF_W-1:0]};
  reg  [    63:0] old_value_reg;
  reg  [   127:0] operand_reg;
  reg  [HALF_W:0] low_sum_reg;

  always @(posedge clk) begin
    if (load) begin
      old_value_reg <= line_word;
      operand_reg   <= operand_row;
      low_sum_reg   <= low_sum;
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  wire [63:0] old_value = old_value_reg;

  // Compare value in the low word, swap value in the high word
  wire [63:0] value = operand_reg[63:0];
  wire [63:0] swap_value = operand_reg[127:64];
  wire [HALF_W-1:0] high_sum = old_value[63:HALF_W] + value[63:HALF_W] +
      {{(HALF_W - 1) {1'b0}}, low_sum_reg[HALF_W]};
  wire [63:0] sum = {high_sum, low_sum_reg[HALF_W-1:0]};

  // Codes 6 and 7 never reach the slice, and they leave the word unchanged.
  always @(*) begin
    case (op)
      OP_SWAP: new_value = value;
      OP_CAS:  new_value = (old_value == value) ? swap_value : old_value;
      OP_ADD:  new_value = sum;
      OP_AND:  new_value = old_value & value;
      OP_OR:   new_value = old_value | value;
      OP_XOR:  new_value = old_value ^ value;
      default: new_value = old_value;
    endcase
  end

endmodule
