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
  wire [ CREDIT_W-1:0] snp_spare = snp_given - m_snp_valid;
  wire [NUM_CORES-1:0] late;

  bhn_abort_wait #(
      .NUM_CORES(NUM_CORES)
  ) u_abort_wait (
      .clk           (clk),
      .rst_n         (rst_n),
      .decided       (decided),
      .decided_epochs(decided_epochs),
      .m_snp_valid   (m_snp_valid),
      .m_snp_flit    (m_snp_flit),
      .snp_starved   (snp_spare == {CREDIT_W{1'b0}}),
      .late          (late),
      .young         ()
  );

  // ==========================================================================
  // A clean record is answered within the limit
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
