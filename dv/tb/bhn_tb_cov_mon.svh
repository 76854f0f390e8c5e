// ============================================================================
// bhn_tb_cov_mon.svh : slice port taps for the cover points
// ============================================================================

// The monitor is included in the testbench module. It samples the ports at
// each edge, as the models do, and drives nothing.
bhn_cov cov;

always @(posedge clk) begin
  if (env != null && models_on) begin
    if (cov == null) cov = new(env);
    cov.clock(cycle, rst_n);
    if (rst_n) begin
      if (s_req_valid) cov.req_in(s_req_flit);
      if (s_rsp_valid) cov.rsp_in(s_rsp_flit);
      if (s_dat_valid) cov.dat_in(s_dat_flit);
      if (m_snp_valid) cov.snp_out(m_snp_flit);
      if (m_rsp_valid) cov.rsp_out(m_rsp_flit);
      if (m_dat_valid) cov.dat_out(m_dat_flit);
      if (s_axi_awvalid && s_axi_awready)
        cov.dma_address(1'b1, int'(s_axi_awid), s_axi_awaddr, s_axi_awlock);
      if (s_axi_arvalid && s_axi_arready)
        cov.dma_address(1'b0, int'(s_axi_arid), s_axi_araddr, s_axi_arlock);
      if (s_axi_bvalid && s_axi_bready) cov.dma_response_seen(1'b1, int'(s_axi_bid), s_axi_bresp);
      if (s_axi_rvalid && s_axi_rready && s_axi_rlast)
        cov.dma_response_seen(1'b0, int'(s_axi_rid), s_axi_rresp);
      if (s_apb_psel && s_apb_penable && s_apb_pready)
        cov.register_access(s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb, s_apb_prdata);
    end
  end
end

final if ((cov != null) && $test$plusargs("COVER_REPORT")) cov.report();
