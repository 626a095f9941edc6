// AXI4 network on chip: request mesh, response mesh and one interface per tile

module bk_axi_noc
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned COLS            = 12,
  parameter  int unsigned ROWS            = 8,
  parameter  int unsigned FIFO_DEPTH      = 4,
  parameter  bit          BEAD_MIGRATION  = 1'b1,
  parameter  bit          RUNTIME_RETIRE  = 1'b1,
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
  localparam int unsigned TILES           = COLS * ROWS,
  localparam int unsigned EXT_ID_W        = EXT_ID_PREFIX_W + ID_W
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  // AXI4 slave port (from the tile's master)
  input  logic [         TILES-1:0]                   s_awvalid_i,
  output logic [         TILES-1:0]                   s_awready_o,
  input  logic [         TILES-1:0][        ID_W-1:0] s_awid_i,
  input  logic [         TILES-1:0][      ADDR_W-1:0] s_awaddr_i,
  input  logic [         TILES-1:0][   AXI_LEN_W-1:0] s_awlen_i,
  input  logic [         TILES-1:0][  AXI_SIZE_W-1:0] s_awsize_i,
  input  logic [         TILES-1:0][ AXI_BURST_W-1:0] s_awburst_i,
  input  logic [         TILES-1:0]                   s_awlock_i,
  input  logic [         TILES-1:0][ AXI_CACHE_W-1:0] s_awcache_i,
  input  logic [         TILES-1:0][  AXI_PROT_W-1:0] s_awprot_i,
  input  logic [         TILES-1:0][   AXI_QOS_W-1:0] s_awqos_i,
  input  logic [         TILES-1:0][AXI_REGION_W-1:0] s_awregion_i,
  input  logic [         TILES-1:0]                   s_wvalid_i,
  output logic [         TILES-1:0]                   s_wready_o,
  input  logic [         TILES-1:0][      DATA_W-1:0] s_wdata_i,
  input  logic [         TILES-1:0][    DATA_W/8-1:0] s_wstrb_i,
  input  logic [         TILES-1:0]                   s_wlast_i,
  output logic [         TILES-1:0]                   s_bvalid_o,
  input  logic [         TILES-1:0]                   s_bready_i,
  output logic [         TILES-1:0][        ID_W-1:0] s_bid_o,
  output logic [         TILES-1:0][  AXI_RESP_W-1:0] s_bresp_o,
  input  logic [         TILES-1:0]                   s_arvalid_i,
  output logic [         TILES-1:0]                   s_arready_o,
  input  logic [         TILES-1:0][        ID_W-1:0] s_arid_i,
  input  logic [         TILES-1:0][      ADDR_W-1:0] s_araddr_i,
  input  logic [         TILES-1:0][   AXI_LEN_W-1:0] s_arlen_i,
  input  logic [         TILES-1:0][  AXI_SIZE_W-1:0] s_arsize_i,
  input  logic [         TILES-1:0][ AXI_BURST_W-1:0] s_arburst_i,
  input  logic [         TILES-1:0]                   s_arlock_i,
  input  logic [         TILES-1:0][ AXI_CACHE_W-1:0] s_arcache_i,
  input  logic [         TILES-1:0][  AXI_PROT_W-1:0] s_arprot_i,
  input  logic [         TILES-1:0][   AXI_QOS_W-1:0] s_arqos_i,
  input  logic [         TILES-1:0][AXI_REGION_W-1:0] s_arregion_i,
  output logic [         TILES-1:0]                   s_rvalid_o,
  input  logic [         TILES-1:0]                   s_rready_i,
  output logic [         TILES-1:0][        ID_W-1:0] s_rid_o,
  output logic [         TILES-1:0][      DATA_W-1:0] s_rdata_o,
  output logic [         TILES-1:0][  AXI_RESP_W-1:0] s_rresp_o,
  output logic [         TILES-1:0]                   s_rlast_o,
  // AXI4 master port (to the tile's slave), extended IDs
  output logic [         TILES-1:0]                   m_awvalid_o,
  input  logic [         TILES-1:0]                   m_awready_i,
  output logic [         TILES-1:0][    EXT_ID_W-1:0] m_awid_o,
  output logic [         TILES-1:0][      ADDR_W-1:0] m_awaddr_o,
  output logic [         TILES-1:0][   AXI_LEN_W-1:0] m_awlen_o,
  output logic [         TILES-1:0][  AXI_SIZE_W-1:0] m_awsize_o,
  output logic [         TILES-1:0][ AXI_BURST_W-1:0] m_awburst_o,
  output logic [         TILES-1:0]                   m_awlock_o,
  output logic [         TILES-1:0][ AXI_CACHE_W-1:0] m_awcache_o,
  output logic [         TILES-1:0][  AXI_PROT_W-1:0] m_awprot_o,
  output logic [         TILES-1:0][   AXI_QOS_W-1:0] m_awqos_o,
  output logic [         TILES-1:0][AXI_REGION_W-1:0] m_awregion_o,
  output logic [         TILES-1:0]                   m_wvalid_o,
  input  logic [         TILES-1:0]                   m_wready_i,
  output logic [         TILES-1:0][      DATA_W-1:0] m_wdata_o,
  output logic [         TILES-1:0][    DATA_W/8-1:0] m_wstrb_o,
  output logic [         TILES-1:0]                   m_wlast_o,
  input  logic [         TILES-1:0]                   m_bvalid_i,
  output logic [         TILES-1:0]                   m_bready_o,
  input  logic [         TILES-1:0][    EXT_ID_W-1:0] m_bid_i,
  input  logic [         TILES-1:0][  AXI_RESP_W-1:0] m_bresp_i,
  output logic [         TILES-1:0]                   m_arvalid_o,
  input  logic [         TILES-1:0]                   m_arready_i,
  output logic [         TILES-1:0][    EXT_ID_W-1:0] m_arid_o,
  output logic [         TILES-1:0][      ADDR_W-1:0] m_araddr_o,
  output logic [         TILES-1:0][   AXI_LEN_W-1:0] m_arlen_o,
  output logic [         TILES-1:0][  AXI_SIZE_W-1:0] m_arsize_o,
  output logic [         TILES-1:0][ AXI_BURST_W-1:0] m_arburst_o,
  output logic [         TILES-1:0]                   m_arlock_o,
  output logic [         TILES-1:0][ AXI_CACHE_W-1:0] m_arcache_o,
  output logic [         TILES-1:0][  AXI_PROT_W-1:0] m_arprot_o,
  output logic [         TILES-1:0][   AXI_QOS_W-1:0] m_arqos_o,
  output logic [         TILES-1:0][AXI_REGION_W-1:0] m_arregion_o,
  input  logic [         TILES-1:0]                   m_rvalid_i,
  output logic [         TILES-1:0]                   m_rready_o,
  input  logic [         TILES-1:0][    EXT_ID_W-1:0] m_rid_i,
  input  logic [         TILES-1:0][      DATA_W-1:0] m_rdata_i,
  input  logic [         TILES-1:0][  AXI_RESP_W-1:0] m_rresp_i,
  input  logic [         TILES-1:0]                   m_rlast_i,
  input  logic [         TILES-1:0]                   harvest_i,
  input  logic [         TILES-1:0]                   retire_req_i,
  output logic [         TILES-1:0]                   retire_ack_o,
  output logic [         TILES-1:0]                   irq_o,
  input  logic [AXI_APB_ADDR_W-1:0]                   paddr_i,
  input  logic                                        psel_i,
  input  logic                                        penable_i,
  input  logic                                        pwrite_i,
  input  logic [    APB_DATA_W-1:0]                   pwdata_i,
  input  logic [  APB_DATA_W/8-1:0]                   pstrb_i,
  input  logic [               2:0]                   pprot_i,
  output logic [    APB_DATA_W-1:0]                   prdata_o,
  output logic                                        pready_o,
  output logic                                        pslverr_o
);

  localparam int unsigned MAX_LEN = ni_max_len(FLIT_W);

  // Parameter range
  if (DATA_W != 32 && DATA_W != 64 && DATA_W != 128 && DATA_W != 256) begin : g_bad_data
    $error("bk_axi_noc: DATA_W must be 32, 64, 128 or 256");
  end
  if (FLIT_W < DATA_W + DATA_W / 8 || FLIT_W < 64 || FLIT_W > 512) begin : g_bad_flit
    $error("bk_axi_noc: FLIT_W must lie in max(64, DATA_W + DATA_W/8) to 512");
  end
  if (ADDR_W < 32 || ADDR_W > MAX_ADDR_W) begin : g_bad_addr
    $error("bk_axi_noc: ADDR_W must lie in 32 to 64");
  end
  if (ID_W < 1 || ID_W > MAX_ID_W) begin : g_bad_id
    $error("bk_axi_noc: ID_W must lie in 1 to 8");
  end
  if (TILE_SHIFT < 12 || TILE_SHIFT > ADDR_W - 8) begin : g_bad_shift
    $error("bk_axi_noc: TILE_SHIFT must lie in 12 to ADDR_W - 8");
  end
  if (NI_SLOTS < 4 || NI_SLOTS > MAX_NI_SLOTS) begin : g_bad_slots
    $error("bk_axi_noc: NI_SLOTS must lie in 4 to 32");
  end
  if (ROB_BLOCKS < 2 || ROB_BLOCKS > 32) begin : g_bad_rob
    $error("bk_axi_noc: ROB_BLOCKS must lie in 2 to 32");
  end
  if (TGT_SLOTS < 2 || TGT_SLOTS > 32) begin : g_bad_tgt
    $error("bk_axi_noc: TGT_SLOTS must lie in 2 to 32");
  end
  if (W_BLOCKS < 2 || W_BLOCKS > 8) begin : g_bad_w
    $error("bk_axi_noc: W_BLOCKS must lie in 2 to 8");
  end
  if (TGT_READ_BLOCKS < 2 || TGT_READ_BLOCKS > 16) begin : g_bad_read
    $error("bk_axi_noc: TGT_READ_BLOCKS must lie in 2 to 16");
  end

  localparam logic [1:0] AXI_SEL_UNMAPPED = 2'd3;

  // One synchronized reset for both meshes and every interface, so that the
  // meshes leave reset in the same cycle and sample the same boot fault set.
  logic rst_n;

  bk_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // Request mesh
  logic         [     TILES-1:0]                 req_inj_tvalid;
  logic         [     TILES-1:0]                 req_inj_tready;
  logic         [     TILES-1:0][    FLIT_W-1:0] req_inj_tdata;
  logic         [     TILES-1:0]                 req_inj_tlast;
  logic         [     TILES-1:0]                 req_ej_tvalid;
  logic         [     TILES-1:0]                 req_ej_tready;
  logic         [     TILES-1:0][    FLIT_W-1:0] req_ej_tdata;
  logic         [     TILES-1:0]                 req_ej_tlast;
  logic         [     TILES-1:0]                 req_err_valid;
  logic         [     TILES-1:0]                 req_err_ready;
  err_resp_t    [     TILES-1:0]                 req_err_data;
  logic         [     TILES-1:0]                 req_retire_req;
  logic         [     TILES-1:0]                 req_retire_ack;
  tile_status_t [     TILES-1:0]                 req_status;
  logic                                          req_psel;
  logic         [APB_DATA_W-1:0]                 req_prdata;
  logic                                          req_pready;
  logic                                          req_pslverr;

  // Response mesh
  logic         [     TILES-1:0]                 rsp_inj_tvalid;
  logic         [     TILES-1:0]                 rsp_inj_tready;
  logic         [     TILES-1:0][    FLIT_W-1:0] rsp_inj_tdata;
  logic         [     TILES-1:0]                 rsp_inj_tlast;
  logic         [     TILES-1:0]                 rsp_ej_tvalid;
  logic         [     TILES-1:0]                 rsp_ej_tready;
  logic         [     TILES-1:0][    FLIT_W-1:0] rsp_ej_tdata;
  logic         [     TILES-1:0]                 rsp_ej_tlast;
  logic         [     TILES-1:0]                 rsp_err_valid;
  logic         [     TILES-1:0]                 rsp_err_ready;
  err_resp_t    [     TILES-1:0]                 rsp_err_data;
  logic         [     TILES-1:0]                 rsp_retire_req;
  logic         [     TILES-1:0]                 rsp_retire_ack;
  tile_status_t [     TILES-1:0]                 rsp_status;
  logic                                          rsp_psel;
  logic         [APB_DATA_W-1:0]                 rsp_prdata;
  logic                                          rsp_pready;
  logic                                          rsp_pslverr;

  // Interfaces
  logic         [     TILES-1:0]                 ni_psel;
  logic         [     TILES-1:0][APB_DATA_W-1:0] ni_prdata;
  logic         [     TILES-1:0]                 ni_pready;
  logic         [     TILES-1:0]                 ni_pslverr;
  ni_idle_t     [     TILES-1:0]                 ni_idle;

  // Decode the APB window
  logic         [           1:0]                 window;
  logic         [   COORD_W-1:0]                 ni_x;
  logic         [   COORD_W-1:0]                 ni_y;
  logic                                          ni_hit;

  assign window   = paddr_i[AXI_APB_ADDR_W-1-:2];
  assign ni_x     = paddr_i[NI_OFFSET_W+:COORD_W];
  assign ni_y     = paddr_i[NI_OFFSET_W+COORD_W+:COORD_W];
  assign ni_hit   = paddr_i[APB_ADDR_W-1-:2] == 2'b00 && 32'(ni_x) < COLS && 32'(ni_y) < ROWS;
  assign req_psel = psel_i && window == AXI_SEL_REQ_MESH;
  assign rsp_psel = psel_i && window == AXI_SEL_RSP_MESH;

  bk_noc #(
    .COLS          (COLS),
    .ROWS          (ROWS),
    .FLIT_W        (FLIT_W),
    .FIFO_DEPTH    (FIFO_DEPTH),
    .MAX_LEN       (MAX_LEN),
    .BEAD_MIGRATION(BEAD_MIGRATION),
    .RUNTIME_RETIRE(RUNTIME_RETIRE)
  ) u_req_mesh (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .inj_tvalid_i (req_inj_tvalid),
    .inj_tready_o (req_inj_tready),
    .inj_tdata_i  (req_inj_tdata),
    .inj_tlast_i  (req_inj_tlast),
    .ej_tvalid_o  (req_ej_tvalid),
    .ej_tready_i  (req_ej_tready),
    .ej_tdata_o   (req_ej_tdata),
    .ej_tlast_o   (req_ej_tlast),
    .err_valid_o  (req_err_valid),
    .err_ready_i  (req_err_ready),
    .err_data_o   (req_err_data),
    .harvest_i    (harvest_i),
    .retire_req_i (req_retire_req),
    .retire_ack_o (req_retire_ack),
    .tile_status_o(req_status),
    .paddr_i      (paddr_i[APB_ADDR_W-1:0]),
    .psel_i       (req_psel),
    .penable_i    (req_psel && penable_i),
    .pwrite_i     (pwrite_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .pprot_i      (pprot_i),
    .prdata_o     (req_prdata),
    .pready_o     (req_pready),
    .pslverr_o    (req_pslverr)
  );

  bk_noc #(
    .COLS          (COLS),
    .ROWS          (ROWS),
    .FLIT_W        (FLIT_W),
    .FIFO_DEPTH    (FIFO_DEPTH),
    .MAX_LEN       (MAX_LEN),
    .BEAD_MIGRATION(BEAD_MIGRATION),
    .RUNTIME_RETIRE(RUNTIME_RETIRE)
  ) u_rsp_mesh (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .inj_tvalid_i (rsp_inj_tvalid),
    .inj_tready_o (rsp_inj_tready),
    .inj_tdata_i  (rsp_inj_tdata),
    .inj_tlast_i  (rsp_inj_tlast),
    .ej_tvalid_o  (rsp_ej_tvalid),
    .ej_tready_i  (rsp_ej_tready),
    .ej_tdata_o   (rsp_ej_tdata),
    .ej_tlast_o   (rsp_ej_tlast),
    .err_valid_o  (rsp_err_valid),
    .err_ready_i  (rsp_err_ready),
    .err_data_o   (rsp_err_data),
    .harvest_i    (harvest_i),
    .retire_req_i (rsp_retire_req),
    .retire_ack_o (rsp_retire_ack),
    .tile_status_o(rsp_status),
    .paddr_i      (paddr_i[APB_ADDR_W-1:0]),
    .psel_i       (rsp_psel),
    .penable_i    (rsp_psel && penable_i),
    .pwrite_i     (pwrite_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .pprot_i      (pprot_i),
    .prdata_o     (rsp_prdata),
    .pready_o     (rsp_pready),
    .pslverr_o    (rsp_pslverr)
  );

  for (genvar y = 0; y < ROWS; y++) begin : g_row
    for (genvar x = 0; x < COLS; x++) begin : g_col
      localparam int unsigned T = y * COLS + x;

      assign ni_psel[T] = psel_i && window == AXI_SEL_NI && ni_hit &&
          ni_x == COORD_W'(x) && ni_y == COORD_W'(y);

      bk_ni #(
        .COLS           (COLS),
        .ROWS           (ROWS),
        .DATA_W         (DATA_W),
        .FLIT_W         (FLIT_W),
        .ADDR_W         (ADDR_W),
        .ID_W           (ID_W),
        .TILE_SHIFT     (TILE_SHIFT),
        .NI_SLOTS       (NI_SLOTS),
        .ROB_BLOCKS     (ROB_BLOCKS),
        .TGT_SLOTS      (TGT_SLOTS),
        .W_BLOCKS       (W_BLOCKS),
        .TGT_READ_BLOCKS(TGT_READ_BLOCKS)
      ) u_ni (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .coord_i         ('{y: COORD_W'(y), x: COORD_W'(x)}),
        .s_awvalid_i     (s_awvalid_i[T]),
        .s_awready_o     (s_awready_o[T]),
        .s_awid_i        (s_awid_i[T]),
        .s_awaddr_i      (s_awaddr_i[T]),
        .s_awlen_i       (s_awlen_i[T]),
        .s_awsize_i      (s_awsize_i[T]),
        .s_awburst_i     (s_awburst_i[T]),
        .s_awlock_i      (s_awlock_i[T]),
        .s_awcache_i     (s_awcache_i[T]),
        .s_awprot_i      (s_awprot_i[T]),
        .s_awqos_i       (s_awqos_i[T]),
        .s_awregion_i    (s_awregion_i[T]),
        .s_wvalid_i      (s_wvalid_i[T]),
        .s_wready_o      (s_wready_o[T]),
        .s_wdata_i       (s_wdata_i[T]),
        .s_wstrb_i       (s_wstrb_i[T]),
        .s_wlast_i       (s_wlast_i[T]),
        .s_bvalid_o      (s_bvalid_o[T]),
        .s_bready_i      (s_bready_i[T]),
        .s_bid_o         (s_bid_o[T]),
        .s_bresp_o       (s_bresp_o[T]),
        .s_arvalid_i     (s_arvalid_i[T]),
        .s_arready_o     (s_arready_o[T]),
        .s_arid_i        (s_arid_i[T]),
        .s_araddr_i      (s_araddr_i[T]),
        .s_arlen_i       (s_arlen_i[T]),
        .s_arsize_i      (s_arsize_i[T]),
        .s_arburst_i     (s_arburst_i[T]),
        .s_arlock_i      (s_arlock_i[T]),
        .s_arcache_i     (s_arcache_i[T]),
        .s_arprot_i      (s_arprot_i[T]),
        .s_arqos_i       (s_arqos_i[T]),
        .s_arregion_i    (s_arregion_i[T]),
        .s_rvalid_o      (s_rvalid_o[T]),
        .s_rready_i      (s_rready_i[T]),
        .s_rid_o         (s_rid_o[T]),
        .s_rdata_o       (s_rdata_o[T]),
        .s_rresp_o       (s_rresp_o[T]),
        .s_rlast_o       (s_rlast_o[T]),
        .m_awvalid_o     (m_awvalid_o[T]),
        .m_awready_i     (m_awready_i[T]),
        .m_awid_o        (m_awid_o[T]),
        .m_awaddr_o      (m_awaddr_o[T]),
        .m_awlen_o       (m_awlen_o[T]),
        .m_awsize_o      (m_awsize_o[T]),
        .m_awburst_o     (m_awburst_o[T]),
        .m_awlock_o      (m_awlock_o[T]),
        .m_awcache_o     (m_awcache_o[T]),
        .m_awprot_o      (m_awprot_o[T]),
        .m_awqos_o       (m_awqos_o[T]),
        .m_awregion_o    (m_awregion_o[T]),
        .m_wvalid_o      (m_wvalid_o[T]),
        .m_wready_i      (m_wready_i[T]),
        .m_wdata_o       (m_wdata_o[T]),
        .m_wstrb_o       (m_wstrb_o[T]),
        .m_wlast_o       (m_wlast_o[T]),
        .m_bvalid_i      (m_bvalid_i[T]),
        .m_bready_o      (m_bready_o[T]),
        .m_bid_i         (m_bid_i[T]),
        .m_bresp_i       (m_bresp_i[T]),
        .m_arvalid_o     (m_arvalid_o[T]),
        .m_arready_i     (m_arready_i[T]),
        .m_arid_o        (m_arid_o[T]),
        .m_araddr_o      (m_araddr_o[T]),
        .m_arlen_o       (m_arlen_o[T]),
        .m_arsize_o      (m_arsize_o[T]),
        .m_arburst_o     (m_arburst_o[T]),
        .m_arlock_o      (m_arlock_o[T]),
        .m_arcache_o     (m_arcache_o[T]),
        .m_arprot_o      (m_arprot_o[T]),
        .m_arqos_o       (m_arqos_o[T]),
        .m_arregion_o    (m_arregion_o[T]),
        .m_rvalid_i      (m_rvalid_i[T]),
        .m_rready_o      (m_rready_o[T]),
        .m_rid_i         (m_rid_i[T]),
        .m_rdata_i       (m_rdata_i[T]),
        .m_rresp_i       (m_rresp_i[T]),
        .m_rlast_i       (m_rlast_i[T]),
        .req_inj_tvalid_o(req_inj_tvalid[T]),
        .req_inj_tready_i(req_inj_tready[T]),
        .req_inj_tdata_o (req_inj_tdata[T]),
        .req_inj_tlast_o (req_inj_tlast[T]),
        .req_ej_tvalid_i (req_ej_tvalid[T]),
        .req_ej_tready_o (req_ej_tready[T]),
        .req_ej_tdata_i  (req_ej_tdata[T]),
        .req_ej_tlast_i  (req_ej_tlast[T]),
        .req_err_valid_i (req_err_valid[T]),
        .req_err_ready_o (req_err_ready[T]),
        .req_err_data_i  (req_err_data[T]),
        .rsp_inj_tvalid_o(rsp_inj_tvalid[T]),
        .rsp_inj_tready_i(rsp_inj_tready[T]),
        .rsp_inj_tdata_o (rsp_inj_tdata[T]),
        .rsp_inj_tlast_o (rsp_inj_tlast[T]),
        .rsp_ej_tvalid_i (rsp_ej_tvalid[T]),
        .rsp_ej_tready_o (rsp_ej_tready[T]),
        .rsp_ej_tdata_i  (rsp_ej_tdata[T]),
        .rsp_ej_tlast_i  (rsp_ej_tlast[T]),
        .rsp_err_valid_i (rsp_err_valid[T]),
        .rsp_err_ready_o (rsp_err_ready[T]),
        .rsp_err_data_i  (rsp_err_data[T]),
        .req_status_i    (req_status[T]),
        .rsp_status_i    (rsp_status[T]),
        .psel_i          (ni_psel[T]),
        .penable_i       (ni_psel[T] && penable_i),
        .pwrite_i        (pwrite_i),
        .paddr_i         (paddr_i[NI_OFFSET_W-1:0]),
        .pwdata_i        (pwdata_i),
        .pstrb_i         (pstrb_i),
        .prdata_o        (ni_prdata[T]),
        .pready_o        (ni_pready[T]),
        .pslverr_o       (ni_pslverr[T]),
        .irq_o           (irq_o[T]),
        .idle_o          (ni_idle[T])
      );
    end
  end

  bk_retire_seq #(
    .COLS          (COLS),
    .ROWS          (ROWS),
    .RUNTIME_RETIRE(RUNTIME_RETIRE)
  ) u_retire_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .retire_req_i    (retire_req_i),
    .retire_ack_o    (retire_ack_o),
    .req_retire_req_o(req_retire_req),
    .req_retire_ack_i(req_retire_ack),
    .req_status_i    (req_status),
    .rsp_retire_req_o(rsp_retire_req),
    .rsp_retire_ack_i(rsp_retire_ack),
    .rsp_status_i    (rsp_status),
    .idle_i          (ni_idle)
  );

  // Keep the selected interface in a register, so that the read data of the
  // window passes one AND-OR mux from the interface's own registers. The
  // address is stable through a transfer, so the register follows it from
  // the setup phase on.
  logic [TILES-1:0] ni_sel_q;
  logic             err_wait_q;
  logic             top_err;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ni_sel_q <= '0;
    end else begin
      ni_sel_q <= ni_psel;
    end
  end

  // Answer an unmapped window or a tile outside the mesh with one wait state
  assign top_err = psel_i && (window == AXI_SEL_UNMAPPED || (window == AXI_SEL_NI && !ni_hit));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      err_wait_q <= 1'b0;
    end else begin
      err_wait_q <= top_err && penable_i && !err_wait_q;
    end
  end

  // Return the answer of the selected window
  always_comb begin
    prdata_o  = '0;
    pready_o  = 1'b0;
    pslverr_o = 1'b0;
    if (psel_i && penable_i) begin
      unique case (window)
        AXI_SEL_REQ_MESH: begin
          prdata_o  = req_prdata;
          pready_o  = req_pready;
          pslverr_o = req_pslverr;
        end
        AXI_SEL_RSP_MESH: begin
          prdata_o  = rsp_prdata;
          pready_o  = rsp_pready;
          pslverr_o = rsp_pslverr;
        end
        AXI_SEL_NI: begin
          if (ni_hit) begin
            for (int t = 0; t < TILES; t++) begin
              prdata_o |= {APB_DATA_W{ni_sel_q[t]}} & ni_prdata[t];
            end
            pready_o  = |(ni_sel_q & ni_pready);
            pslverr_o = |(ni_sel_q & ni_pslverr);
          end else begin
            pready_o  = err_wait_q;
            pslverr_o = err_wait_q;
          end
        end
        default: begin
          pready_o  = err_wait_q;
          pslverr_o = err_wait_q;
        end
      endcase
    end
  end

  // Keep last cycle's transfer for the assertions. These copies have no
  // reset, so each one equals $past of its signal.
  logic                    past_wait_q;
  logic [AXI_APB_ADDR_W:0] past_request_q;

  always_ff @(posedge clk_i) begin
    past_wait_q    <= psel_i && penable_i && !pready_o;
    past_request_q <= {paddr_i, pwrite_i};
  end

  // Assertions
  a_ni_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(ni_psel))
  else $error("bk_axi_noc: more than one interface window selected");

  // Check the registered select in every cycle in which an interface answers
  // or the read mux completes a transfer. The select loads at the first edge
  // after the synchronized reset releases, before any interface can answer.
  a_ni_sel_follows :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    psel_i && penable_i && window == AXI_SEL_NI && ni_hit
      && (pready_o || (ni_psel & ni_pready) != '0) |-> ni_sel_q == ni_psel)
  else $error("bk_axi_noc: interface read mux not on the accessed window");

  a_apb_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    past_wait_q |-> psel_i && penable_i && {paddr_i, pwrite_i} === past_request_q)
  else $error("bk_axi_noc: APB transfer changed before it completed");

  a_ni_error :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    psel_i && penable_i && top_err |-> pready_o == err_wait_q && pslverr_o == err_wait_q)
  else $error("bk_axi_noc: unmapped APB access not answered with an error");

  c_ni_window :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    psel_i && penable_i && pready_o && window == AXI_SEL_NI && ni_hit);

  c_ni_outside :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    psel_i && penable_i && pready_o && window == AXI_SEL_NI && !ni_hit);

  c_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_n)
    psel_i && penable_i && pready_o && window == AXI_SEL_UNMAPPED);

endmodule
