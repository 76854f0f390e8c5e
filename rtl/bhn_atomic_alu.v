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

  // Each 16-bit piece is added twice, without and with a carry in, and both
  // are registered, so no cycle holds more than a 16-bit add whatever adder
  // synthesis picks. A logical operation registers its result in both.
  localparam PIECE_W = 16;
  localparam PIECES = 64 / PIECE_W;

  reg     [                  63:0] logic_value;
  reg     [PIECES*(PIECE_W+1)-1:0] piece_sum;
  reg     [PIECES*(PIECE_W+1)-1:0] piece_sum_one;
  reg     [                  63:0] low_value;
  reg     [                  63:0] high_value;
  reg     [                  63:0] low_reg;
  reg     [                  63:0] high_reg;
  reg     [            PIECES-2:0] carry_reg;
  reg     [            PIECES-2:0] carry_one_reg;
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

  always @(*) begin
    for (n = 0; n < PIECES; n = n + 1) begin
      piece_sum[n*(PIECE_W+1)+:PIECE_W+1] = {1'b0, old_value[n*PIECE_W+:PIECE_W]} +
          {1'b0, value[n*PIECE_W+:PIECE_W]};
      piece_sum_one[n*(PIECE_W+1)+:PIECE_W+1] = {1'b0, old_value[n*PIECE_W+:PIECE_W]} +
          {1'b0, value[n*PIECE_W+:PIECE_W]} + 1'b1;
    end
    if (op == OP_ADD) begin
      for (n = 0; n < PIECES; n = n + 1) begin
        low_value[n*PIECE_W+:PIECE_W]  = piece_sum[n*(PIECE_W+1)+:PIECE_W];
        high_value[n*PIECE_W+:PIECE_W] = piece_sum_one[n*(PIECE_W+1)+:PIECE_W];
      end
    end else begin
      low_value  = logic_value;
      high_value = logic_value;
    end
  end

  // The inputs and op hold for the whole operation, so these registers are
  // written in every cycle.
  always @(posedge clk) begin
    low_reg  <= low_value;
    high_reg <= high_value;
    for (n = 0; n < PIECES - 1; n = n + 1) begin
      carry_reg[n]     <= piece_sum[n*(PIECE_W+1)+PIECE_W];
      carry_one_reg[n] <= piece_sum_one[n*(PIECE_W+1)+PIECE_W];
    end
  end

  // ==========================================================================
  // Stage Z carries and result
  // ==========================================================================
  // A piece takes a carry in when the piece below carries out, or carries
  // out with a carry in and takes one itself. The carry in picks the piece.
  reg [PIECES-1:0] carry_in;

  always @(*) begin
    carry_in[0] = 1'b0;
    for (m = 1; m < PIECES; m = m + 1) begin
      carry_in[m] = carry_reg[m-1] || (carry_one_reg[m-1] && carry_in[m-1]);
    end
    for (m = 0; m < PIECES; m = m + 1) begin
      new_value[m*PIECE_W+:PIECE_W] = carry_in[m] ? high_reg[m*PIECE_W+:PIECE_W] :
          low_reg[m*PIECE_W+:PIECE_W];
    end
  end

endmodule
