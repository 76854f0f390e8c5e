// ============================================================================
// egress_credits.sv : transmit credits conserved, no flit without one
// ============================================================================
`include "bhn_defs.vh"

module egress_credits_props #(
    parameter SNP_CNT_W = 5,
    parameter RSP_CNT_W = 5,
    parameter DAT_CNT_W = 5
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 m_snp_valid,
    input wire                 m_snp_credit,
    input wire                 m_rsp_valid,
    input wire                 m_rsp_credit,
    input wire                 m_dat_valid,
    input wire                 m_dat_credit,
    input wire [SNP_CNT_W-1:0] snp_credits,
    input wire [RSP_CNT_W-1:0] rsp_credits,
    input wire [DAT_CNT_W-1:0] dat_credits
);

  localparam HELD_W     = 6;
  localparam MESH_LIMIT = 31;

  // ==========================================================================
  // Reset for two cycles at the start
  // ==========================================================================
  bhn_reset_env u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle()
  );

  // ==========================================================================
  // Credits held by the slice
  // ==========================================================================
  // The mesh never gives more than 31 credits on one channel (Bayburt-HN
  // Interface Specification, section 5.1).
  wire [HELD_W-1:0] snp_held;
  wire [HELD_W-1:0] rsp_held;
  wire [HELD_W-1:0] dat_held;

  bhn_tx_credit_env #(
      .LIMIT  (MESH_LIMIT),
      .COUNT_W(HELD_W)
  ) u_snp_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_snp_credit),
      .valid (m_snp_valid),
      .given (snp_held)
  );

  bhn_tx_credit_env #(
      .LIMIT  (MESH_LIMIT),
      .COUNT_W(HELD_W)
  ) u_rsp_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_rsp_credit),
      .valid (m_rsp_valid),
      .given (rsp_held)
  );

  bhn_tx_credit_env #(
      .LIMIT  (MESH_LIMIT),
      .COUNT_W(HELD_W)
  ) u_dat_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_dat_credit),
      .valid (m_dat_valid),
      .given (dat_held)
  );

  // ==========================================================================
  // Credits spent and conserved
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      a_snp_spent : assert (!m_snp_valid || (snp_held != 0));
      a_rsp_spent : assert (!m_rsp_valid || (rsp_held != 0));
      a_dat_spent : assert (!m_dat_valid || (dat_held != 0));
      a_snp_conserved : assert (snp_credits + m_snp_valid == snp_held);
      a_rsp_conserved : assert (rsp_credits + m_rsp_valid == rsp_held);
      a_dat_conserved : assert (dat_credits + m_dat_valid == dat_held);
    end
  end

endmodule

bind bhn_egress egress_credits_props #(
    .SNP_CNT_W(SNP_CNT_W),
    .RSP_CNT_W(RSP_CNT_W),
    .DAT_CNT_W(DAT_CNT_W)
) u_credits_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_snp_valid (m_snp_valid),
    .m_snp_credit(m_snp_credit),
    .m_rsp_valid (m_rsp_valid),
    .m_rsp_credit(m_rsp_credit),
    .m_dat_valid (m_dat_valid),
    .m_dat_credit(m_dat_credit),
    .snp_credits (snp_credits_reg),
    .rsp_credits (rsp_credits_reg),
    .dat_credits (dat_credits_reg)
);
