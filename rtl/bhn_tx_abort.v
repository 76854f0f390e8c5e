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
  // Pending Aborts
  // ==========================================================================
  reg     [             NUM_CORES-1:0] pend_reg;
  reg     [`BHN_CAUSE_W*NUM_CORES-1:0] pend_cause_reg;
  reg     [           2*NUM_CORES-1:0] pend_epoch_reg;

  // ==========================================================================
  // Leader and its group
  // ==========================================================================
  // A round-robin leader fixes the cause and epoch of the next flit, and
  // every pending core with the same pair joins it, so no core waits behind
  // more than one flit per other pending core.
  wire    [             NUM_CORES-1:0] leader;
  wire                                 any_pending;
  reg     [          `BHN_CAUSE_W-1:0] leader_cause;
  reg     [                       1:0] leader_epoch;
  reg     [             NUM_CORES-1:0] group;
  wire                                 load;

  reg                                  out_valid_reg;
  reg     [             NUM_CORES-1:0] out_tgt_reg;
  reg     [          `BHN_CAUSE_W-1:0] out_cause_reg;
  reg     [                       1:0] out_epoch_reg;

  integer                              c;

  bhn_tracker_arb #(
      .N(NUM_CORES)
  ) u_leader_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pend_reg),
      .advance(load),
      .grant  (leader),
      .any    (any_pending)
  );

  always @(*) begin
    leader_cause = {`BHN_CAUSE_W{1'b0}};
    leader_epoch = 2'd0;
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      leader_cause = leader_cause |
          ({`BHN_CAUSE_W{leader[c]}} & pend_cause_reg[`BHN_CAUSE_W*c+:`BHN_CAUSE_W]);
      leader_epoch = leader_epoch | ({2{leader[c]}} & pend_epoch_reg[2*c+:2]);
    end
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      group[c] = pend_reg[c] &&
          (pend_cause_reg[`BHN_CAUSE_W*c+:`BHN_CAUSE_W] == leader_cause) &&
          (pend_epoch_reg[2*c+:2] == leader_epoch);
    end
  end

  assign load = any_pending && (!out_valid_reg || snp_abt_ready);

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg      <= {NUM_CORES{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      pend_reg <= (pend_reg & ~({NUM_CORES{load}} & group)) | set_cores;
      if (load) begin
        out_valid_reg <= 1'b1;
      end else if (snp_abt_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      if (set_cores[c]) begin
        pend_cause_reg[`BHN_CAUSE_W*c+:`BHN_CAUSE_W] <= set_cause;
        pend_epoch_reg[2*c+:2]                       <= set_epochs[2*c+:2];
      end
    end
    if (load) begin
      out_tgt_reg   <= group;
      out_cause_reg <= leader_cause;
      out_epoch_reg <= leader_epoch;
    end
  end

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

  // A core counts as pending until egress takes its flit, so an AbortAck can
  // only match an Abort that has left the slice.
  assign pending = pend_reg | ({NUM_CORES{out_valid_reg}} & out_tgt_reg);
  assign snp_abt_valid = out_valid_reg;
  assign snp_abt_flit[`BHN_SNP_OP] = `BHN_SNP_ABORT;
  assign snp_abt_flit[`BHN_SNP_TGT] = tgt_wide;
  assign snp_abt_flit[`BHN_SNP_TAG] = {`BHN_TAG_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_RQ_NODE] = {`BHN_NODE_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_RQ_TAG] = {`BHN_TAG_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_ADDR] = {`BHN_ADDR_W{1'b0}};
  assign snp_abt_flit[`BHN_SNP_CAUSE] = out_cause_reg;
  assign snp_abt_flit[`BHN_SNP_EPOCH] = out_epoch_reg;

endmodule
