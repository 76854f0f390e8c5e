// ============================================================================
// bhn_ingress_chk.sv : ingress credit and handshake assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_ingress_chk #(
    parameter NUM_CORES = 64,
    parameter CORE_W    = 6
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init_done,
    input logic                   s_req_valid,
    input logic                   s_req_credit,
    input logic                   s_rsp_valid,
    input logic                   s_rsp_credit,
    input logic                   s_dat_valid,
    input logic                   s_dat_credit,
    input logic [            3:0] req_owed_reg,
    input logic [            2:0] rsp_owed_reg,
    input logic [            2:0] dat_owed_reg,
    input logic [            3:0] req_buffer_count,
    input logic                   req_buffer_ready,
    input logic                   rsp_valid_reg,
    input logic [            2:0] dat_buffer_count,
    input logic                   dat_buffer_ready,
    input logic                   trk_req_valid,
    input logic                   trk_req_ready,
    input logic [  `BHN_RC_W-1:0] trk_req_class,
    input logic [     CORE_W-1:0] trk_req_src,
    input logic [  NUM_CORES-1:0] trk_req_src_hot,
    input logic [ `BHN_TAG_W-1:0] trk_req_tag,
    input logic [`BHN_ADDR_W-1:0] trk_req_addr,
    input logic                   trk_req_granted,
    input logic [            2:0] trk_req_atomic_op,
    input logic                   evq_in_valid,
    input logic                   evq_in_ready,
    input logic [     CORE_W-1:0] evq_in_src,
    input logic [ `BHN_TAG_W-1:0] evq_in_tag,
    input logic [`BHN_ADDR_W-1:0] evq_in_addr,
    input logic                   crt_valid,
    input logic                   crt_ready,
    input logic [     CORE_W-1:0] crt_src,
    input logic                   txc_valid,
    input logic                   txc_ready,
    input logic [            4:0] txc_op,
    input logic [     CORE_W-1:0] txc_src,
    input logic [ `BHN_TAG_W-1:0] txc_tag,
    input logic [`BHN_ADDR_W-1:0] txc_addr,
    input logic                   aack_valid,
    input logic                   rsp_valid_reg_in,
    input logic [            3:0] rsp_op_reg,
    input logic                   sresp_valid,
    input logic                   cack_valid,
    input logic                   err_valid,
    input logic [            3:0] err_code
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam REQ_BUF = 8;
  localparam RSP_BUF = 4;
  localparam DAT_BUF = 4;

  property held_until_taken(valid, ready, payload);
    valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // ==========================================================================
  // Mesh-side credit counts
  // ==========================================================================
  int req_mesh_credits;
  int rsp_mesh_credits;
  int dat_mesh_credits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_mesh_credits <= 0;
      rsp_mesh_credits <= 0;
      dat_mesh_credits <= 0;
    end else begin
      req_mesh_credits <= req_mesh_credits + int'(s_req_credit) - int'(s_req_valid);
      rsp_mesh_credits <= rsp_mesh_credits + int'(s_rsp_credit) - int'(s_rsp_valid);
      dat_mesh_credits <= dat_mesh_credits + int'(s_dat_credit) - int'(s_dat_valid);
    end
  end

  // A flit sent without a credit is a fault of the sender, not the slice.
  a_req_sender_credit :
  assert property (s_req_valid |-> req_mesh_credits > 0);

  a_rsp_sender_credit :
  assert property (s_rsp_valid |-> rsp_mesh_credits > 0);

  a_dat_sender_credit :
  assert property (s_dat_valid |-> dat_mesh_credits > 0);

  // ==========================================================================
  // Credit conservation
  // ==========================================================================
  a_req_credits_conserved :
  assert property (
      int'(req_owed_reg) + int'(s_req_credit) + req_mesh_credits + int'(req_buffer_count)
      == REQ_BUF);

  a_rsp_credits_conserved :
  assert property (
      int'(rsp_owed_reg) + int'(s_rsp_credit) + rsp_mesh_credits + int'(rsp_valid_reg)
      == RSP_BUF);

  a_dat_credits_conserved :
  assert property (
      int'(dat_owed_reg) + int'(s_dat_credit) + dat_mesh_credits + int'(dat_buffer_count)
      == DAT_BUF);

  a_req_owed_range :
  assert property (req_owed_reg <= REQ_BUF);

  a_req_buffer_no_overflow :
  assert property (s_req_valid |-> req_buffer_ready);

  a_dat_buffer_no_overflow :
  assert property (s_dat_valid |-> dat_buffer_ready);

  a_req_credit_after_init :
  assert property (s_req_credit |-> $past(init_done));

  // ==========================================================================
  // Dispatch handshakes
  // ==========================================================================
  a_trk_req_hold :
  assert property (held_until_taken(
      trk_req_valid,
      trk_req_ready,
      {
        trk_req_class, trk_req_src, trk_req_tag, trk_req_addr, trk_req_granted, trk_req_atomic_op
      }
  ));

  a_trk_req_src_hot :
  assert property (trk_req_valid |-> trk_req_src_hot == (NUM_CORES'(1) << trk_req_src))
  else $error("one-hot source of the tracker request differs from its number");

  a_evq_in_hold :
  assert property (held_until_taken(
      evq_in_valid, evq_in_ready, {evq_in_src, evq_in_tag, evq_in_addr}
  ));

  a_crt_hold :
  assert property (held_until_taken(crt_valid, crt_ready, crt_src));

  a_txc_hold :
  assert property (held_until_taken(txc_valid, txc_ready, {txc_op, txc_src, txc_tag, txc_addr}));

  a_txc_op :
  assert property (txc_valid |-> txc_op inside {`BHN_OP_TX_BEGIN, `BHN_OP_COMMIT, `BHN_OP_ABORT});

  a_one_destination :
  assert property ($onehot0({trk_req_valid, evq_in_valid, crt_valid, txc_valid}));

  a_tx_class :
  assert property (
      trk_req_valid |-> trk_req_class inside {`BHN_RC_READ_SHARED, `BHN_RC_READ_UNIQUE,
      `BHN_RC_UPGRADE, `BHN_RC_WRITE_BACK, `BHN_RC_WRITE_CLEAN, `BHN_RC_TX_READ_SH,
      `BHN_RC_TX_READ_UN, `BHN_RC_TX_REG_READ, `BHN_RC_TX_REG_WRITE, `BHN_RC_ATOMIC});

  a_atomic_decode :
  assert property (
      trk_req_valid |-> (trk_req_class == `BHN_RC_ATOMIC)
      ? (trk_req_atomic_op <= 3'd5 && trk_req_addr[2:0] == 3'd0) : (trk_req_atomic_op == 3'd0));

  a_rsp_one_consumer :
  assert property ($onehot0({sresp_valid, cack_valid, aack_valid}));

  a_aack_is_abort_ack :
  assert property (aack_valid |-> rsp_valid_reg_in && rsp_op_reg == `BHN_RSP_ABORT_ACK);

  a_err_has_code :
  assert property (err_valid |-> err_code != `BHN_ERR_NONE);

endmodule

bind bhn_ingress bhn_ingress_chk #(
    .NUM_CORES(NUM_CORES),
    .CORE_W   (CORE_W)
) u_bhn_ingress_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .s_req_valid      (s_req_valid),
    .s_req_credit     (s_req_credit),
    .s_rsp_valid      (s_rsp_valid),
    .s_rsp_credit     (s_rsp_credit),
    .s_dat_valid      (s_dat_valid),
    .s_dat_credit     (s_dat_credit),
    .req_owed_reg     (req_owed_reg),
    .rsp_owed_reg     (rsp_owed_reg),
    .dat_owed_reg     (dat_owed_reg),
    .req_buffer_count (req_buffer_count),
    .req_buffer_ready (req_buffer_ready),
    .rsp_valid_reg    (rsp_valid_reg),
    .dat_buffer_count (dat_buffer_count),
    .dat_buffer_ready (dat_buffer_ready),
    .trk_req_valid    (trk_req_valid),
    .trk_req_ready    (trk_req_ready),
    .trk_req_class    (trk_req_class),
    .trk_req_src      (trk_req_src),
    .trk_req_src_hot  (trk_req_src_hot),
    .trk_req_tag      (trk_req_tag),
    .trk_req_addr     (trk_req_addr),
    .trk_req_granted  (trk_req_granted),
    .trk_req_atomic_op(trk_req_atomic_op),
    .evq_in_valid     (evq_in_valid),
    .evq_in_ready     (evq_in_ready),
    .evq_in_src       (evq_in_src),
    .evq_in_tag       (evq_in_tag),
    .evq_in_addr      (evq_in_addr),
    .crt_valid        (crt_valid),
    .crt_ready        (crt_ready),
    .crt_src          (crt_src),
    .txc_valid        (txc_valid),
    .txc_ready        (txc_ready),
    .txc_op           (txc_op),
    .txc_src          (txc_src),
    .txc_tag          (txc_tag),
    .txc_addr         (txc_addr),
    .aack_valid       (aack_valid),
    .rsp_valid_reg_in (rsp_valid_reg),
    .rsp_op_reg       (rsp_flit_reg[`BHN_RSP_OP]),
    .sresp_valid      (sresp_valid),
    .cack_valid       (cack_valid),
    .err_valid        (err_valid),
    .err_code         (err_code)
);
