// ============================================================================
// gatesim_probe.sv : stand-in for the top-level checker at gate level
// ============================================================================
// The testbench reads the two counters of the real checker, so they are
// declared here and stay unknown.
module bhn_gate_probe (
    input wire        clk,
    input wire        rst_n,
    input wire [17:0] controls
);
  integer abort_latency_worst;
  integer abort_ignored_count;
  reg     reset_shown;

  initial begin
    #1;
    $display("GATESIM controls at start %b", controls);
  end

  always @(posedge clk) begin
    if (rst_n === 1'b1 && reset_shown !== 1'b1) begin
      reset_shown <= 1'b1;
      $display("GATESIM controls after reset %b", controls);
    end
  end
endmodule

bind bhn_top bhn_gate_probe u_top_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .controls({m_snp_valid, m_rsp_valid, m_dat_valid, s_req_credit, s_rsp_credit, s_dat_credit,
               m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready,
               s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid,
               s_apb_pready, irq})
);
