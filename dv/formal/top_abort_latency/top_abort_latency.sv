// ============================================================================
// top_abort_latency.sv : slice Abort on SNP within the limit
// ============================================================================
`include "bhn_defs.vh"

module top_abort_latency_props #(
    parameter NUM_CORES = 4
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [  NUM_CORES-1:0] decided,
    input wire [2*NUM_CORES-1:0] decided_epochs,
    input wire                   m_snp_valid,
    input wire [ `BHN_SNP_W-1:0] m_snp_flit,
    input wire                   m_snp_credit
);

  // Limit from the deciding lookup's D0, and its D0 to D3 distance
  localparam LIMIT = 12;
  localparam D0_TO_D3 = 3;
  localparam AGE_W = 5;
  localparam CREDIT_W = 6;

  // ==========================================================================
  // SNP credits held by the slice
  // ==========================================================================
  reg [CREDIT_W-1:0] snp_given;

  always @(posedge clk) begin
    if (!rst_n) snp_given <= {CREDIT_W{1'b0}};
    else snp_given <= snp_given + m_snp_credit - m_snp_valid;
  end

  // ==========================================================================
  // Aborts accepted by the abort engine and not yet on SNP
  // ==========================================================================
  wire snp_abort = m_snp_valid && (m_snp_flit[`BHN_SNP_OP] == `BHN_SNP_ABORT);
  wire [NUM_CORES-1:0] snp_abort_tgt = m_snp_flit[3+:NUM_CORES];
  wire [1:0] snp_abort_epoch = m_snp_flit[`BHN_SNP_EPOCH];
  wire [CREDIT_W-1:0] snp_spare = snp_given - m_snp_valid;

  reg [NUM_CORES-1:0] wait_valid;
  reg [NUM_CORES-1:0] wait_clean;
  reg [1:0] wait_epoch[0:NUM_CORES-1];
  reg [AGE_W-1:0] wait_age[0:NUM_CORES-1];
  reg [NUM_CORES-1:0] late;

  integer core;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_valid <= {NUM_CORES{1'b0}};
      wait_clean <= {NUM_CORES{1'b0}};
    end else begin
      for (core = 0; core < NUM_CORES; core = core + 1) begin
        if (decided[core] &&
            !(wait_valid[core] && (wait_epoch[core] == decided_epochs[2*core+:2]))) begin
          wait_valid[core] <= 1'b1;
          wait_clean[core] <= (snp_spare != 0);
          wait_epoch[core] <= decided_epochs[2*core+:2];
          wait_age[core]   <= D0_TO_D3 + 1;
        end else if (wait_valid[core]) begin
          if (snp_abort && snp_abort_tgt[core] && (snp_abort_epoch == wait_epoch[core])) begin
            wait_valid[core] <= 1'b0;
          end
          if ((snp_spare == 0) || (snp_abort && !snp_abort_tgt[core])) begin
            wait_clean[core] <= 1'b0;
          end
          if (wait_age[core] != {AGE_W{1'b1}}) wait_age[core] <= wait_age[core] + 1'b1;
        end
      end
    end
  end

  always @(*) begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      late[core] = wait_valid[core] && wait_clean[core] && (wait_age[core] > LIMIT);
    end
  end

  // ==========================================================================
  // A clean record is answered by cycle LIMIT after D0
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      a_abort_latency : assert (late == {NUM_CORES{1'b0}});
    end
  end

endmodule

bind bhn_top top_abort_latency_props #(
    .NUM_CORES(NUM_CORES)
) u_abort_latency_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .decided       (u_tx_engine.slice_abort),
    .decided_epochs(u_tx_engine.slice_abort_epochs),
    .m_snp_valid   (m_snp_valid),
    .m_snp_flit    (m_snp_flit),
    .m_snp_credit  (m_snp_credit)
);
