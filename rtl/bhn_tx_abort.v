// ============================================================================
// bhn_tx_abort.v : pending Aborts and multicast Abort flits
// ============================================================================
`include "bhn_defs.vh"

module bhn_tx_abort #(
    parameter NUM_CORES = 64
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // cores aborted by the slice this cycle
    input  wire [   NUM_CORES-1:0] set_cores,
    input  wire [ 2*NUM_CORES-1:0] set_epochs,
    input  wire [`BHN_CAUSE_W-1:0] set_cause,
    output wire [   NUM_CORES-1:0] pending,
    // Abort flits to egress
    output wire                    snp_abt_valid,
    input  wire                    snp_abt_ready,
    output wire [  `BHN_SNP_W-1:0] snp_abt_flit
);

  // ==========================================================================
  // Pending Aborts by cause and epoch
  // ==========================================================================
  // The slice raises only the causes CONFLICT, CAPACITY, ATOMIC and DMA, so
  // a code is a 2-bit cause index above the epoch. Each of the 16 codes keeps
  // its own core vector, and one flit carries one whole vector.
  localparam CODES = 16;
  localparam [1:0] INDEX_CONFLICT = 2'd0;
  localparam [1:0] INDEX_CAPACITY = 2'd1;
  localparam [1:0] INDEX_ATOMIC = 2'd2;
  localparam [1:0] INDEX_DMA = 2'd3;

  reg     [CODES*NUM_CORES-1:0] member_reg;
  reg     [          CODES-1:0] code_busy;
  reg     [      NUM_CORES-1:0] pending_any;
  reg     [                1:0] set_index;

  wire    [          CODES-1:0] code_grant;
  wire                          any_pending;
  reg     [      NUM_CORES-1:0] group;
  reg     [                3:0] grant_code;
  wire                          load;

  reg                           out_valid_reg;
  reg     [      NUM_CORES-1:0] out_tgt_reg;
  reg     [   `BHN_CAUSE_W-1:0] out_cause_reg;
  reg     [                1:0] out_epoch_reg;

  integer                       k;
  integer                       c;

  // Any other cause still aborts its cores, whose records have already left
  // the epoch, and is sent as CONFLICT, the cause of an ordinary loser. The
  // engine checker flags such a cause.
  always @(*) begin
    case (set_cause)
      `BHN_CAUSE_CONFLICT: set_index = INDEX_CONFLICT;
      `BHN_CAUSE_CAPACITY: set_index = INDEX_CAPACITY;
      `BHN_CAUSE_ATOMIC:   set_index = INDEX_ATOMIC;
      `BHN_CAUSE_DMA:      set_index = INDEX_DMA;
      default:             set_index = INDEX_CONFLICT;
    endcase
  end

  // Busy codes and pending cores
  always @(*) begin
    pending_any = {NUM_CORES{1'b0}};
    for (k = 0; k < CODES; k = k + 1) begin
      code_busy[k] = |member_reg[NUM_CORES*k+:NUM_CORES];
      pending_any  = pending_any | member_reg[NUM_CORES*k+:NUM_CORES];
    end
  end

  // ==========================================================================
  // Round robin over busy codes
  // ==========================================================================
  bhn_tracker_arb #(
      .N(CODES)
  ) u_code_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (code_busy),
      .advance(load),
      .grant  (code_grant),
      .any    (any_pending)
  );

  always @(*) begin
    group      = {NUM_CORES{1'b0}};
    grant_code = 4'd0;
    for (k = 0; k < CODES; k = k + 1) begin
      group      = group | ({NUM_CORES{code_grant[k]}} & member_reg[NUM_CORES*k+:NUM_CORES]);
      grant_code = grant_code | ({4{code_grant[k]}} & k[3:0]);
    end
  end

  assign load = any_pending && (!out_valid_reg || snp_abt_ready);

  // ==========================================================================
  // Registers
  // ==========================================================================
  // A new abort of a core replaces whatever it had pending, so the core
  // leaves every other code.
  always @(posedge clk) begin
    if (!rst_n) begin
      member_reg    <= {CODES * NUM_CORES{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      for (k = 0; k < CODES; k = k + 1) begin
        for (c = 0; c < NUM_CORES; c = c + 1) begin
          if (set_cores[c]) begin
            member_reg[NUM_CORES*k+c] <= ({set_index, set_epochs[2*c+:2]} == k[3:0]);
          end else if (load && code_grant[k]) begin
            member_reg[NUM_CORES*k+c] <= 1'b0;
          end
        end
      end
      if (load) begin
        out_valid_reg <= 1'b1;
      end else if (snp_abt_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_tgt_reg <= group;
      case (grant_code[3:2])
        INDEX_CONFLICT: out_cause_reg <= `BHN_CAUSE_CONFLICT;
        INDEX_CAPACITY: out_cause_reg <= `BHN_CAUSE_CAPACITY;
        INDEX_ATOMIC:   out_cause_reg <= `BHN_CAUSE_ATOMIC;
        default:        out_cause_reg <= `BHN_CAUSE_DMA;
      endcase
      out_epoch_reg <= grant_code[1:0];
    end
  end

  // A core counts as pending until egress takes its flit, so an AbortAck can
  // only match an Abort that has left the slice.
  assign pending = pending_any | ({NUM_CORES{out_valid_reg}} & out_tgt_reg);

  // ==========================================================================
  // Flit
  // ==========================================================================
  wire [`BHN_TGT_W-1:0] tgt_wide;

  generate
    if (NUM_CORES < `BHN_TGT_W) begin : g_pad
      assign tgt_wide = {{(`BHN_TGT_W - NUM_CORES) {1'b0}}, out_tgt_reg};
    end else begin : g_full
      assign tgt_wide = out_tgt_reg;
    end
  endgenerate

  assign snp_abt_valid                  = out_valid_reg;
  assign snp_abt_flit[`BHN_SNP_OP]      = `BHN_SNP_ABORT;
  assign snp_abt_flit[`BHN_SNP_TGT]     = tgt_wide;
  assign snp_abt_flit[`BHN_SNP_TAG]     = {`BHN_TAG_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_RQ_NODE] = {`BHN_NODE_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_RQ_TAG]  = {`BHN_TAG_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_ADDR]    = {`BHN_ADDR_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_CAUSE]   = out_cause_reg;
  assign snp_abt_flit[`BHN_SNP_EPOCH]   = out_epoch_reg;

endmodule
