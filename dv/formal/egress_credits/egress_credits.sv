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

  localparam HELD_W = 6;
  localparam MESH_LIMIT = 31;

  // ==========================================================================
  // Reset for two cycles at the start
  // ==========================================================================
  reg [1:0] reset_cycles = 2'd0;

  always @(posedge clk) begin
    if (reset_cycles != 2'd3) reset_cycles <= reset_cycles + 2'd1;
  end

  always @(*) begin
    assume (rst_n == (reset_cycles >= 2'd2));
  end

  // ==========================================================================
  // Credits given by the mesh and not yet used, at most 31
  // ==========================================================================
  reg [HELD_W-1:0] snp_held;
  reg [HELD_W-1:0] rsp_held;
  reg [HELD_W-1:0] dat_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_held <= {HELD_W{1'b0}};
      rsp_held <= {HELD_W{1'b0}};
      dat_held <= {HELD_W{1'b0}};
    end else begin
      snp_held <= snp_held + m_snp_credit - m_snp_valid;
      rsp_held <= rsp_held + m_rsp_credit - m_rsp_valid;
      dat_held <= dat_held + m_dat_credit - m_dat_valid;
    end
  end

  always @(*) begin
    if (!rst_n || (snp_held >= MESH_LIMIT)) assume (!m_snp_credit);
    if (!rst_n || (rsp_held >= MESH_LIMIT)) assume (!m_rsp_credit);
    if (!rst_n || (dat_held >= MESH_LIMIT)) assume (!m_dat_credit);
  end

  // ==========================================================================
  // A flit spends a credit held, and the counters match the mesh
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
