// ============================================================================
// ingress_credits.sv : receive credits conserved, buffers never overflow
// ============================================================================
`include "bhn_defs.vh"

module ingress_credits_props #(
    parameter REQ_BUF   = 8,
    parameter RSP_BUF   = 4,
    parameter DAT_BUF   = 4,
    parameter REQ_CNT_W = 4,
    parameter RSP_CNT_W = 3,
    parameter DAT_CNT_W = 3
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 s_req_valid,
    input wire                 s_req_credit,
    input wire                 s_rsp_valid,
    input wire                 s_rsp_credit,
    input wire                 s_dat_valid,
    input wire                 s_dat_credit,
    input wire [REQ_CNT_W-1:0] req_buffer_count,
    input wire [REQ_CNT_W-1:0] req_owed,
    input wire                 rsp_buffered,
    input wire [RSP_CNT_W-1:0] rsp_owed,
    input wire [DAT_CNT_W-1:0] dat_buffer_count,
    input wire [DAT_CNT_W-1:0] dat_owed
);

  localparam HELD_W = 5;

  // ==========================================================================
  // Reset for two cycles at the start
  // ==========================================================================
  bhn_reset_env u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle()
  );

  // ==========================================================================
  // Credits held by the mesh
  // ==========================================================================
  wire [HELD_W-1:0] req_held;
  wire [HELD_W-1:0] rsp_held;
  wire [HELD_W-1:0] dat_held;

  bhn_rx_credit_env #(
      .COUNT_W(HELD_W)
  ) u_req_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(s_req_credit),
      .valid (s_req_valid),
      .held  (req_held)
  );

  bhn_rx_credit_env #(
      .COUNT_W(HELD_W)
  ) u_rsp_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(s_rsp_credit),
      .valid (s_rsp_valid),
      .held  (rsp_held)
  );

  bhn_rx_credit_env #(
      .COUNT_W(HELD_W)
  ) u_dat_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(s_dat_credit),
      .valid (s_dat_valid),
      .held  (dat_held)
  );

  // ==========================================================================
  // Buffer slots conserved
  // ==========================================================================
  // A slot is held by the mesh as a credit, holds a flit, is owed as a credit
  // or is on the credit wire.
  wire [HELD_W-1:0] req_total = req_held + req_buffer_count + req_owed + s_req_credit;
  wire [HELD_W-1:0] rsp_total = rsp_held + rsp_buffered + rsp_owed + s_rsp_credit;
  wire [HELD_W-1:0] dat_total = dat_held + dat_buffer_count + dat_owed + s_dat_credit;

  always @(posedge clk) begin
    if (rst_n) begin
      a_req_conserved : assert (req_total == REQ_BUF);
      a_rsp_conserved : assert (rsp_total == RSP_BUF);
      a_dat_conserved : assert (dat_total == DAT_BUF);
      a_req_in_range : assert (req_held <= REQ_BUF);
      a_rsp_in_range : assert (rsp_held <= RSP_BUF);
      a_dat_in_range : assert (dat_held <= DAT_BUF);
    end
  end

endmodule

bind bhn_ingress ingress_credits_props #(
    .REQ_BUF  (REQ_BUF),
    .RSP_BUF  (RSP_BUF),
    .DAT_BUF  (DAT_BUF),
    .REQ_CNT_W(REQ_CNT_W),
    .RSP_CNT_W(RSP_CNT_W),
    .DAT_CNT_W(DAT_CNT_W)
) u_credits_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_req_valid     (s_req_valid),
    .s_req_credit    (s_req_credit),
    .s_rsp_valid     (s_rsp_valid),
    .s_rsp_credit    (s_rsp_credit),
    .s_dat_valid     (s_dat_valid),
    .s_dat_credit    (s_dat_credit),
    .req_buffer_count(req_buffer_count),
    .req_owed        (req_owed_reg),
    .rsp_buffered    (rsp_valid_reg),
    .rsp_owed        (rsp_owed_reg),
    .dat_buffer_count(dat_buffer_count),
    .dat_owed        (dat_owed_reg)
);

// ============================================================================
// FIFO flags against the count
// ============================================================================
// The FIFO's full and empty flags hold their value when nothing moves, so the
// induction needs them tied to the count.
module ingress_credits_fifo_props #(
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [$clog2(DEPTH+1)-1:0] count_reg,
    input wire                       full_reg,
    input wire                       empty_reg
);

  always @(posedge clk) begin
    if (rst_n) begin
      a_count_range : assert (count_reg <= DEPTH);
      a_full_flag : assert (full_reg == (count_reg == DEPTH));
      a_empty_flag : assert (empty_reg == (count_reg == 0));
    end
  end

endmodule

bind bhn_fifo ingress_credits_fifo_props #(
    .DEPTH(DEPTH)
) u_fifo_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .count_reg(count_reg),
    .full_reg (full_reg),
    .empty_reg(empty_reg)
);
