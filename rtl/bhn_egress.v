// ============================================================================
// bhn_egress.v : mesh transmit arbitration, credits and output flops
// ============================================================================
`include "bhn_defs.vh"

module bhn_egress #(
    parameter SNP_CREDIT_MAX = 31,
    parameter RSP_CREDIT_MAX = 31,
    parameter DAT_CREDIT_MAX = 31
) (
    input wire clk,
    input wire rst_n,

    // Mesh transmit
    output wire                  m_snp_valid,
    output wire [`BHN_SNP_W-1:0] m_snp_flit,
    input  wire                  m_snp_credit,
    output wire                  m_rsp_valid,
    output wire [`BHN_RSP_W-1:0] m_rsp_flit,
    input  wire                  m_rsp_credit,
    output wire                  m_dat_valid,
    output wire [`BHN_DAT_W-1:0] m_dat_flit,
    input  wire                  m_dat_credit,

    // RSP sources
    input  wire                  rsp_trk_valid,
    output wire                  rsp_trk_ready,
    input  wire [`BHN_RSP_W-1:0] rsp_trk_flit,
    input  wire                  rsp_evq_valid,
    output wire                  rsp_evq_ready,
    input  wire [`BHN_RSP_W-1:0] rsp_evq_flit,
    input  wire                  rsp_err_valid,
    output wire                  rsp_err_ready,
    input  wire [`BHN_RSP_W-1:0] rsp_err_flit,
    input  wire                  rsp_txe_valid,
    output wire                  rsp_txe_ready,
    input  wire [`BHN_RSP_W-1:0] rsp_txe_flit,

    // SNP sources
    input  wire                  snp_snp_valid,
    output wire                  snp_snp_ready,
    input  wire [`BHN_SNP_W-1:0] snp_snp_flit,
    input  wire                  snp_abt_valid,
    output wire                  snp_abt_ready,
    input  wire [`BHN_SNP_W-1:0] snp_abt_flit,

    // DAT source
    input  wire                  dat_xfr_valid,
    output wire                  dat_xfr_ready,
    input  wire [`BHN_DAT_W-1:0] dat_xfr_flit
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam SNP_CNT_W = $clog2(SNP_CREDIT_MAX + 1);
  localparam RSP_CNT_W = $clog2(RSP_CREDIT_MAX + 1);
  localparam DAT_CNT_W = $clog2(DAT_CREDIT_MAX + 1);
  localparam RSP_SOURCES = 4;
  localparam RSP_TRK = 0;
  localparam RSP_EVQ = 1;
  localparam RSP_ERR = 2;
  localparam RSP_TXE = 3;

  // ==========================================================================
  // Credit counters
  // ==========================================================================
  reg  [SNP_CNT_W-1:0] snp_credits_reg;
  reg  [RSP_CNT_W-1:0] rsp_credits_reg;
  reg  [DAT_CNT_W-1:0] dat_credits_reg;

  wire                 snp_send;
  wire                 rsp_send;
  wire                 dat_send;

  // A credit that arrives this cycle is first usable in the next one.
  wire                 snp_can_send = (snp_credits_reg != {SNP_CNT_W{1'b0}});
  wire                 rsp_can_send = (rsp_credits_reg != {RSP_CNT_W{1'b0}});
  wire                 dat_can_send = (dat_credits_reg != {DAT_CNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_credits_reg <= {SNP_CNT_W{1'b0}};
      rsp_credits_reg <= {RSP_CNT_W{1'b0}};
      dat_credits_reg <= {DAT_CNT_W{1'b0}};
    end else begin
      snp_credits_reg <= snp_credits_reg + {{(SNP_CNT_W - 1) {1'b0}}, m_snp_credit}
                         - {{(SNP_CNT_W - 1) {1'b0}}, snp_send};
      rsp_credits_reg <= rsp_credits_reg + {{(RSP_CNT_W - 1) {1'b0}}, m_rsp_credit}
                         - {{(RSP_CNT_W - 1) {1'b0}}, rsp_send};
      dat_credits_reg <= dat_credits_reg + {{(DAT_CNT_W - 1) {1'b0}}, m_dat_credit}
                         - {{(DAT_CNT_W - 1) {1'b0}}, dat_send};
    end
  end

  // ==========================================================================
  // SNP, Abort ahead of snoops
  // ==========================================================================
  reg                  snp_valid_reg;
  reg [`BHN_SNP_W-1:0] snp_flit_reg;

  assign snp_abt_ready = snp_can_send;
  assign snp_snp_ready = snp_can_send && !snp_abt_valid;
  assign snp_send      = snp_can_send && (snp_abt_valid || snp_snp_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_reg <= 1'b0;
    end else begin
      snp_valid_reg <= snp_send;
    end
  end

  always @(posedge clk) begin
    if (snp_send) begin
      snp_flit_reg <= snp_abt_valid ? snp_abt_flit : snp_snp_flit;
    end
  end

  assign m_snp_valid = snp_valid_reg;
  assign m_snp_flit  = snp_flit_reg;

  // ==========================================================================
  // RSP, round robin over four sources
  // ==========================================================================
  wire [RSP_SOURCES-1:0] rsp_request;
  reg  [RSP_SOURCES-1:0] rsp_grant;
  reg  [RSP_SOURCES-1:0] rsp_last_reg;
  reg                    rsp_valid_reg;
  reg  [ `BHN_RSP_W-1:0] rsp_flit_reg;
  reg  [ `BHN_RSP_W-1:0] rsp_flit_next;

  assign rsp_request[RSP_TRK] = rsp_trk_valid;
  assign rsp_request[RSP_EVQ] = rsp_evq_valid;
  assign rsp_request[RSP_ERR] = rsp_err_valid;
  assign rsp_request[RSP_TXE] = rsp_txe_valid;

  // Rotate priority to start just after the last winner
  wire [2*RSP_SOURCES-1:0] rsp_request_double = {rsp_request, rsp_request};
  wire [2*RSP_SOURCES-1:0] rsp_mask_double = {{RSP_SOURCES{1'b1}}, ~((rsp_last_reg << 1) - 1'b1)};
  wire [2*RSP_SOURCES-1:0] rsp_candidates = rsp_request_double & rsp_mask_double;

  integer slot;
  always @(*) begin
    rsp_grant = {RSP_SOURCES{1'b0}};
    for (slot = 2 * RSP_SOURCES - 1; slot >= 0; slot = slot - 1) begin
      if (rsp_candidates[slot]) begin
        rsp_grant = {RSP_SOURCES{1'b0}};
        rsp_grant[slot%RSP_SOURCES] = 1'b1;
      end
    end
  end

  assign rsp_send      = rsp_can_send && (rsp_request != {RSP_SOURCES{1'b0}});
  assign rsp_trk_ready = rsp_can_send && rsp_grant[RSP_TRK];
  assign rsp_evq_ready = rsp_can_send && rsp_grant[RSP_EVQ];
  assign rsp_err_ready = rsp_can_send && rsp_grant[RSP_ERR];
  assign rsp_txe_ready = rsp_can_send && rsp_grant[RSP_TXE];

  always @(*) begin
    rsp_flit_next = ({`BHN_RSP_W{rsp_grant[RSP_TRK]}} & rsp_trk_flit) |
                    ({`BHN_RSP_W{rsp_grant[RSP_EVQ]}} & rsp_evq_flit) |
                    ({`BHN_RSP_W{rsp_grant[RSP_ERR]}} & rsp_err_flit) |
                    ({`BHN_RSP_W{rsp_grant[RSP_TXE]}} & rsp_txe_flit);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_last_reg  <= {{(RSP_SOURCES - 1) {1'b0}}, 1'b1} << (RSP_SOURCES - 1);
    end else begin
      rsp_valid_reg <= rsp_send;
      if (rsp_send) begin
        rsp_last_reg <= rsp_grant;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_send) begin
      rsp_flit_reg <= rsp_flit_next;
    end
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_flit  = rsp_flit_reg;

  // ==========================================================================
  // DAT
  // ==========================================================================
  reg                  dat_valid_reg;
  reg [`BHN_DAT_W-1:0] dat_flit_reg;

  assign dat_xfr_ready = dat_can_send;
  assign dat_send      = dat_can_send && dat_xfr_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_valid_reg <= 1'b0;
    end else begin
      dat_valid_reg <= dat_send;
    end
  end

  always @(posedge clk) begin
    if (dat_send) begin
      dat_flit_reg <= dat_xfr_flit;
    end
  end

  assign m_dat_valid = dat_valid_reg;
  assign m_dat_flit  = dat_flit_reg;

endmodule
