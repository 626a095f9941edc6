// Reorder buffer properties bound into the RTL for simulation

bind bk_ni_rob fv_rob_check #(
  .DATA_W  (DATA_W),
  .ID_W    (ID_W),
  .NI_SLOTS(NI_SLOTS)
) u_fv_rob (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .s_bvalid_o    (s_bvalid_o),
  .s_bready_i    (s_bready_i),
  .s_bid_o       (s_bid_o),
  .s_rvalid_o    (s_rvalid_o),
  .s_rready_i    (s_rready_i),
  .s_rid_o       (s_rid_o),
  .s_rlast_o     (s_rlast_o),
  .alloc_valid_i (alloc_valid_i),
  .alloc_slot_i  (alloc_slot_i),
  .alloc_kind_i  (alloc_kind_i),
  .alloc_id_i    (alloc_id_i),
  .alloc_len_i   (alloc_len_i),
  .slot_busy_o   (slot_busy_o),
  .slot_stop_o   (slot_stop_o),
  .slot_done_o   (slot_done_o),
  .alloc_chunks_i(alloc_chunks_i),
  .alloc_local_i (alloc_local_i),
  .wdone_i       (wdone_i),
  .wdone_slot_i  (wdone_slot_i),
  .live_o        (),
  .r_beat_o      (),
  .r_slot_o      (),
  .r_burst_o     (),
  .b_slot_o      ()
);
