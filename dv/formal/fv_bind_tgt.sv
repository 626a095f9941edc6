// Target properties bound into the RTL for simulation

bind bk_ni_tgt fv_tgt_check #(
  .FLIT_W(FLIT_W)
) u_fv_tgt (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .m_arvalid_o       (m_arvalid_o),
  .m_arready_i       (m_arready_i),
  .m_rvalid_i        (m_rvalid_i),
  .m_rready_o        (m_rready_o),
  .m_rlast_i         (m_rlast_i),
  .m_bvalid_i        (m_bvalid_i),
  .m_bready_o        (m_bready_o),
  .rsp_inj_tvalid_o  (rsp_inj_tvalid_o),
  .rsp_inj_tready_i  (rsp_inj_tready_i),
  .rsp_inj_tdata_o   (rsp_inj_tdata_o),
  .rsp_inj_tlast_o   (rsp_inj_tlast_o),
  .timeout_o         (timeout_o),
  .isolated_request_o(isolated_request_o)
);
