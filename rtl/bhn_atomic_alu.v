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

  // ==========================================================================
  // Stage X operand capture
  // ==========================================================================
  reg [ 63:0] old_value_reg;
  reg [127:0] operand_reg;

  always @(posedge clk) begin
    if (load) begin
      old_value_reg <= line_word;
      operand_reg   <= operand_row;
    end
  end

  // ==========================================================================
  // Stage Y add pieces and logic results
  // ==========================================================================
  // Compare value in the low word, swap value in the high word
  wire [63:0] old_value = old_value_reg;
  wire [63:0] value = operand_reg[63:0];
  wire [63:0] swap_value = operand_reg[127:64];

  // Each 16-bit piece is added with its carry out and registered, so no
  // cycle holds more than a 16-bit add whatever adder synthesis picks.
  localparam PIECE_W = 16;
  localparam PIECES = 64 / PIECE_W;

  reg     [PIECES*(PIECE_W+1)-1:0] piece_reg;
  reg     [                  63:0] logic_reg;
  reg                              add_reg;
  reg     [                  63:0] logic_value;
  integer                          n;
  integer                          m;

  // Codes 6 and 7 never reach the slice, and they leave the word unchanged.
  always @(*) begin
    case (op)
      OP_SWAP: logic_value = value;
      OP_CAS:  logic_value = (old_value == value) ? swap_value : old_value;
      OP_AND:  logic_value = old_value & value;
      OP_OR:   logic_value = old_value | value;
      OP_XOR:  logic_value = old_value ^ value;
      default: logic_value = old_value;
    endcase
  end

  // The inputs and op hold for the whole operation, so these registers are
  // written in every cycle.
  always @(posedge clk) begin
    for (n = 0; n < PIECES; n = n + 1) begin
      piece_reg[n*(PIECE_W+1)+:PIECE_W+1] <= {1'b0, old_value[n*PIECE_W+:PIECE_W]} +
          {1'b0, value[n*PIECE_W+:PIECE_W]};
    end
    logic_reg <= logic_value;
    add_reg   <= (op == OP_ADD);
  end

  // ==========================================================================
  // Stage Z carries and result
  // ==========================================================================
  // A piece takes a carry in when the piece below carries out, or is all
  // ones and takes one itself.
  reg [PIECES-1:0] carry_in;
  reg [      63:0] sum;

  always @(*) begin
    carry_in[0] = 1'b0;
    for (m = 1; m < PIECES; m = m + 1) begin
      carry_in[m] = piece_reg[(m-1)*(PIECE_W+1)+PIECE_W] ||
          ((&piece_reg[(m-1)*(PIECE_W+1)+:PIECE_W]) && carry_in[m-1]);
    end
    for (m = 0; m < PIECES; m = m + 1) begin
      sum[m*PIECE_W+:PIECE_W] = piece_reg[m*(PIECE_W+1)+:PIECE_W] +
          {{(PIECE_W - 1) {1'b0}}, carry_in[m]};
    end
    new_value = add_reg ? sum : logic_reg;
  end

endmodule
