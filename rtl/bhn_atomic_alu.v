// ============================================================================
// bhn_atomic_alu.v : far atomic arithmetic on one 64-bit word
// ============================================================================
module bhn_atomic_alu (
    input  wire [  2:0] op,
    input  wire [ 63:0] old_value,
    input  wire [127:0] operand,
    output reg  [ 63:0] new_value
);

  localparam [2:0] OP_SWAP = 3'd0;
  localparam [2:0] OP_CAS = 3'd1;
  localparam [2:0] OP_ADD = 3'd2;
  localparam [2:0] OP_AND = 3'd3;
  localparam [2:0] OP_OR = 3'd4;
  localparam [2:0] OP_XOR = 3'd5;

  // Compare value in the low word, swap value in the high word
  wire [63:0] value = operand[63:0];
  wire [63:0] swap_value = operand[127:64];

  // Codes 6 and 7 never reach the slice, and they leave the word unchanged.
  always @(*) begin
    case (op)
      OP_SWAP: new_value = value;
      OP_CAS:  new_value = (old_value == value) ? swap_value : old_value;
      OP_ADD:  new_value = old_value + value;
      OP_AND:  new_value = old_value & value;
      OP_OR:   new_value = old_value | value;
      OP_XOR:  new_value = old_value ^ value;
      default: new_value = old_value;
    endcase
  end

endmodule
