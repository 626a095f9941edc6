// AXI4 network interface of one tile

module bk_ni
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned COLS            = 12,
  parameter  int unsigned ROWS            = 8,
  parameter  int unsigned DATA_W          = 256,
  parameter  int unsigned FLIT_W          = 288,
  parameter  int unsigned ADDR_W          = 40,
  parameter  int unsigned ID_W            = 6,
  parameter  int unsigned TILE_SHIFT      = 28,
  parameter  int unsigned NI_SLOTS        = 16,
  parameter  int unsigned ROB_BLOCKS      = 16,
  parameter  int unsigned TGT_SLOTS       = 16,
  parameter  int unsigned W_BLOCKS        = 2,
  parameter  int unsigned TGT_READ_BLOCKS = 4,
  localparam int unsigned EXT_ID_W        = EXT_ID_PREFIX_W + ID_W
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  coord_t                          coord_i,
  // AXI4 slave port (from the tile's master)
  input  logic                            s_awvalid_i,
  output logic                            s_awready_o,
  input  logic         [        ID_W-1:0] s_awid_i,
  input  logic         [      ADDR_W-1:0] s_awaddr_i,
  input  logic         [   AXI_LEN_W-1:0] s_awlen_i,
  input  logic         [  AXI_SIZE_W-1:0] s_awsize_i,
  input  logic         [ AXI_BURST_W-1:0] s_awburst_i,
  input  logic                            s_awlock_i,
  input  logic         [ AXI_CACHE_W-1:0] s_awcache_i,
  input  logic         [  AXI_PROT_W-1:0] s_awprot_i,
  input  logic         [   AXI_QOS_W-1:0] s_awqos_i,
  input  logic         [AXI_REGION_W-1:0] s_awregion_i,
  input  logic                            s_wvalid_i,
  output logic                            s_wready_o,
  input  logic         [      DATA_W-1:0] s_wdata_i,
  input  logic         [    DATA_W/8-1:0] s_wstrb_i,
  input  logic                            s_wlast_i,
  output logic                            s_bvalid_o,
  input  logic                            s_bready_i,
  output logic         [        ID_W-1:0] s_bid_o,
  output logic         [  AXI_RESP_W-1:0] s_bresp_o,
  input  logic                            s_arvalid_i,
  output logic                            s_arready_o,
  input  logic         [        ID_W-1:0] s_arid_i,
  input  logic         [      ADDR_W-1:0] s_araddr_i,
  input  logic         [   AXI_LEN_W-1:0] s_arlen_i,
  input  logic         [  AXI_SIZE_W-1:0] s_arsize_i,
  input  logic         [ AXI_BURST_W-1:0] s_arburst_i,
  input  logic                            s_arlock_i,
  input  logic         [ AXI_CACHE_W-1:0] s_arcache_i,
  input  logic         [  AXI_PROT_W-1:0] s_arprot_i,
  input  logic         [   AXI_QOS_W-1:0] s_arqos_i,
  input  logic         [AXI_REGION_W-1:0] s_arregion_i,
  output logic                            s_rvalid_o,
  input  logic                            s_rready_i,
  output logic         [        ID_W-1:0] s_rid_o,
  output logic         [      DATA_W-1:0] s_rdata_o,
  output logic         [  AXI_RESP_W-1:0] s_rresp_o,
  output logic                            s_rlast_o,
  // AXI4 master port (to the tile's slave), extended IDs
  output logic                            m_awvalid_o,
  input  logic                            m_awready_i,
  output logic         [    EXT_ID_W-1:0] m_awid_o,
  output logic         [      ADDR_W-1:0] m_awaddr_o,
  output logic         [   AXI_LEN_W-1:0] m_awlen_o,
  output logic         [  AXI_SIZE_W-1:0] m_awsize_o,
  output logic         [ AXI_BURST_W-1:0] m_awburst_o,
  output logic                            m_awlock_o,
  output logic         [ AXI_CACHE_W-1:0] m_awcache_o,
  output logic         [  AXI_PROT_W-1:0] m_awprot_o,
  output logic         [   AXI_QOS_W-1:0] m_awqos_o,
  output logic         [AXI_REGION_W-1:0] m_awregion_o,
  output logic                            m_wvalid_o,
  input  logic                            m_wready_i,
  output logic         [      DATA_W-1:0] m_wdata_o,
  output logic         [    DATA_W/8-1:0] m_wstrb_o,
  output logic                            m_wlast_o,
  input  logic                            m_bvalid_i,
  output logic                            m_bready_o,
  input  logic         [    EXT_ID_W-1:0] m_bid_i,
  input  logic         [  AXI_RESP_W-1:0] m_bresp_i,
  output logic                            m_arvalid_o,
  input  logic                            m_arready_i,
  output logic         [    EXT_ID_W-1:0] m_arid_o,
  output logic         [      ADDR_W-1:0] m_araddr_o,
  output logic         [   AXI_LEN_W-1:0] m_arlen_o,
  output logic         [  AXI_SIZE_W-1:0] m_arsize_o,
  output logic         [ AXI_BURST_W-1:0] m_arburst_o,
  output logic                            m_arlock_o,
  output logic         [ AXI_CACHE_W-1:0] m_arcache_o,
  output logic         [  AXI_PROT_W-1:0] m_arprot_o,
  output logic         [   AXI_QOS_W-1:0] m_arqos_o,
  output logic         [AXI_REGION_W-1:0] m_arregion_o,
  input  logic                            m_rvalid_i,
  output logic                            m_rready_o,
  input  logic         [    EXT_ID_W-1:0] m_rid_i,
  input  logic         [      DATA_W-1:0] m_rdata_i,
  input  logic         [  AXI_RESP_W-1:0] m_rresp_i,
  input  logic                            m_rlast_i,
  // Request mesh: requests out, requests in, refusal echoes of own requests
  output logic                            req_inj_tvalid_o,
  input  logic                            req_inj_tready_i,
  output logic         [      FLIT_W-1:0] req_inj_tdata_o,
  output logic                            req_inj_tlast_o,
  input  logic                            req_ej_tvalid_i,
  output logic                            req_ej_tready_o,
  input  logic         [      FLIT_W-1:0] req_ej_tdata_i,
  input  logic                            req_ej_tlast_i,
  input  logic                            req_err_valid_i,
  output logic                            req_err_ready_o,
  input  err_resp_t                       req_err_data_i,
  // Response mesh: responses out, responses in, refusal echoes of own responses
  output logic                            rsp_inj_tvalid_o,
  input  logic                            rsp_inj_tready_i,
  output logic         [      FLIT_W-1:0] rsp_inj_tdata_o,
  output logic                            rsp_inj_tlast_o,
  input  logic                            rsp_ej_tvalid_i,
  output logic                            rsp_ej_tready_o,
  input  logic         [      FLIT_W-1:0] rsp_ej_tdata_i,
  input  logic                            rsp_ej_tlast_i,
  input  logic                            rsp_err_valid_i,
  output logic                            rsp_err_ready_o,
  input  err_resp_t                       rsp_err_data_i,
  // Tile status in each mesh
  input  tile_status_t                    req_status_i,
  input  tile_status_t                    rsp_status_i,
  // NI window
  input  logic                            psel_i,
  input  logic                            penable_i,
  input  logic                            pwrite_i,
  input  logic         [ NI_OFFSET_W-1:0] paddr_i,
  input  logic         [  APB_DATA_W-1:0] pwdata_i,
  input  logic         [APB_DATA_W/8-1:0] pstrb_i,
  output logic         [  APB_DATA_W-1:0] prdata_o,
  output logic                            pready_o,
  output logic                            pslverr_o,
  output logic                            irq_o,
  output ni_idle_t                        idle_o
);

  localparam int unsigned BACKLOG_W = SLOT_W + CHUNK_W + 1;

  // Slot table between the request side and the reorder side
  logic       [    NI_SLOTS-1:0]            slot_free;
  logic       [    NI_SLOTS-1:0]            slot_busy;
  logic       [    NI_SLOTS-1:0]            slot_gen;
  logic       [    NI_SLOTS-1:0]            slot_stop;
  logic       [    NI_SLOTS-1:0][CHUNK_W:0] slot_done;
  logic                                     alloc_valid;
  logic       [      SLOT_W-1:0]            alloc_slot;
  ni_kind_e                                 alloc_kind;
  logic       [        ID_W-1:0]            alloc_id;
  coord_t                                   alloc_dst;
  logic       [   AXI_LEN_W-1:0]            alloc_len;
  logic       [       CHUNK_W:0]            alloc_chunks;
  logic                                     alloc_lock;
  logic                                     alloc_local;
  axi_resp_e                                alloc_local_resp;
  logic                                     sent_valid;
  logic       [      SLOT_W-1:0]            sent_slot;
  logic                                     rsv_valid;
  logic                                     rsv_ready;
  logic       [      SLOT_W-1:0]            rsv_slot;
  logic       [     CHUNK_W-1:0]            rsv_chunk;
  logic                                     rsv_active;
  logic       [      SLOT_W-1:0]            rsv_active_slot;
  logic                                     wdone;
  logic       [      SLOT_W-1:0]            wdone_slot;

  // Request packets ahead of the injection arbiter
  logic                                     rd_pkt_tvalid;
  logic                                     rd_pkt_tready;
  logic       [      FLIT_W-1:0]            rd_pkt_tdata;
  logic                                     rd_pkt_tlast;
  logic                                     wr_pkt_tvalid;
  logic                                     wr_pkt_tready;
  logic       [      FLIT_W-1:0]            wr_pkt_tdata;
  logic                                     wr_pkt_tlast;
  logic                                     inj_locked_q;
  logic                                     inj_locked_d;
  logic                                     inj_write_q;
  logic                                     inj_prefer_write_q;
  logic                                     inj_write;
  logic                                     inj_open;

  // Register window
  logic                                     tick;
  logic       [            15:0]            init_timeout;
  logic       [            15:0]            tgt_timeout;
  logic                                     dead_insert;
  coord_t                                   dead_tile;
  logic       [DEAD_ENTRIES-1:0]            dead_valid;
  coord_t     [DEAD_ENTRIES-1:0]            dead_list;
  logic                                     release_valid;
  logic                                     release_pending;
  logic       [DEAD_ENTRIES-1:0]            release_waiting;
  coord_t     [DEAD_ENTRIES-1:0]            release_waiting_tile;
  coord_t                                   release_tile;
  logic                                     isolate;
  iso_cause_e                               isolate_cause;
  logic                                     isolated;
  ni_events_t                               events;

  // Unit events and idle states
  logic                                     req_request;
  logic                                     req_idle;
  logic                                     rob_response;
  logic                                     rob_refusal;
  logic                                     rob_timeout;
  logic                                     rob_late_drop;
  logic                                     rob_idle;
  logic                                     rob_drained;
  logic                                     inj_hold;
  logic                                     tgt_timeout_event;
  logic                                     tgt_late_drop;
  logic                                     tgt_isolated_request;
  logic                                     tgt_refusal;
  logic                                     tgt_idle;

  // Hold the master out until both meshes have ended boot. Each status bit
  // resets paused and falls as its mesh opens, also for a disabled tile.
  logic                                     req_opened_q;
  logic                                     rsp_opened_q;
  logic                                     booted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_opened_q <= 1'b0;
      rsp_opened_q <= 1'b0;
    end else begin
      if (!req_status_i.paused) begin
        req_opened_q <= 1'b1;
      end
      if (!rsp_status_i.paused) begin
        rsp_opened_q <= 1'b1;
      end
    end
  end

  assign booted = req_opened_q && rsp_opened_q;

  logic s_awvalid;
  logic s_awready;
  logic s_wvalid;
  logic s_wready;
  logic s_arvalid;
  logic s_arready;

  assign s_awvalid   = s_awvalid_i && booted;
  assign s_wvalid    = s_wvalid_i && booted;
  assign s_arvalid   = s_arvalid_i && booted;
  assign s_awready_o = s_awready && booted;
  assign s_wready_o  = s_wready && booted;
  assign s_arready_o = s_arready && booted;

  bk_ni_req #(
    .COLS      (COLS),
    .ROWS      (ROWS),
    .DATA_W    (DATA_W),
    .FLIT_W    (FLIT_W),
    .ADDR_W    (ADDR_W),
    .ID_W      (ID_W),
    .TILE_SHIFT(TILE_SHIFT),
    .NI_SLOTS  (NI_SLOTS),
    .W_BLOCKS  (W_BLOCKS)
  ) u_req (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .coord_i           (coord_i),
    .s_awvalid_i       (s_awvalid),
    .s_awready_o       (s_awready),
    .s_awid_i          (s_awid_i),
    .s_awaddr_i        (s_awaddr_i),
    .s_awlen_i         (s_awlen_i),
    .s_awsize_i        (s_awsize_i),
    .s_awburst_i       (s_awburst_i),
    .s_awlock_i        (s_awlock_i),
    .s_awcache_i       (s_awcache_i),
    .s_awprot_i        (s_awprot_i),
    .s_awqos_i         (s_awqos_i),
    .s_awregion_i      (s_awregion_i),
    .s_wvalid_i        (s_wvalid),
    .s_wready_o        (s_wready),
    .s_wdata_i         (s_wdata_i),
    .s_wstrb_i         (s_wstrb_i),
    .s_wlast_i         (s_wlast_i),
    .s_arvalid_i       (s_arvalid),
    .s_arready_o       (s_arready),
    .s_arid_i          (s_arid_i),
    .s_araddr_i        (s_araddr_i),
    .s_arlen_i         (s_arlen_i),
    .s_arsize_i        (s_arsize_i),
    .s_arburst_i       (s_arburst_i),
    .s_arlock_i        (s_arlock_i),
    .s_arcache_i       (s_arcache_i),
    .s_arprot_i        (s_arprot_i),
    .s_arqos_i         (s_arqos_i),
    .s_arregion_i      (s_arregion_i),
    .rd_pkt_tvalid_o   (rd_pkt_tvalid),
    .rd_pkt_tready_i   (rd_pkt_tready),
    .rd_pkt_tdata_o    (rd_pkt_tdata),
    .rd_pkt_tlast_o    (rd_pkt_tlast),
    .wr_pkt_tvalid_o   (wr_pkt_tvalid),
    .wr_pkt_tready_i   (wr_pkt_tready),
    .wr_pkt_tdata_o    (wr_pkt_tdata),
    .wr_pkt_tlast_o    (wr_pkt_tlast),
    .slot_free_i       (slot_free),
    .slot_busy_i       (slot_busy),
    .slot_gen_i        (slot_gen),
    .slot_stop_i       (slot_stop),
    .slot_done_i       (slot_done),
    .alloc_valid_o     (alloc_valid),
    .alloc_slot_o      (alloc_slot),
    .alloc_kind_o      (alloc_kind),
    .alloc_id_o        (alloc_id),
    .alloc_dst_o       (alloc_dst),
    .alloc_len_o       (alloc_len),
    .alloc_chunks_o    (alloc_chunks),
    .alloc_lock_o      (alloc_lock),
    .alloc_local_o     (alloc_local),
    .alloc_local_resp_o(alloc_local_resp),
    .sent_valid_o      (sent_valid),
    .sent_slot_o       (sent_slot),
    .rsv_valid_o       (rsv_valid),
    .rsv_ready_i       (rsv_ready),
    .rsv_slot_o        (rsv_slot),
    .rsv_chunk_o       (rsv_chunk),
    .rsv_active_o      (rsv_active),
    .rsv_active_slot_o (rsv_active_slot),
    .wdone_o           (wdone),
    .wdone_slot_o      (wdone_slot),
    .dead_valid_i      (dead_valid),
    .dead_tile_i       (dead_list),
    .request_o         (req_request),
    .idle_o            (req_idle)
  );

  bk_ni_rob #(
    .DATA_W    (DATA_W),
    .FLIT_W    (FLIT_W),
    .ID_W      (ID_W),
    .NI_SLOTS  (NI_SLOTS),
    .ROB_BLOCKS(ROB_BLOCKS)
  ) u_rob (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .s_bvalid_o            (s_bvalid_o),
    .s_bready_i            (s_bready_i),
    .s_bid_o               (s_bid_o),
    .s_bresp_o             (s_bresp_o),
    .s_rvalid_o            (s_rvalid_o),
    .s_rready_i            (s_rready_i),
    .s_rid_o               (s_rid_o),
    .s_rdata_o             (s_rdata_o),
    .s_rresp_o             (s_rresp_o),
    .s_rlast_o             (s_rlast_o),
    .rsp_ej_tvalid_i       (rsp_ej_tvalid_i),
    .rsp_ej_tready_o       (rsp_ej_tready_o),
    .rsp_ej_tdata_i        (rsp_ej_tdata_i),
    .rsp_ej_tlast_i        (rsp_ej_tlast_i),
    .req_err_valid_i       (req_err_valid_i),
    .req_err_ready_o       (req_err_ready_o),
    .req_err_data_i        (req_err_data_i),
    .slot_free_o           (slot_free),
    .slot_busy_o           (slot_busy),
    .slot_gen_o            (slot_gen),
    .slot_stop_o           (slot_stop),
    .slot_done_o           (slot_done),
    .alloc_valid_i         (alloc_valid),
    .alloc_slot_i          (alloc_slot),
    .alloc_kind_i          (alloc_kind),
    .alloc_id_i            (alloc_id),
    .alloc_dst_i           (alloc_dst),
    .alloc_len_i           (alloc_len),
    .alloc_chunks_i        (alloc_chunks),
    .alloc_lock_i          (alloc_lock),
    .alloc_local_i         (alloc_local),
    .alloc_local_resp_i    (alloc_local_resp),
    .sent_valid_i          (sent_valid),
    .sent_slot_i           (sent_slot),
    .rsv_valid_i           (rsv_valid),
    .rsv_ready_o           (rsv_ready),
    .rsv_slot_i            (rsv_slot),
    .rsv_chunk_i           (rsv_chunk),
    .rsv_active_i          (rsv_active),
    .rsv_active_slot_i     (rsv_active_slot),
    .wdone_i               (wdone),
    .wdone_slot_i          (wdone_slot),
    .tick_i                (tick),
    .paused_i              (req_status_i.paused || rsp_status_i.paused),
    .timeout_i             (init_timeout),
    .dead_insert_o         (dead_insert),
    .dead_tile_o           (dead_tile),
    .release_i             (release_valid),
    .release_tile_i        (release_tile),
    .release_pending_o     (release_pending),
    .release_waiting_o     (release_waiting),
    .release_waiting_tile_o(release_waiting_tile),
    .req_inj_idle_i        (!inj_locked_q),
    .req_paused_i          (req_status_i.paused),
    .req_busy_i            (req_status_i.busy),
    .req_disabled_i        (req_status_i.disabled),
    .drained_o             (rob_drained),
    .req_inj_hold_o        (inj_hold),
    .response_o            (rob_response),
    .refusal_o             (rob_refusal),
    .timeout_o             (rob_timeout),
    .late_drop_o           (rob_late_drop),
    .idle_o                (rob_idle)
  );

  bk_ni_tgt #(
    .DATA_W         (DATA_W),
    .FLIT_W         (FLIT_W),
    .ADDR_W         (ADDR_W),
    .ID_W           (ID_W),
    .TGT_SLOTS      (TGT_SLOTS),
    .TGT_READ_BLOCKS(TGT_READ_BLOCKS)
  ) u_tgt (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .coord_i           (coord_i),
    .req_ej_tvalid_i   (req_ej_tvalid_i),
    .req_ej_tready_o   (req_ej_tready_o),
    .req_ej_tdata_i    (req_ej_tdata_i),
    .req_ej_tlast_i    (req_ej_tlast_i),
    .m_awvalid_o       (m_awvalid_o),
    .m_awready_i       (m_awready_i),
    .m_awid_o          (m_awid_o),
    .m_awaddr_o        (m_awaddr_o),
    .m_awlen_o         (m_awlen_o),
    .m_awsize_o        (m_awsize_o),
    .m_awburst_o       (m_awburst_o),
    .m_awlock_o        (m_awlock_o),
    .m_awcache_o       (m_awcache_o),
    .m_awprot_o        (m_awprot_o),
    .m_awqos_o         (m_awqos_o),
    .m_awregion_o      (m_awregion_o),
    .m_wvalid_o        (m_wvalid_o),
    .m_wready_i        (m_wready_i),
    .m_wdata_o         (m_wdata_o),
    .m_wstrb_o         (m_wstrb_o),
    .m_wlast_o         (m_wlast_o),
    .m_bvalid_i        (m_bvalid_i),
    .m_bready_o        (m_bready_o),
    .m_bid_i           (m_bid_i),
    .m_bresp_i         (m_bresp_i),
    .m_arvalid_o       (m_arvalid_o),
    .m_arready_i       (m_arready_i),
    .m_arid_o          (m_arid_o),
    .m_araddr_o        (m_araddr_o),
    .m_arlen_o         (m_arlen_o),
    .m_arsize_o        (m_arsize_o),
    .m_arburst_o       (m_arburst_o),
    .m_arlock_o        (m_arlock_o),
    .m_arcache_o       (m_arcache_o),
    .m_arprot_o        (m_arprot_o),
    .m_arqos_o         (m_arqos_o),
    .m_arregion_o      (m_arregion_o),
    .m_rvalid_i        (m_rvalid_i),
    .m_rready_o        (m_rready_o),
    .m_rid_i           (m_rid_i),
    .m_rdata_i         (m_rdata_i),
    .m_rresp_i         (m_rresp_i),
    .m_rlast_i         (m_rlast_i),
    .rsp_inj_tvalid_o  (rsp_inj_tvalid_o),
    .rsp_inj_tready_i  (rsp_inj_tready_i),
    .rsp_inj_tdata_o   (rsp_inj_tdata_o),
    .rsp_inj_tlast_o   (rsp_inj_tlast_o),
    .rsp_err_valid_i   (rsp_err_valid_i),
    .rsp_err_ready_o   (rsp_err_ready_o),
    .rsp_err_data_i    (rsp_err_data_i),
    .tick_i            (tick),
    .paused_i          (rsp_status_i.paused),
    .timeout_i         (tgt_timeout),
    .isolated_i        (isolated),
    .isolate_o         (isolate),
    .isolate_cause_o   (isolate_cause),
    .timeout_o         (tgt_timeout_event),
    .late_drop_o       (tgt_late_drop),
    .isolated_request_o(tgt_isolated_request),
    .refusal_o         (tgt_refusal),
    .idle_o            (tgt_idle)
  );

  bk_ni_regs #(
    .DATA_W         (DATA_W),
    .FLIT_W         (FLIT_W),
    .ID_W           (ID_W),
    .NI_SLOTS       (NI_SLOTS),
    .ROB_BLOCKS     (ROB_BLOCKS),
    .TGT_SLOTS      (TGT_SLOTS),
    .W_BLOCKS       (W_BLOCKS),
    .TGT_READ_BLOCKS(TGT_READ_BLOCKS)
  ) u_regs (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .psel_i                (psel_i),
    .penable_i             (penable_i),
    .pwrite_i              (pwrite_i),
    .paddr_i               (paddr_i),
    .pwdata_i              (pwdata_i),
    .pstrb_i               (pstrb_i),
    .prdata_o              (prdata_o),
    .pready_o              (pready_o),
    .pslverr_o             (pslverr_o),
    .tick_o                (tick),
    .init_timeout_o        (init_timeout),
    .tgt_timeout_o         (tgt_timeout),
    .dead_insert_i         (dead_insert),
    .dead_tile_i           (dead_tile),
    .dead_valid_o          (dead_valid),
    .dead_tile_o           (dead_list),
    .release_o             (release_valid),
    .release_tile_o        (release_tile),
    .release_pending_i     (release_pending),
    .release_waiting_i     (release_waiting),
    .release_waiting_tile_i(release_waiting_tile),
    .isolate_i             (isolate),
    .isolate_cause_i       (isolate_cause),
    .isolated_o            (isolated),
    .events_i              (events),
    .idle_i                (idle_o),
    .irq_o                 (irq_o)
  );

  assign idle_o   = '{drained: rob_drained, init_idle: req_idle && rob_idle, tgt_idle: tgt_idle};

  // Inject request packets, reads against writes by round robin. The source
  // of the first flit offered is kept until its tail leaves, so an offer is
  // never withdrawn and two packets never interleave. A pending release
  // holds back the next head, which the reorder side waits for.
  assign inj_open = inj_locked_q || !inj_hold;

  always_comb begin
    if (inj_locked_q) begin
      inj_write = inj_write_q;
    end else if (rd_pkt_tvalid && wr_pkt_tvalid) begin
      inj_write = inj_prefer_write_q;
    end else begin
      inj_write = wr_pkt_tvalid;
    end
  end

  assign req_inj_tvalid_o = inj_open && (inj_write ? wr_pkt_tvalid : rd_pkt_tvalid);
  assign req_inj_tdata_o  = inj_write ? wr_pkt_tdata : rd_pkt_tdata;
  assign req_inj_tlast_o  = inj_write ? wr_pkt_tlast : rd_pkt_tlast;
  assign rd_pkt_tready    = inj_open && !inj_write && req_inj_tready_i;
  assign wr_pkt_tready    = inj_open && inj_write && req_inj_tready_i;

  always_comb begin
    inj_locked_d = inj_locked_q;
    if (req_inj_tvalid_o && req_inj_tready_i && req_inj_tlast_o) begin
      inj_locked_d = 1'b0;
    end else if (req_inj_tvalid_o) begin
      inj_locked_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_locked_q       <= 1'b0;
      inj_write_q        <= 1'b0;
      inj_prefer_write_q <= 1'b0;
    end else begin
      inj_locked_q <= inj_locked_d;
      inj_write_q  <= inj_write;
      if (req_inj_tvalid_o && req_inj_tready_i && req_inj_tlast_o) begin
        inj_prefer_write_q <= !inj_write;
      end
    end
  end

  // Merge the events that both sides count. A second pulse in the same
  // cycle waits in a backlog, so the counters miss none.
  logic [1:0] rob_counted;
  logic [1:0] tgt_counted;
  logic [1:0] merged_event;

  assign rob_counted = {rob_late_drop, rob_refusal};
  assign tgt_counted = {tgt_late_drop, tgt_refusal};

  for (genvar i = 0; i < 2; i++) begin : g_merge
    logic [BACKLOG_W-1:0] backlog_q;
    logic [BACKLOG_W-1:0] backlog_d;

    assign merged_event[i] = rob_counted[i] || tgt_counted[i] || (backlog_q != '0);

    always_comb begin
      backlog_d = backlog_q;
      if (rob_counted[i] && tgt_counted[i]) begin
        backlog_d = backlog_q + 1'b1;
      end else if (!rob_counted[i] && !tgt_counted[i] && backlog_q != '0) begin
        backlog_d = backlog_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        backlog_q <= '0;
      end else begin
        backlog_q <= backlog_d;
      end
    end

    a_backlog_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_counted[i] && tgt_counted[i] |-> backlog_q != '1)
    else $error("bk_ni: event backlog %0d overflows", i);
  end

  // The register window finds dead-list overflows itself
  assign events = '{
          request: req_request,
          response: rob_response,
          refusal: merged_event[0],
          init_timeout: rob_timeout,
          tgt_timeout: tgt_timeout_event,
          late_drop: merged_event[1],
          isolated_request: tgt_isolated_request,
          dead_overflow: 1'b0
      };

  logic unused;
  assign unused = ^{rsp_status_i.disabled, rsp_status_i.busy};

  // Keep last cycle's streams for the assertions. These copies have no
  // reset, so each one equals $past of its signal.
  logic            past_inj_wait_q;
  logic            past_rd_wait_q;
  logic            past_wr_wait_q;
  logic [FLIT_W:0] past_inj_q;
  logic [FLIT_W:0] past_rd_q;
  logic [FLIT_W:0] past_wr_q;

  always_ff @(posedge clk_i) begin
    past_inj_wait_q <= req_inj_tvalid_o && !req_inj_tready_i;
    past_rd_wait_q  <= rd_pkt_tvalid && !rd_pkt_tready;
    past_wr_wait_q  <= wr_pkt_tvalid && !wr_pkt_tready;
    past_inj_q      <= {req_inj_tdata_o, req_inj_tlast_o};
    past_rd_q       <= {rd_pkt_tdata, rd_pkt_tlast};
    past_wr_q       <= {wr_pkt_tdata, wr_pkt_tlast};
  end

  // Assertions
  a_boot_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !booted |-> !s_awready_o && !s_wready_o && !s_arready_o)
  else $error("bk_ni: AXI4 request accepted before both meshes opened");

  a_inj_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_inj_wait_q |-> req_inj_tvalid_o && {req_inj_tdata_o, req_inj_tlast_o} === past_inj_q)
  else $error("bk_ni: request injection changed before its handshake");

  a_inj_no_interleave :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_locked_q |-> inj_write == inj_write_q)
  else $error("bk_ni: request injection switched source inside a packet");

  a_rd_pkt_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_rd_wait_q |-> rd_pkt_tvalid && {rd_pkt_tdata, rd_pkt_tlast} === past_rd_q)
  else $error("bk_ni: read packet stream withdrawn or changed before its handshake");

  a_wr_pkt_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_wr_wait_q |-> wr_pkt_tvalid && {wr_pkt_tdata, wr_pkt_tlast} === past_wr_q)
  else $error("bk_ni: write packet stream withdrawn or changed before its handshake");

  a_ctl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_inj_tvalid_o, req_inj_tready_i, rd_pkt_tvalid, wr_pkt_tvalid, booted}
  ))
  else $error("bk_ni: unknown injection control");

  a_inj_held_for_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inj_hold && !inj_locked_q |-> !req_inj_tvalid_o)
  else $error("bk_ni: head offered while a release waits");

  c_inj_contended :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    !inj_locked_q && rd_pkt_tvalid && wr_pkt_tvalid);

  c_event_backlog :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rob_counted != '0 && rob_counted == tgt_counted);

endmodule
