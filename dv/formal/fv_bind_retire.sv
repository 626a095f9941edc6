// Retirement sequencer properties bound into the RTL for simulation

bind bk_retire_seq fv_retire_check #(
  .TILES(TILES)
) u_fv_retire (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .retire_req_i    (retire_req_i),
  .retire_ack_o    (retire_ack_o),
  .req_retire_req_o(req_retire_req_o),
  .req_retire_ack_i(req_retire_ack_i),
  .req_status_i    (req_status_i),
  .rsp_retire_req_o(rsp_retire_req_o),
  .rsp_retire_ack_i(rsp_retire_ack_i),
  .idle_i          (idle_i)
);
