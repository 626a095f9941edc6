// AXI top testbench

module tb_axi_noc
  import bk_pkg::*;
  import bk_axi_pkg::*;
  import tb_axi_pkg::*;
#(
  parameter int unsigned COLS            = 4,
  parameter int unsigned ROWS            = 4,
  parameter int unsigned FIFO_DEPTH      = 4,
  parameter bit          BEAD_MIGRATION  = 1'b1,
  parameter bit          RUNTIME_RETIRE  = 1'b1,
  parameter int unsigned DATA_W          = 64,
  parameter int unsigned FLIT_W          = 72,
  parameter int unsigned ADDR_W          = 40,
  parameter int unsigned ID_W            = 6,
  parameter int unsigned TILE_SHIFT      = 28,
  parameter int unsigned NI_SLOTS        = 16,
  parameter int unsigned ROB_BLOCKS      = 16,
  parameter int unsigned TGT_SLOTS       = 16,
  parameter int unsigned W_BLOCKS        = 2,
  parameter int unsigned TGT_READ_BLOCKS = 4
);

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned EXT_ID_W = EXT_ID_PREFIX_W + ID_W;
  localparam int unsigned DATA_BYTES = DATA_W / 8;
  localparam int unsigned MAX_SIZE = $clog2(DATA_BYTES);
  localparam int unsigned TREE_DEPTH = (ROWS - 1) + (COLS - 1);
  localparam longint unsigned BOOT_LIMIT = 12 * TILES + 80 * (2 * TREE_DEPTH + 4)
                                         + ((TILES + 31) / 32) * (2 * TREE_DEPTH + 3);
  localparam longint unsigned RETIRE_LIMIT = 15000;
  localparam longint unsigned RETIRE_TARGET = 8000;
  localparam real BANDWIDTH_TARGET = 0.85;
  localparam int unsigned LATENCY_TARGET = 4;
  localparam int unsigned CLOCK_HALF = 5;

  // Mesh global window
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD0 = 12'h004;
  localparam logic [11:0] REG_EPOCH = 12'h00C;
  localparam logic [11:0] REG_SCRATCH = 12'h010;
  localparam logic [9:0] REG_STATUS = 10'h000;
  localparam logic [9:0] REG_CTRL = 10'h040;
  localparam logic [3:0] PHASE_BOOT_VALUE = 4'd0;
  localparam logic [3:0] PHASE_RUN_VALUE = 4'd6;

  logic                                                   clk;
  logic                                                   rst_n;

  logic            [         TILES-1:0]                   s_awvalid;
  logic            [         TILES-1:0]                   s_awready;
  logic            [         TILES-1:0][        ID_W-1:0] s_awid;
  logic            [         TILES-1:0][      ADDR_W-1:0] s_awaddr;
  logic            [         TILES-1:0][   AXI_LEN_W-1:0] s_awlen;
  logic            [         TILES-1:0][  AXI_SIZE_W-1:0] s_awsize;
  logic            [         TILES-1:0][ AXI_BURST_W-1:0] s_awburst;
  logic            [         TILES-1:0]                   s_awlock;
  logic            [         TILES-1:0][ AXI_CACHE_W-1:0] s_awcache;
  logic            [         TILES-1:0][  AXI_PROT_W-1:0] s_awprot;
  logic            [         TILES-1:0][   AXI_QOS_W-1:0] s_awqos;
  logic            [         TILES-1:0][AXI_REGION_W-1:0] s_awregion;
  logic            [         TILES-1:0]                   s_wvalid;
  logic            [         TILES-1:0]                   s_wready;
  logic            [         TILES-1:0][      DATA_W-1:0] s_wdata;
  logic            [         TILES-1:0][    DATA_W/8-1:0] s_wstrb;
  logic            [         TILES-1:0]                   s_wlast;
  logic            [         TILES-1:0]                   s_bvalid;
  logic            [         TILES-1:0]                   s_bready;
  logic            [         TILES-1:0][        ID_W-1:0] s_bid;
  logic            [         TILES-1:0][  AXI_RESP_W-1:0] s_bresp;
  logic            [         TILES-1:0]                   s_arvalid;
  logic            [         TILES-1:0]                   s_arready;
  logic            [         TILES-1:0][        ID_W-1:0] s_arid;
  logic            [         TILES-1:0][      ADDR_W-1:0] s_araddr;
  logic            [         TILES-1:0][   AXI_LEN_W-1:0] s_arlen;
  logic            [         TILES-1:0][  AXI_SIZE_W-1:0] s_arsize;
  logic            [         TILES-1:0][ AXI_BURST_W-1:0] s_arburst;
  logic            [         TILES-1:0]                   s_arlock;
  logic            [         TILES-1:0][ AXI_CACHE_W-1:0] s_arcache;
  logic            [         TILES-1:0][  AXI_PROT_W-1:0] s_arprot;
  logic            [         TILES-1:0][   AXI_QOS_W-1:0] s_arqos;
  logic            [         TILES-1:0][AXI_REGION_W-1:0] s_arregion;
  logic            [         TILES-1:0]                   s_rvalid;
  logic            [         TILES-1:0]                   s_rready;
  logic            [         TILES-1:0][        ID_W-1:0] s_rid;
  logic            [         TILES-1:0][      DATA_W-1:0] s_rdata;
  logic            [         TILES-1:0][  AXI_RESP_W-1:0] s_rresp;
  logic            [         TILES-1:0]                   s_rlast;

  logic            [         TILES-1:0]                   m_awvalid;
  logic            [         TILES-1:0]                   m_awready;
  logic            [         TILES-1:0][    EXT_ID_W-1:0] m_awid;
  logic            [         TILES-1:0][      ADDR_W-1:0] m_awaddr;
  logic            [         TILES-1:0][   AXI_LEN_W-1:0] m_awlen;
  logic            [         TILES-1:0][  AXI_SIZE_W-1:0] m_awsize;
  logic            [         TILES-1:0][ AXI_BURST_W-1:0] m_awburst;
  logic            [         TILES-1:0]                   m_awlock;
  logic            [         TILES-1:0][ AXI_CACHE_W-1:0] m_awcache;
  logic            [         TILES-1:0][  AXI_PROT_W-1:0] m_awprot;
  logic            [         TILES-1:0][   AXI_QOS_W-1:0] m_awqos;
  logic            [         TILES-1:0][AXI_REGION_W-1:0] m_awregion;
  logic            [         TILES-1:0]                   m_wvalid;
  logic            [         TILES-1:0]                   m_wready;
  logic            [         TILES-1:0][      DATA_W-1:0] m_wdata;
  logic            [         TILES-1:0][    DATA_W/8-1:0] m_wstrb;
  logic            [         TILES-1:0]                   m_wlast;
  logic            [         TILES-1:0]                   m_bvalid;
  logic            [         TILES-1:0]                   m_bready;
  logic            [         TILES-1:0][    EXT_ID_W-1:0] m_bid;
  logic            [         TILES-1:0][  AXI_RESP_W-1:0] m_bresp;
  logic            [         TILES-1:0]                   m_arvalid;
  logic            [         TILES-1:0]                   m_arready;
  logic            [         TILES-1:0][    EXT_ID_W-1:0] m_arid;
  logic            [         TILES-1:0][      ADDR_W-1:0] m_araddr;
  logic            [         TILES-1:0][   AXI_LEN_W-1:0] m_arlen;
  logic            [         TILES-1:0][  AXI_SIZE_W-1:0] m_arsize;
  logic            [         TILES-1:0][ AXI_BURST_W-1:0] m_arburst;
  logic            [         TILES-1:0]                   m_arlock;
  logic            [         TILES-1:0][ AXI_CACHE_W-1:0] m_arcache;
  logic            [         TILES-1:0][  AXI_PROT_W-1:0] m_arprot;
  logic            [         TILES-1:0][   AXI_QOS_W-1:0] m_arqos;
  logic            [         TILES-1:0][AXI_REGION_W-1:0] m_arregion;
  logic            [         TILES-1:0]                   m_rvalid;
  logic            [         TILES-1:0]                   m_rready;
  logic            [         TILES-1:0][    EXT_ID_W-1:0] m_rid;
  logic            [         TILES-1:0][      DATA_W-1:0] m_rdata;
  logic            [         TILES-1:0][  AXI_RESP_W-1:0] m_rresp;
  logic            [         TILES-1:0]                   m_rlast;

  logic            [         TILES-1:0]                   harvest;
  logic            [         TILES-1:0]                   retire_req;
  logic            [         TILES-1:0]                   retire_ack;
  logic            [         TILES-1:0]                   irq;

  logic            [AXI_APB_ADDR_W-1:0]                   paddr;
  logic                                                   psel;
  logic                                                   penable;
  logic                                                   pwrite;
  logic            [    APB_DATA_W-1:0]                   pwdata;
  logic            [  APB_DATA_W/8-1:0]                   pstrb;
  logic            [               2:0]                   pprot;
  logic            [    APB_DATA_W-1:0]                   prdata;
  logic                                                   pready;
  logic                                                   pslverr;

  string                                                  test_name;
  longint unsigned                                        watchdog;
  longint unsigned                                        stall_limit;
  longint unsigned                                        release_cycle;
  longint unsigned                                        first_handshake;
  longint unsigned                                        last_boot_read;
  int unsigned                                            transactions;
  int unsigned                                            epochs;
  logic            [         TILES-1:0]                   ack_expected;
  logic            [         TILES-1:0]                   disabled;
  int unsigned                                            reset_edges;
  bit                                                     unknown_reported;

  // End-of-test checks that a test may turn off
  bit                                                     check_counters;
  bit                                                     check_idle;
  bit                                                     check_no_timeouts;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // Count cycles at the falling edge, so every rising-edge process sees one number
  always @(negedge clk) cycle++;

  bk_axi_noc #(
    .COLS           (COLS),
    .ROWS           (ROWS),
    .FIFO_DEPTH     (FIFO_DEPTH),
    .BEAD_MIGRATION (BEAD_MIGRATION),
    .RUNTIME_RETIRE (RUNTIME_RETIRE),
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
  ) dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .s_awvalid_i (s_awvalid),
    .s_awready_o (s_awready),
    .s_awid_i    (s_awid),
    .s_awaddr_i  (s_awaddr),
    .s_awlen_i   (s_awlen),
    .s_awsize_i  (s_awsize),
    .s_awburst_i (s_awburst),
    .s_awlock_i  (s_awlock),
    .s_awcache_i (s_awcache),
    .s_awprot_i  (s_awprot),
    .s_awqos_i   (s_awqos),
    .s_awregion_i(s_awregion),
    .s_wvalid_i  (s_wvalid),
    .s_wready_o  (s_wready),
    .s_wdata_i   (s_wdata),
    .s_wstrb_i   (s_wstrb),
    .s_wlast_i   (s_wlast),
    .s_bvalid_o  (s_bvalid),
    .s_bready_i  (s_bready),
    .s_bid_o     (s_bid),
    .s_bresp_o   (s_bresp),
    .s_arvalid_i (s_arvalid),
    .s_arready_o (s_arready),
    .s_arid_i    (s_arid),
    .s_araddr_i  (s_araddr),
    .s_arlen_i   (s_arlen),
    .s_arsize_i  (s_arsize),
    .s_arburst_i (s_arburst),
    .s_arlock_i  (s_arlock),
    .s_arcache_i (s_arcache),
    .s_arprot_i  (s_arprot),
    .s_arqos_i   (s_arqos),
    .s_arregion_i(s_arregion),
    .s_rvalid_o  (s_rvalid),
    .s_rready_i  (s_rready),
    .s_rid_o     (s_rid),
    .s_rdata_o   (s_rdata),
    .s_rresp_o   (s_rresp),
    .s_rlast_o   (s_rlast),
    .m_awvalid_o (m_awvalid),
    .m_awready_i (m_awready),
    .m_awid_o    (m_awid),
    .m_awaddr_o  (m_awaddr),
    .m_awlen_o   (m_awlen),
    .m_awsize_o  (m_awsize),
    .m_awburst_o (m_awburst),
    .m_awlock_o  (m_awlock),
    .m_awcache_o (m_awcache),
    .m_awprot_o  (m_awprot),
    .m_awqos_o   (m_awqos),
    .m_awregion_o(m_awregion),
    .m_wvalid_o  (m_wvalid),
    .m_wready_i  (m_wready),
    .m_wdata_o   (m_wdata),
    .m_wstrb_o   (m_wstrb),
    .m_wlast_o   (m_wlast),
    .m_bvalid_i  (m_bvalid),
    .m_bready_o  (m_bready),
    .m_bid_i     (m_bid),
    .m_bresp_i   (m_bresp),
    .m_arvalid_o (m_arvalid),
    .m_arready_i (m_arready),
    .m_arid_o    (m_arid),
    .m_araddr_o  (m_araddr),
    .m_arlen_o   (m_arlen),
    .m_arsize_o  (m_arsize),
    .m_arburst_o (m_arburst),
    .m_arlock_o  (m_arlock),
    .m_arcache_o (m_arcache),
    .m_arprot_o  (m_arprot),
    .m_arqos_o   (m_arqos),
    .m_arregion_o(m_arregion),
    .m_rvalid_i  (m_rvalid),
    .m_rready_o  (m_rready),
    .m_rid_i     (m_rid),
    .m_rdata_i   (m_rdata),
    .m_rresp_i   (m_rresp),
    .m_rlast_i   (m_rlast),
    .harvest_i   (harvest),
    .retire_req_i(retire_req),
    .retire_ack_o(retire_ack),
    .irq_o       (irq),
    .paddr_i     (paddr),
    .psel_i      (psel),
    .penable_i   (penable),
    .pwrite_i    (pwrite),
    .pwdata_i    (pwdata),
    .pstrb_i     (pstrb),
    .pprot_i     (pprot),
    .prdata_o    (prdata),
    .pready_o    (pready),
    .pslverr_o   (pslverr)
  );

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    tb_axi_master #(
      .TILE  (tile),
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .ID_W  (ID_W)
    ) u_master (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .awvalid_o (s_awvalid[tile]),
      .awready_i (s_awready[tile]),
      .awid_o    (s_awid[tile]),
      .awaddr_o  (s_awaddr[tile]),
      .awlen_o   (s_awlen[tile]),
      .awsize_o  (s_awsize[tile]),
      .awburst_o (s_awburst[tile]),
      .awlock_o  (s_awlock[tile]),
      .awcache_o (s_awcache[tile]),
      .awprot_o  (s_awprot[tile]),
      .awqos_o   (s_awqos[tile]),
      .awregion_o(s_awregion[tile]),
      .wvalid_o  (s_wvalid[tile]),
      .wready_i  (s_wready[tile]),
      .wdata_o   (s_wdata[tile]),
      .wstrb_o   (s_wstrb[tile]),
      .wlast_o   (s_wlast[tile]),
      .bvalid_i  (s_bvalid[tile]),
      .bready_o  (s_bready[tile]),
      .bid_i     (s_bid[tile]),
      .bresp_i   (s_bresp[tile]),
      .arvalid_o (s_arvalid[tile]),
      .arready_i (s_arready[tile]),
      .arid_o    (s_arid[tile]),
      .araddr_o  (s_araddr[tile]),
      .arlen_o   (s_arlen[tile]),
      .arsize_o  (s_arsize[tile]),
      .arburst_o (s_arburst[tile]),
      .arlock_o  (s_arlock[tile]),
      .arcache_o (s_arcache[tile]),
      .arprot_o  (s_arprot[tile]),
      .arqos_o   (s_arqos[tile]),
      .arregion_o(s_arregion[tile]),
      .rvalid_i  (s_rvalid[tile]),
      .rready_o  (s_rready[tile]),
      .rid_i     (s_rid[tile]),
      .rdata_i   (s_rdata[tile]),
      .rresp_i   (s_rresp[tile]),
      .rlast_i   (s_rlast[tile])
    );

    tb_axi_slave #(
      .TILE  (tile),
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .ID_W  (EXT_ID_W)
    ) u_slave (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .awvalid_i (m_awvalid[tile]),
      .awready_o (m_awready[tile]),
      .awid_i    (m_awid[tile]),
      .awaddr_i  (m_awaddr[tile]),
      .awlen_i   (m_awlen[tile]),
      .awsize_i  (m_awsize[tile]),
      .awburst_i (m_awburst[tile]),
      .awlock_i  (m_awlock[tile]),
      .awcache_i (m_awcache[tile]),
      .awprot_i  (m_awprot[tile]),
      .awqos_i   (m_awqos[tile]),
      .awregion_i(m_awregion[tile]),
      .wvalid_i  (m_wvalid[tile]),
      .wready_o  (m_wready[tile]),
      .wdata_i   (m_wdata[tile]),
      .wstrb_i   (m_wstrb[tile]),
      .wlast_i   (m_wlast[tile]),
      .bvalid_o  (m_bvalid[tile]),
      .bready_i  (m_bready[tile]),
      .bid_o     (m_bid[tile]),
      .bresp_o   (m_bresp[tile]),
      .arvalid_i (m_arvalid[tile]),
      .arready_o (m_arready[tile]),
      .arid_i    (m_arid[tile]),
      .araddr_i  (m_araddr[tile]),
      .arlen_i   (m_arlen[tile]),
      .arsize_i  (m_arsize[tile]),
      .arburst_i (m_arburst[tile]),
      .arlock_i  (m_arlock[tile]),
      .arcache_i (m_arcache[tile]),
      .arprot_i  (m_arprot[tile]),
      .arqos_i   (m_arqos[tile]),
      .arregion_i(m_arregion[tile]),
      .rvalid_o  (m_rvalid[tile]),
      .rready_i  (m_rready[tile]),
      .rid_o     (m_rid[tile]),
      .rdata_o   (m_rdata[tile]),
      .rresp_o   (m_rresp[tile]),
      .rlast_o   (m_rlast[tile])
    );

    tb_axi_check #(
      .NAME  ($sformatf("tile %0d slave port", tile)),
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .ID_W  (ID_W)
    ) u_slave_port_check (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .awvalid (s_awvalid[tile]),
      .awready (s_awready[tile]),
      .awid    (s_awid[tile]),
      .awaddr  (s_awaddr[tile]),
      .awlen   (s_awlen[tile]),
      .awsize  (s_awsize[tile]),
      .awburst (s_awburst[tile]),
      .awlock  (s_awlock[tile]),
      .awcache (s_awcache[tile]),
      .awprot  (s_awprot[tile]),
      .awqos   (s_awqos[tile]),
      .awregion(s_awregion[tile]),
      .wvalid  (s_wvalid[tile]),
      .wready  (s_wready[tile]),
      .wdata   (s_wdata[tile]),
      .wstrb   (s_wstrb[tile]),
      .wlast   (s_wlast[tile]),
      .bvalid  (s_bvalid[tile]),
      .bready  (s_bready[tile]),
      .bid     (s_bid[tile]),
      .bresp   (s_bresp[tile]),
      .arvalid (s_arvalid[tile]),
      .arready (s_arready[tile]),
      .arid    (s_arid[tile]),
      .araddr  (s_araddr[tile]),
      .arlen   (s_arlen[tile]),
      .arsize  (s_arsize[tile]),
      .arburst (s_arburst[tile]),
      .arlock  (s_arlock[tile]),
      .arcache (s_arcache[tile]),
      .arprot  (s_arprot[tile]),
      .arqos   (s_arqos[tile]),
      .arregion(s_arregion[tile]),
      .rvalid  (s_rvalid[tile]),
      .rready  (s_rready[tile]),
      .rid     (s_rid[tile]),
      .rdata   (s_rdata[tile]),
      .rresp   (s_rresp[tile]),
      .rlast   (s_rlast[tile])
    );

    tb_axi_check #(
      .NAME  ($sformatf("tile %0d master port", tile)),
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W),
      .ID_W  (EXT_ID_W)
    ) u_master_port_check (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .awvalid (m_awvalid[tile]),
      .awready (m_awready[tile]),
      .awid    (m_awid[tile]),
      .awaddr  (m_awaddr[tile]),
      .awlen   (m_awlen[tile]),
      .awsize  (m_awsize[tile]),
      .awburst (m_awburst[tile]),
      .awlock  (m_awlock[tile]),
      .awcache (m_awcache[tile]),
      .awprot  (m_awprot[tile]),
      .awqos   (m_awqos[tile]),
      .awregion(m_awregion[tile]),
      .wvalid  (m_wvalid[tile]),
      .wready  (m_wready[tile]),
      .wdata   (m_wdata[tile]),
      .wstrb   (m_wstrb[tile]),
      .wlast   (m_wlast[tile]),
      .bvalid  (m_bvalid[tile]),
      .bready  (m_bready[tile]),
      .bid     (m_bid[tile]),
      .bresp   (m_bresp[tile]),
      .arvalid (m_arvalid[tile]),
      .arready (m_arready[tile]),
      .arid    (m_arid[tile]),
      .araddr  (m_araddr[tile]),
      .arlen   (m_arlen[tile]),
      .arsize  (m_arsize[tile]),
      .arburst (m_arburst[tile]),
      .arlock  (m_arlock[tile]),
      .arcache (m_arcache[tile]),
      .arprot  (m_arprot[tile]),
      .arqos   (m_arqos[tile]),
      .arregion(m_arregion[tile]),
      .rvalid  (m_rvalid[tile]),
      .rready  (m_rready[tile]),
      .rid     (m_rid[tile]),
      .rdata   (m_rdata[tile]),
      .rresp   (m_rresp[tile]),
      .rlast   (m_rlast[tile])
    );
  end

  tb_axi_apb u_apb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .paddr_o  (paddr),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  // Quiet ports during reset. The first edge of a reset is skipped, because a flop whose reset
  // net starts low sees no falling edge and resets only at that edge.
  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges != 0) begin
      if ((s_awready | s_wready | s_arready | s_bvalid | s_rvalid) != '0) begin
        fail($sformatf(
             "slave ports active in reset: AWREADY 0x%0h WREADY 0x%0h ARREADY 0x%0h",
             s_awready,
             s_wready,
             s_arready
             ));
      end
      if ((m_awvalid | m_wvalid | m_arvalid) != '0) begin
        fail($sformatf(
             "master ports active in reset: AWVALID 0x%0h WVALID 0x%0h ARVALID 0x%0h",
             m_awvalid,
             m_wvalid,
             m_arvalid
             ));
      end
      if (retire_ack != '0) fail($sformatf("retire_ack 0x%0h in reset", retire_ack));
    end
  end

  // Note the first transfer taken after a reset, and acknowledges nobody asked for
  always @(posedge clk) begin
    if (rst_n && reset_edges == 0 && !unknown_reported) begin
      if ($isunknown(
              {s_awready, s_wready, s_bvalid, s_arready, s_rvalid, m_awvalid, m_wvalid, m_bready}
          ) || $isunknown(
              {m_arvalid, m_rready, retire_ack, irq, pready}
          )) begin
        fail($sformatf(
             "unknown control output after reset: retire_ack 0x%0h irq 0x%0h", retire_ack, irq));
        unknown_reported = 1'b1;
      end
    end
    if (rst_n) begin
      if (first_handshake == 0 && ((s_awvalid & s_awready) | (s_wvalid & s_wready)
                                   | (s_arvalid & s_arready)) != '0) begin
        first_handshake = cycle;
      end
      if ((retire_ack & ~ack_expected) != '0) begin
        fail(
            $sformatf(
            "retire_ack 0x%0h raised for a tile that did not request it", retire_ack & ~ack_expected
            ));
        ack_expected |= retire_ack;
      end
    end
  end

  // Stop a hung test: nothing answered for the stall bound while requests wait
  always @(posedge clk) begin
    if (env != null) begin
      if (!rst_n || env.waiting() == 0) begin
        env.last_progress = cycle;
      end else if (cycle - env.last_progress > stall_limit) begin
        fail($sformatf(
             "no answer for %0d cycles with %0d requests waiting", stall_limit, env.waiting()));
        env.report_waiting();
        $display("FAIL %s: stalled", test_name);
        $finish;
      end
    end
    if (cycle == watchdog) begin
      fail($sformatf("watchdog expired after %0d cycles", watchdog));
      if (env != null) env.report_waiting();
      $display("FAIL %s: watchdog", test_name);
      $finish;
    end
  end

  // Request packets as each initiator offers them to the request mesh, read by hierarchical
  // reference at the mesh's injection port. A chunk counts as sent in the first cycle in which
  // its head is offered, and is named once its header flits are in.
  localparam int unsigned HEADER_FLITS = req_header_flits(FLIT_W);

  logic            [HEADER_FLITS*FLIT_W-1:0] offered_header  [TILES];
  int unsigned                               offered_flits   [TILES];
  bit                                        head_offered    [TILES];
  longint unsigned                           head_offer_cycle[TILES];

  always @(posedge clk) begin
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (!rst_n) begin
        offered_flits[tile] = 0;
        head_offered[tile]  = 1'b0;
      end else if (env != null) begin
        if (dut.u_req_mesh.inj_tvalid_i[tile] && offered_flits[tile] == 0 && !head_offered[tile])
        begin
          head_offered[tile]     = 1'b1;
          head_offer_cycle[tile] = cycle;
        end
        if (dut.u_req_mesh.inj_tvalid_i[tile] && dut.u_req_mesh.inj_tready_o[tile]) begin
          if (offered_flits[tile] < HEADER_FLITS) begin
            offered_header[tile][offered_flits[tile]*FLIT_W+:FLIT_W] =
                dut.u_req_mesh.inj_tdata_i[tile];
          end
          offered_flits[tile]++;
          if (offered_flits[tile] == HEADER_FLITS) begin
            env.request_sent(tile, head_offer_cycle[tile],
                             head_t'(offered_header[tile][HEAD_W-1:0]),
                             req_attr_t'(offered_header[tile][HEAD_W+:$bits(req_attr_t)]));
          end else if (dut.u_req_mesh.inj_tlast_i[tile] && offered_flits[tile] < HEADER_FLITS) begin
            fail($sformatf(
                 "tile %0d: request packet of %0d flits, shorter than its %0d header flits",
                 tile,
                 offered_flits[tile],
                 HEADER_FLITS
                 ));
          end
          if (dut.u_req_mesh.inj_tlast_i[tile]) begin
            offered_flits[tile] = 0;
            head_offered[tile]  = 1'b0;
          end
        end
      end
    end
  end

  // APB addresses of the three window kinds
  function automatic logic [AXI_APB_ADDR_W-1:0] mesh_global(bit response, logic [11:0] offset);
    return {1'b0, response, 2'b00, 6'b0, offset};
  endfunction

  function automatic logic [AXI_APB_ADDR_W-1:0] mesh_router(bit response, int unsigned tile,
                                                            logic [9:0] offset);
    return {1'b0, response, 2'b01, 4'(tile / COLS), 4'(tile % COLS), offset};
  endfunction

  function automatic logic [AXI_APB_ADDR_W-1:0] ni_reg(int unsigned tile, logic [9:0] offset);
    return {AXI_SEL_NI, 2'b00, 4'(tile / COLS), 4'(tile % COLS), offset};
  endfunction

  // Access the APB port and check the response; a wait count of -1 takes any
  task automatic apb_access(input bit write, input logic [AXI_APB_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata,
                            input bit expect_error = 0, input int expect_waits = -1);
    logic        error;
    int unsigned waits;
    u_apb.access(write, addr, wdata, 4'hF, rdata, error, waits);
    if (error != expect_error) begin
      fail($sformatf(
           "APB %s of 0x%06h: pslverr %0b, expected %0b",
           write ? "write" : "read",
           addr,
           error,
           expect_error
           ));
    end
    if (expect_waits >= 0 && waits != expect_waits) begin
      fail($sformatf(
           "APB %s of 0x%06h took %0d wait states, expected %0d",
           write ? "write" : "read",
           addr,
           waits,
           expect_waits
           ));
    end
  endtask

  task automatic ni_read(input int unsigned tile, input logic [9:0] offset,
                         output logic [31:0] rdata);
    apb_access(1'b0, ni_reg(tile, offset), '0, rdata, 0, 1);
  endtask

  task automatic ni_write(input int unsigned tile, input logic [9:0] offset,
                          input logic [31:0] wdata);
    logic [31:0] unused;
    apb_access(1'b1, ni_reg(tile, offset), wdata, unused, 0, 1);
  endtask

  task automatic ni_expect(input int unsigned tile, input logic [9:0] offset,
                           input logic [31:0] value, input logic [31:0] mask, input string what);
    logic [31:0] rdata;
    ni_read(tile, offset, rdata);
    if ((rdata & mask) !== (value & mask)) begin
      fail($sformatf(
           "tile %0d %s reads 0x%08h, expected 0x%08h under mask 0x%08h",
           tile,
           what,
           rdata,
           value,
           mask
           ));
    end
  endtask

  // Reset the block and every tile model together
  task automatic start_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    env.forget();
    repeat (cycles) @(posedge clk);
  endtask

  // Release just after a rising edge, so that the tile models can drive the first cycle
  task automatic release_reset();
    @(posedge clk);
    #1;
    rst_n           = 1'b1;
    release_cycle   = cycle + 1;
    first_handshake = 0;
    epochs          = 0;
  endtask

  // Poll both epoch registers until the run phase
  task automatic wait_boot();
    logic        [31:0] epoch     [2];
    int unsigned        reads = 0;
    forever begin
      for (int unsigned mesh = 0; mesh < 2; mesh++) begin
        apb_access(1'b0, mesh_global(mesh, REG_EPOCH), '0, epoch[mesh], 0, (reads == 0) ? -1 : 0);
        if (reads == 0 && mesh == 0 && epoch[mesh][3:0] != PHASE_BOOT_VALUE) begin
          fail($sformatf("first access after reset reads phase %0d, expected boot", epoch[mesh][3:0]
               ));
        end
      end
      reads++;
      if (epoch[0][3:0] == PHASE_RUN_VALUE && epoch[1][3:0] == PHASE_RUN_VALUE) break;
      last_boot_read = cycle;
      if (cycle - release_cycle > BOOT_LIMIT) begin
        fail($sformatf(
             "boot not done %0d cycles after reset: phases %0d and %0d",
             BOOT_LIMIT,
             epoch[0][3:0],
             epoch[1][3:0]
             ));
        break;
      end
    end
    $display("cycle %0d: boot done %0d cycles after reset, %0d epoch reads", cycle,
             cycle - release_cycle, reads);
    if (first_handshake != 0 && first_handshake <= last_boot_read) begin
      fail($sformatf(
           "AXI transfer taken in cycle %0d, a mesh read boot in cycle %0d",
           first_handshake,
           last_boot_read
           ));
    end

    // The resume command reaches the far corner within D + 2 cycles of the run phase
    repeat (TREE_DEPTH + 4) @(posedge clk);
    if ((retire_ack & ack_expected) != ack_expected) begin
      fail($sformatf("retire_ack 0x%0h after boot, expected 0x%0h", retire_ack, ack_expected));
    end
  endtask

  // Disabled sets of the reference model, by fault set
  localparam int unsigned SET_DIGITS = (TILES + 3) / 4;
  localparam int unsigned SET_W = 4 * (2 * SET_DIGITS + 1);
  localparam int unsigned SET_CAPACITY = (TILES + 2) * (TILES + 1) + 64;
  localparam logic [3:0] SET_CUT = 4'h1;

  logic [SET_W-1:0] set_words     [SET_CAPACITY];
  logic [     31:0] set_summary   [           3];
  logic [TILES-1:0] model_disabled[logic          [TILES-1:0]];
  logic [      3:0] model_flags   [logic          [TILES-1:0]];

  // Load the model's sets, and fail without them
  task automatic load_sets();
    string folder;
    if (!$value$plusargs("SETS=%s", folder)) begin
      fail("no disabled-set tables of the reference model (+SETS)");
      return;
    end
    foreach (set_summary[index]) set_summary[index] = '1;
    $readmemh({folder, "/summary.hex"}, set_summary);
    if (set_summary[0] != COLS || set_summary[1] != ROWS || set_summary[2] == 0
        || set_summary[2] > SET_CAPACITY) begin
      fail($sformatf(
           "%s/summary.hex reads %0d x %0d with %0d sets, expected %0d x %0d and 1 to %0d sets",
           folder,
           set_summary[0],
           set_summary[1],
           set_summary[2],
           COLS,
           ROWS,
           SET_CAPACITY
           ));
      return;
    end
    foreach (set_words[index]) set_words[index] = 'x;
    $readmemh({folder, "/sets.hex"}, set_words, 0, set_summary[2] - 1);
    for (int unsigned index = 0; index < set_summary[2]; index++) begin
      logic [TILES-1:0] faults = set_words[index][4*SET_DIGITS+:TILES];
      if ($isunknown(set_words[index])) begin
        fail($sformatf("%s/sets.hex has no entry %0d", folder, index));
        return;
      end
      model_disabled[faults] = set_words[index][TILES-1:0];
      model_flags[faults]    = set_words[index][8*SET_DIGITS+:4];
    end
    $display("%0d disabled sets of the reference model from %s", set_summary[2], folder);
  endtask

  // Cross-check: two faulty neighbours, or one beside and one two hops across
  function automatic bit faulty_at(logic [TILES-1:0] faulty, int x, int y);
    if (x < 0 || y < 0 || x >= int'(COLS) || y >= int'(ROWS)) return 1'b0;
    return faulty[y*COLS+x];
  endfunction

  function automatic logic [TILES-1:0] two_rules(logic [TILES-1:0] faulty);
    bit changed;
    do begin
      changed = 1'b0;
      for (int tile = 0; tile < int'(TILES); tile++) begin
        int x = tile % COLS;
        int y = tile / COLS;
        int count;
        bit across;
        if (faulty[tile]) continue;
        count = faulty_at(faulty, x - 1, y) + faulty_at(faulty, x + 1, y) +
            faulty_at(faulty, x, y - 1) + faulty_at(faulty, x, y + 1);
        across = ((faulty_at(faulty, x - 1, y) || faulty_at(faulty, x + 1, y)) &&
                  (faulty_at(faulty, x, y - 2) || faulty_at(faulty, x, y + 2))) ||
            ((faulty_at(faulty, x, y - 1) || faulty_at(faulty, x, y + 1)) &&
             (faulty_at(faulty, x - 2, y) || faulty_at(faulty, x + 2, y)));
        if (count >= 2 || across) begin
          faulty[tile] = 1'b1;
          changed      = 1'b1;
        end
      end
    end while (changed);
    return faulty;
  endfunction

  // Disabled set that the model forms from a fault set, a retirement being the previous set plus it
  function automatic logic [TILES-1:0] formation(logic [TILES-1:0] faulty);
    logic [TILES-1:0] rules = two_rules(faulty);
    logic [TILES-1:0] found;
    if (!model_disabled.exists(faulty)) begin
      fail($sformatf("the reference model's tables hold no formation of faults 0x%0h", faulty));
      return rules;
    end
    found = model_disabled[faulty];

    // The partition and join rules only add tiles, so where neither acts the sets are equal
    if ((rules & ~found) != '0 || (model_flags[faulty] == '0 && rules != found)) begin
      fail($sformatf(
           "faults 0x%0h: the model disables 0x%0h (flags %0h), the two formation rules 0x%0h",
           faulty,
           found,
           model_flags[faulty],
           rules
           ));
    end
    return found;
  endfunction

  function automatic logic [3:0] formation_flags(logic [TILES-1:0] faulty);
    return model_flags.exists(faulty) ? model_flags[faulty] : 4'h0;
  endfunction

  // Compare the disabled state of every tile in both meshes, by tile_status_o and by APB
  task automatic check_disabled(string when);
    logic        [31:0] status;
    int unsigned        mismatches = 0;
    for (int unsigned mesh = 0; mesh < 2; mesh++) begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        tile_status_t tile_status = mesh ? dut.u_rsp_mesh.tile_status_o[tile]
                                         : dut.u_req_mesh.tile_status_o[tile];
        if (tile_status.disabled !== disabled[tile]) begin
          fail($sformatf(
               "%s: %s mesh tile_status_o[%0d].disabled %0b, expected %0b",
               when,
               mesh ? "response" : "request",
               tile,
               tile_status.disabled,
               disabled[tile]
               ));
          mismatches++;
        end
        apb_access(1'b0, mesh_router(mesh, tile, REG_STATUS), '0, status);
        if (status[0] == disabled[tile]) begin
          fail($sformatf(
               "%s: %s mesh router %0d ENABLED %0b, expected %0b",
               when,
               mesh ? "response" : "request",
               tile,
               status[0],
               !disabled[tile]
               ));
          mismatches++;
        end
      end
    end
    $display("cycle %0d: %s: disabled tiles 0x%0h in both meshes, %0d mismatches", cycle, when,
             disabled, mismatches);
  endtask

  // Set the expected answers of disabled and enabled tiles
  task automatic expect_disabled();
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      env.expect_destination(tile, disabled[tile] ? MASK_DECERR : MASK_NONE);
      env.expect_source(tile, disabled[tile] ? MASK_DECERR : MASK_NONE);
    end
  endtask

  // Reset with the given fuses and requests, boot and check the formed regions
  task automatic boot(int unsigned reset_cycles = 8);
    start_reset(reset_cycles);
    ack_expected = retire_req;
    disabled     = formation(harvest | retire_req);
    $display("faults 0x%0h at boot, the model disables 0x%0h (flags %0h)", harvest | retire_req,
             disabled, formation_flags(harvest | retire_req));
    expect_disabled();
    release_reset();
    wait_boot();
    check_disabled("boot");
  endtask

  // Timeouts of every interface, in cycles per tick and ticks
  task automatic program_timeouts(int unsigned prescale, int unsigned init_ticks,
                                  int unsigned target_ticks);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      ni_write(tile, NI_REG_PRESCALE, prescale);
      ni_write(tile, NI_REG_INIT_TIMEOUT, init_ticks);
      ni_write(tile, NI_REG_TGT_TIMEOUT, target_ticks);
    end
    $display("cycle %0d: timeouts %0d and %0d ticks of %0d cycles", cycle, init_ticks,
             target_ticks, prescale + 1);
  endtask

  // Random backpressure and answer delays on every tile
  task automatic random_knobs(bit gentle = 0);
    int unsigned ready_choice[4] = '{100, 100, 70, 35};
    int unsigned delay_choice[4] = '{0, 4, 12, 40};
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      env.master_knobs[tile] = '{
          bready_pct: gentle ? 100 : ready_choice[$urandom_range(3)],
          rready_pct: gentle ? 100 : ready_choice[$urandom_range(3)],
          w_gap_pct: gentle ? 0 : $urandom_range(2) * 15,
          w_early: $urandom_range(1)
      };
      env.slave_knobs[tile] = env.default_slave();
      if (!gentle) begin
        env.slave_knobs[tile].awready_pct = ready_choice[$urandom_range(3)];
        env.slave_knobs[tile].wready_pct  = ready_choice[$urandom_range(3)];
        env.slave_knobs[tile].arready_pct = ready_choice[$urandom_range(3)];
        env.slave_knobs[tile].delay_max   = delay_choice[$urandom_range(3)];
        env.slave_knobs[tile].interleave  = $urandom_range(1);
        env.slave_knobs[tile].aw_waits_w  = ($urandom_range(3) == 0);
      end
    end
  endtask

  function automatic int unsigned pick_tile(logic [TILES-1:0] tiles);
    int unsigned choice[$];
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (tiles[tile]) choice.push_back(tile);
    end
    return choice[$urandom_range(choice.size()-1)];
  endfunction

  // Queue random requests of each source toward the targets, paced by the traffic's gaps
  task automatic queue_random(int unsigned per_master, traffic_t traffic,
                              logic [TILES-1:0] sources = '1, logic [TILES-1:0] targets = '1);
    for (int unsigned source = 0; source < TILES; source++) begin
      longint unsigned at = cycle;
      if (!sources[source]) continue;
      for (int unsigned count = 0; count < per_master; count++) begin
        int unsigned target = pick_tile(targets);
        at += $urandom_range(traffic.gap_max);
        if ($urandom_range(99) < traffic.exclusive_pct) begin
          axi_txn read;
          axi_txn write;
          env.exclusive_pair(source, target, $urandom_range(traffic.id_count - 1), $urandom_range(
                             traffic.pages - 1), read, write);
          read.not_before  = at;
          write.not_before = at;
          env.issue(read);
          env.issue(write);
        end else begin
          axi_txn txn = env.random_txn(
              source, target, $urandom_range(99) < traffic.write_pct, traffic
          );
          txn.not_before = at;
          env.issue(txn);
        end
      end
    end
  endtask

  // One request with full control of its fields
  function automatic axi_txn make_txn(int unsigned source, bit write, int unsigned id, addr_t addr,
                                      int unsigned len, int unsigned size = MAX_SIZE,
                                      axi_burst_e burst = BURST_INCR, logic [3:0] cache = 4'b0011);
    axi_txn txn = new();
    txn.write  = write;
    txn.source = source;
    txn.id     = id;
    txn.addr   = addr;
    txn.len    = len;
    txn.size   = size;
    txn.burst  = burst;
    txn.cache  = cache;
    txn.prot   = 3'($urandom);
    txn.qos    = 4'($urandom);
    txn.region = 4'($urandom);
    if (write) env.fill_write(txn, 0);
    return txn;
  endfunction

  // Address in a master's own slice of a tile
  function automatic addr_t slice_addr(int unsigned owner, int unsigned target,
                                       int unsigned offset);
    return env.tile_base(target) + owner * SLICE_BYTES + offset;
  endfunction

  function automatic axi_txn send(int unsigned source, bit write, int unsigned id, addr_t addr,
                                  int unsigned len, resp_mask_t expect_mask = MASK_NONE);
    axi_txn txn = make_txn(source, write, id, addr, len);
    txn.expect_mask = expect_mask;
    txn.not_before  = cycle;
    env.issue(txn);
    return txn;
  endfunction

  // Wait until every queued request is answered; the stall watchdog ends a hang
  task automatic wait_quiet(string phase);
    longint unsigned start = cycle;
    while (env.waiting() != 0) @(posedge clk);
    $display("cycle %0d: %s answered in %0d cycles", cycle, phase, cycle - start);
  endtask

  task automatic wait_answer(axi_txn txn);
    while (!txn.answered) @(posedge clk);
  endtask

  // Retire a tile at run time and expect the formation's further tiles with it
  task automatic retire(input int unsigned tile, output longint unsigned cycles,
                        input resp_mask_t during = MASK_OKAY | MASK_DECERR);
    logic            [TILES-1:0] next = formation(disabled | (TILES'(1) << tile));
    logic            [TILES-1:0] joined = next & ~disabled;
    longint unsigned             start;
    logic            [     31:0] epoch;
    for (int unsigned other = 0; other < TILES; other++) begin
      if (joined[other]) begin
        env.expect_destination(other, during);
        env.expect_source(other, during);
      end
    end
    @(negedge clk);
    retire_req[tile]   = 1'b1;
    ack_expected[tile] = 1'b1;
    start              = cycle;
    $display("cycle %0d: tile %0d requests retirement, tiles 0x%0h expected disabled", cycle, tile,
             joined);
    while (retire_ack[tile] !== 1'b1 && cycle - start < RETIRE_LIMIT) @(posedge clk);
    cycles = cycle - start;
    if (retire_ack[tile] !== 1'b1) begin
      fail($sformatf(
           "tile %0d not acknowledged %0d cycles after its retirement request", tile, RETIRE_LIMIT
           ));
      return;
    end
    epochs++;
    disabled = next;
    for (int unsigned other = 0; other < TILES; other++) begin
      if (joined[other]) begin
        env.expect_destination(other, MASK_DECERR);
        env.expect_source(other, MASK_DECERR);
      end
    end
    $display("cycle %0d: tile %0d retired after %0d cycles", cycle, tile, cycles);
    for (int unsigned mesh = 0; mesh < 2; mesh++) begin
      apb_access(1'b0, mesh_global(mesh, REG_EPOCH), '0, epoch, 0, 0);
      if (epoch[31:16] != epochs) begin
        fail($sformatf(
             "%s mesh EPOCH reads 0x%08h after %0d retirements",
             mesh ? "response" : "request",
             epoch,
             epochs
             ));
      end
    end
    check_disabled($sformatf("retirement of tile %0d", tile));
  endtask

  // End of a test: every request answered, counters and idle state as expected
  task automatic final_checks();
    logic [31:0] value;
    if (env.waiting() != 0) begin
      fail($sformatf("%0d requests not answered at the end", env.waiting()));
      env.report_waiting();
    end
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (check_counters) begin
        ni_expect(tile, NI_REG_REQUESTS, env.accepted_count[tile], '1, "REQUESTS");
        ni_expect(tile, NI_REG_RESPONSES, env.answered_count[tile], '1, "RESPONSES");
      end
      if (check_no_timeouts) begin
        ni_expect(tile, NI_REG_INIT_TIMEOUTS, 0, '1, "INIT_TIMEOUTS");
        ni_expect(tile, NI_REG_TGT_TIMEOUTS, 0, '1, "TGT_TIMEOUTS");
      end
      if (check_idle) ni_expect(tile, NI_REG_STATE, 3, 3, "STATE");
    end
    if (check_no_timeouts && (env.response_count[0][RESP_SLVERR] != 0
                              || env.response_count[1][RESP_SLVERR] != 0)) begin
      fail("SLVERR answers in a test without timeouts");
    end
  endtask

  // Report a figure and hold it against its target
  task automatic figure(string name, real value, real target, bit at_least, string unit);
    $display("FIGURE %s %0.3f", name, value);
    if (at_least ? value < target : value > target) begin
      fail($sformatf(
           "%s %0.3f %s misses its target of %s %0.3f",
           name,
           value,
           unit,
           at_least ? "at least" : "at most",
           target
           ));
    end
  endtask

  // Tiles named in a plusarg as a comma-separated list of indices
  function automatic logic [TILES-1:0] tiles_of(string text);
    logic [TILES-1:0] tiles = '0;
    int               value = -1;
    for (int index = 0; index <= text.len(); index++) begin
      if (index < text.len() && text[index] >= "0" && text[index] <= "9") begin
        value = ((value < 0) ? 0 : value * 10) + (text[index] - "0");
      end else if (value >= 0) begin
        if (value < int'(TILES)) tiles[value] = 1'b1;
        else fail($sformatf("tile %0d of '%s' outside the mesh", value, text));
        value = -1;
      end
    end
    return tiles;
  endfunction

  function automatic logic [TILES-1:0] tile_plusarg(string name, logic [TILES-1:0] fallback);
    string text;
    if (!$value$plusargs({name, "=%s"}, text)) return fallback;
    return tiles_of(text);
  endfunction

  function automatic int unsigned first_tile(logic [TILES-1:0] tiles);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (tiles[tile]) return tile;
    end
    return 0;
  endfunction

  // Count the chunks each initiator sends toward the tiles of a set
  function automatic int unsigned chunks_toward(axi_txn txn, logic [TILES-1:0] refused_from,
                                                logic [TILES-1:0] refused_to);
    if (txn.target < 0) return 0;
    if (!refused_from[txn.source] && !refused_to[txn.target]) return 0;
    return env.chunk_count(txn);
  endfunction

  // Wait for a register field to take a value, or fail after a bound
  task automatic wait_register(input int unsigned tile, input logic [9:0] offset,
                               input logic [31:0] value, input logic [31:0] mask,
                               input longint unsigned bound, input string what);
    logic            [31:0] rdata;
    longint unsigned        start = cycle;
    forever begin
      ni_read(tile, offset, rdata);
      if ((rdata & mask) == (value & mask)) break;
      if (cycle - start > bound) begin
        fail($sformatf(
             "tile %0d %s reads 0x%08h after %0d cycles, expected 0x%08h",
             tile,
             what,
             rdata,
             bound,
             value
             ));
        break;
      end
      repeat (20) @(posedge clk);
    end
    $display("cycle %0d: tile %0d %s reads 0x%08h", cycle, tile, what, rdata);
  endtask

  // A valid entry of the dead list names the destination
  task automatic check_dead_listed(int unsigned tile, int unsigned destination);
    logic [31:0] valid;
    logic [31:0] entries;
    bit          found = 1'b0;
    ni_read(tile, NI_REG_DEAD_CLEAR, valid);
    ni_read(tile, NI_REG_DEAD, entries);
    for (int unsigned entry = 0; entry < DEAD_ENTRIES; entry++) begin
      if (valid[entry] && entries[8*entry+:8] == env.coord_of(destination)) found = 1'b1;
    end
    if (!found) begin
      fail($sformatf(
           "tile %0d dead list (valid 0x%0h, entries 0x%08h) lacks tile %0d",
           tile,
           valid[3:0],
           entries,
           destination
           ));
    end
  endtask

  // Mixed traffic between every pair of tiles, disabled ones included
  task automatic test_random(int unsigned per_master);
    traffic_t traffic = TRAFFIC_MIXED;
    harvest = tile_plusarg("HARVEST", '0);
    boot();
    program_timeouts(0, 16'hFFFF, 16'hFFFF);
    random_knobs();
    $display("%0d requests from every master, harvested tiles 0x%0h", per_master, harvest);
    queue_random(per_master, traffic);
    wait_quiet("random traffic");
    check_no_timeouts = 1'b1;
  endtask

  function automatic axi_txn exclusive_copy(axi_txn original, int unsigned id);
    axi_txn txn = make_txn(
        original.source, original.write, id, original.addr, original.len, original.size
    );
    txn.lock = 1'b1;
    return txn;
  endfunction

  task automatic read_back(axi_txn like);
    axi_txn txn = make_txn(like.source, 1'b0, 9, like.addr, like.len, like.size);
    txn.not_before = cycle;
    env.issue(txn);
    wait_answer(txn);
  endtask

  // Exclusive pairs that pass, and the cases where the write must fail
  task automatic test_exclusive();
    int unsigned a = 0;
    int unsigned b = TILES - 1;
    int unsigned target = TILES / 2;
    axi_txn      read;
    axi_txn      write;
    axi_txn      other_read;
    axi_txn      other_write;
    axi_txn      txn;
    boot();
    random_knobs(1);

    $display("exclusive pairs with nothing in between: EXOKAY");
    for (int unsigned round = 0; round < 16; round++) begin
      env.exclusive_pair(a, target, 1, round % 4, read, write);
      read.expect_mask  = MASK_EXOKAY;
      write.expect_mask = MASK_EXOKAY;
      env.issue(read);
      env.issue(write);
      wait_answer(write);
      read_back(write);
    end

    $display("another master writes the bytes between read and write: OKAY, nothing written");
    env.exclusive_pair(a, target, 1, 4, read, write);
    read.expect_mask  = MASK_EXOKAY;
    write.expect_mask = MASK_OKAY;
    write.after       = null;
    env.issue(read);
    wait_answer(read);
    txn             = make_txn(b, 1'b1, 3, read.addr, read.len, read.size);
    txn.expect_mask = MASK_OKAY;
    env.issue(txn);
    wait_answer(txn);
    env.issue(write);
    wait_answer(write);
    read_back(write);

    $display("exclusive write without a reservation: OKAY");
    env.exclusive_pair(a, target, 4, 5, read, write);
    write.after       = null;
    write.expect_mask = MASK_OKAY;
    env.issue(write);
    wait_answer(write);
    read_back(write);

    $display("two IDs of one master on the same bytes: the first write wins");
    env.exclusive_pair(a, target, 5, 6, read, write);
    other_read              = exclusive_copy(read, 6);
    other_write             = exclusive_copy(write, 6);
    read.expect_mask        = MASK_EXOKAY;
    other_read.expect_mask  = MASK_EXOKAY;
    other_write.expect_mask = MASK_EXOKAY;
    write.expect_mask       = MASK_OKAY;
    write.after             = null;
    env.issue(read);
    env.issue(other_read);
    wait_answer(read);
    wait_answer(other_read);
    env.issue(other_write);
    wait_answer(other_write);
    env.issue(write);
    wait_answer(write);
    read_back(write);

    $display("one ID from two masters: the slave tells the sources apart");
    env.exclusive_pair(a, target, 7, 7, read, write);
    env.exclusive_pair(b, target, 7, 7, other_read, other_write);
    read.expect_mask        = MASK_EXOKAY;
    write.expect_mask       = MASK_EXOKAY;
    other_read.expect_mask  = MASK_EXOKAY;
    other_write.expect_mask = MASK_EXOKAY;
    write.after             = null;
    other_write.after       = null;
    env.issue(read);
    wait_answer(read);
    env.issue(other_read);
    wait_answer(other_read);
    env.issue(write);
    wait_answer(write);
    env.issue(other_write);
    wait_answer(other_write);
    read_back(write);
    read_back(other_write);

    $display("exclusive accesses under random traffic");
    random_knobs();
    for (int unsigned source = 0; source < TILES; source++) begin
      for (int unsigned round = 0; round < 4; round++) begin
        env.exclusive_pair(source, pick_tile('1), 8 + round, 8 + round, read, write);
        read.not_before = cycle + $urandom_range(200);
        env.issue(read);
        env.issue(write);
      end
    end
    queue_random(20, TRAFFIC_MIXED);
    wait_quiet("exclusive accesses");
  endtask

  // Few IDs, one page per master and two targets, so that same-ID requests meet
  task automatic test_same_id(int unsigned per_master);
    traffic_t                traffic = TRAFFIC_MIXED;
    logic        [TILES-1:0] targets = '0;
    int unsigned             beats_per_page = PAGE_BYTES / DATA_BYTES;
    traffic.id_count       = 2;
    traffic.pages          = 1;
    traffic.modifiable_pct = 50;
    traffic.long_pct       = 15;
    traffic.write_pct      = 60;
    traffic.exclusive_pct  = 0;
    traffic.undecoded_pct  = 0;
    traffic.gap_max        = 6;
    targets[1]             = 1'b1;
    targets[TILES-2]       = 1'b1;
    boot();
    random_knobs();
    queue_random(per_master, traffic, '1, targets);
    wait_quiet("same-ID traffic");
    if (env.hazards < per_master) begin
      fail($sformatf("only %0d requests met an older one of their ID", env.hazards));
    end

    $display("reading every page back");
    for (int unsigned source = 0; source < TILES; source++) begin
      for (int unsigned target = 0; target < TILES; target++) begin
        if (!targets[target]) continue;
        for (int unsigned beat = 0; beat < beats_per_page; beat += 256) begin
          axi_txn txn = make_txn(
              source,
              1'b0,
              $urandom_range(
                  3
              ),
              slice_addr(
                  source, target, beat * DATA_BYTES
              ),
              ((beats_per_page - beat > 256) ? 256 : beats_per_page - beat) - 1
          );
          txn.not_before = cycle;
          env.issue(txn);
        end
      end
    end
    wait_quiet("read-back");
  endtask

  // A harvested destination and a harvested tile's own master are refused
  task automatic test_refusals();
    int unsigned             harvested;
    int unsigned             refusals  [TILES];
    logic        [TILES-1:0] enabled;
    logic        [     31:0] count;
    harvest   = tile_plusarg("HARVEST", TILES'(1) << (COLS + 1));
    harvested = first_tile(harvest);
    boot();
    random_knobs(1);
    enabled = ~disabled;
    foreach (refusals[tile]) refusals[tile] = 0;
    for (int unsigned source = 0; source < TILES; source++) begin
      for (int unsigned round = 0; round < 6; round++) begin
        int unsigned target = disabled[source] ? pick_tile('1) : pick_tile(disabled);
        axi_txn      txn = env.random_txn(source, target, round % 2, TRAFFIC_MIXED);
        txn.not_before = cycle + round * 10;
        env.issue(txn);
        refusals[source] += chunks_toward(txn, disabled, disabled);
      end
    end
    queue_random(20, TRAFFIC_MIXED, enabled, enabled);
    wait_quiet("requests to and from disabled tiles");
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      ni_expect(tile, NI_REG_REFUSALS, refusals[tile], '1, "REFUSALS");
    end
    $display("refusal echoes counted at every initiator, harvested tile %0d", harvested);
  endtask

  // A slave that never answers: initiator timeout, dead list, clear, retirement and release
  task automatic test_init_timeout();
    int unsigned            a = 0;
    int unsigned            silent = TILES - 1;
    int unsigned            prescale = 3;
    int unsigned            init_ticks = 100;
    longint unsigned        init_cycles = init_ticks * (prescale + 1);
    longint unsigned        retire_cycles;
    longint unsigned        taken;
    axi_txn                 first                                     [$];
    axi_txn                 batch                                     [$];
    axi_txn                 txn;
    logic            [31:0] late;
    logic            [31:0] refused;
    int unsigned            in_use;
    boot();
    random_knobs(1);
    program_timeouts(prescale, init_ticks, 500);
    ni_write(a, NI_REG_IRQ_ENABLE, 32'h1F);
    env.timeouts_possible               = 1'b1;
    env.slave_knobs[silent].never_read  = 1'b1;
    env.slave_knobs[silent].never_write = 1'b1;

    $display("a read and a write that the slave of tile %0d never answers", silent);
    first.push_back(send(a, 1'b0, 1, slice_addr(a, silent, 0), 15, MASK_SLVERR));
    first.push_back(send(a, 1'b1, 2, slice_addr(a, silent, 4096), 3, MASK_SLVERR));
    foreach (first[index]) begin
      wait_answer(first[index]);
      taken = first[index].answer_cycle - first[index].accept_cycle;
      if (taken < init_cycles || taken > init_cycles + prescale + 1 + 4 + 24) begin
        fail($sformatf(
             "%s timed out after %0d cycles, expected %0d to %0d",
             first[index].describe(),
             taken,
             init_cycles,
             init_cycles + prescale + 1 + 4 + 24
             ));
      end
    end
    ni_expect(a, NI_REG_DEAD, env.coord_of(silent), 32'hFF, "DEAD entry 0");
    ni_expect(a, NI_REG_DEAD_CLEAR, 32'h1, 32'h1F, "DEAD_CLEAR");
    ni_expect(a, NI_REG_INIT_TIMEOUTS, 2, '1, "INIT_TIMEOUTS");
    ni_expect(a, NI_REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS");
    if (!irq[a]) fail("irq_o low with an enabled initiator timeout");

    $display("requests to the dead-listed tile are answered SLVERR at once");
    env.expect_pair(a, silent, MASK_SLVERR);
    taken = env.slave_requests[silent];
    for (int unsigned round = 0; round < 6; round++) begin
      batch.push_back(
          send(a, round % 2, 3, slice_addr(a, silent, 8192 + 64 * round), $urandom_range(15)));
    end
    wait_quiet("requests to a dead-listed tile");
    foreach (batch[index]) begin
      if (batch[index].answer_cycle - batch[index].accept_cycle >= init_cycles) begin
        fail($sformatf(
             "%s waited %0d cycles for a local answer",
             batch[index].describe(),
             batch[index].answer_cycle - batch[index].accept_cycle
             ));
      end
    end
    if (env.slave_requests[silent] != taken) fail("a request to a dead-listed tile reached it");

    $display("DEAD_CLEAR: the next request travels and times out again");
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1);
    ni_expect(a, NI_REG_DEAD_CLEAR, 32'h0, 32'h1F, "DEAD_CLEAR after clearing");
    env.expect_pair(a, silent, MASK_NONE);
    txn = send(a, 1'b0, 4, slice_addr(a, silent, 12288), 0, MASK_SLVERR);
    wait_answer(txn);
    if (txn.answer_cycle - txn.accept_cycle < init_cycles) begin
      fail("request after DEAD_CLEAR answered before the initiator timeout");
    end
    env.expect_pair(a, silent, MASK_SLVERR);
    check_dead_listed(a, silent);
    ni_write(a, NI_REG_IRQ_STATUS, 32'h1);
    ni_expect(a, NI_REG_IRQ_STATUS, 32'h0, 32'h1, "IRQ_STATUS after clearing");
    @(posedge clk);
    if (irq[a]) fail("irq_o high after IRQ_STATUS was cleared");

    $display("retire the silent tile, then RELEASE its owed completions");
    retire(silent, retire_cycles, MASK_OKAY | MASK_SLVERR | MASK_DECERR);
    ni_write(a, NI_REG_RELEASE, env.coord_of(silent));
    repeat (200) @(posedge clk);
    ni_read(a, NI_REG_LATE_DROPS, late);
    ni_read(silent, NI_REG_REFUSALS, refused);
    if (late + refused != 3) begin
      fail($sformatf(
           "%0d late completions dropped and %0d target answers refused, expected 3", late, refused
           ));
    end

    $display("every slot of tile %0d takes a request again", a);
    batch.delete();
    for (int unsigned slot = 0; slot < NI_SLOTS; slot++) begin
      int unsigned other = 1 + slot % (TILES - 2);
      env.slave_knobs[other].delay_min = 150;
      env.slave_knobs[other].delay_max = 150;
      batch.push_back(send(a, 1'b0, slot % 4, slice_addr(a, other, 64 * slot), 0));
    end
    repeat (100) @(posedge clk);
    in_use = 0;
    foreach (batch[index]) in_use += batch[index].accepted && !batch[index].answered;
    if (in_use != NI_SLOTS) begin
      fail($sformatf("%0d of %0d slots in use after RELEASE", in_use, NI_SLOTS));
    end
    wait_quiet("one request per slot");

    $display("after DEAD_CLEAR the retired tile refuses");
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
    env.expect_pair(a, silent, MASK_NONE);
    void'(send(a, 1'b0, 5, slice_addr(a, silent, 0), 3));
    void'(send(a, 1'b1, 5, slice_addr(a, silent, 0), 3));
    wait_quiet("requests to the retired tile");
  endtask

  // The slave answers after the target timeout: SLVERR, then the late answer is dropped
  task automatic test_tgt_timeout();
    int unsigned a = 0;
    int unsigned slow = COLS + 1;
    axi_txn      read;
    axi_txn      write;
    axi_txn      partial;
    boot();
    random_knobs(1);
    program_timeouts(3, 1000, 50);
    ni_write(slow, NI_REG_IRQ_ENABLE, 32'h1F);
    env.timeouts_possible           = 1'b1;
    env.slave_knobs[slow].delay_min = 1000;
    env.slave_knobs[slow].delay_max = 1000;

    read                            = send(a, 1'b0, 1, slice_addr(a, slow, 0), 7, MASK_SLVERR);
    write                           = send(a, 1'b1, 2, slice_addr(a, slow, 4096), 3, MASK_SLVERR);
    wait_answer(read);
    wait_answer(write);
    if (read.answer_cycle - read.accept_cycle < 200 || read.answer_cycle - read.accept_cycle > 1000)
    begin
      fail($sformatf(
           "target timeout answered after %0d cycles, expected 200 to 1000",
           read.answer_cycle - read.accept_cycle
           ));
    end

    $display("the slave stalls after three beats: those beats keep their data");
    env.slave_knobs[slow].delay_min = 0;
    env.slave_knobs[slow].delay_max = 0;
    env.slave_knobs[slow].stall_beat = 3;
    env.slave_knobs[slow].stall_cycles = 1000;
    partial = send(a, 1'b0, 3, slice_addr(a, slow, 8192), 7, MASK_OKAY | MASK_SLVERR);
    wait_answer(partial);
    env.slave_knobs[slow].stall_beat = -1;
    for (int unsigned beat = 0; beat < 8; beat++) begin
      if (partial.beat_resp[beat] != ((beat < 3) ? RESP_OKAY : RESP_SLVERR)) begin
        fail($sformatf(
             "beat %0d of the stalled read answered %s", beat, resp_name(partial.beat_resp[beat])));
      end
    end

    $display("late slave answers are dropped by the target");
    repeat (1400) @(posedge clk);
    ni_expect(slow, NI_REG_TGT_TIMEOUTS, 3, '1, "TGT_TIMEOUTS");
    ni_expect(slow, NI_REG_LATE_DROPS, 3, '1, "LATE_DROPS");
    ni_expect(slow, NI_REG_IRQ_STATUS, 32'h12, 32'h12, "IRQ_STATUS");
    ni_expect(slow, NI_REG_ISOLATION, 0, 32'h1, "ISOLATION");
    ni_expect(a, NI_REG_INIT_TIMEOUTS, 0, '1, "INIT_TIMEOUTS");
    ni_expect(a, NI_REG_LATE_DROPS, 0, '1, "LATE_DROPS");
    if (!irq[slow]) fail("irq_o low with an enabled target timeout");

    $display("the same IDs again get their own answers");
    for (int unsigned id = 1; id <= 3; id++) begin
      void'(send(a, 1'b0, id, slice_addr(a, slow, 0), 7));
      void'(send(a, 1'b1, id, slice_addr(a, slow, 12288), 7));
      void'(send(a, 1'b0, id, slice_addr(a, slow, 8192), 7));
    end
    wait_quiet("requests after the late answers");
  endtask

  // WREADY held low mid-burst isolates the target until a register write
  task automatic test_isolation_wready();
    int unsigned     a = 0;
    int unsigned     b = TILES - 1;
    int unsigned     stuck = COLS + 1;
    int unsigned     taken;
    longint unsigned drop_start;
    axi_txn          write;
    boot();
    random_knobs(1);
    program_timeouts(3, 2000, 50);
    ni_write(stuck, NI_REG_IRQ_ENABLE, 32'h1F);
    env.timeouts_possible                     = 1'b1;
    env.zero_strobe_ok[stuck]                 = 1'b1;
    env.slave_knobs[stuck].wready_drop_beat   = 2;
    env.slave_knobs[stuck].wready_drop_cycles = 3000;
    env.expect_destination(stuck, MASK_OKAY | MASK_SLVERR);
    drop_start = cycle;
    write      = send(a, 1'b1, 1, slice_addr(a, stuck, 0), 7, MASK_SLVERR);
    wait_answer(write);
    wait_register(stuck, NI_REG_ISOLATION, {28'h0, ISO_WREADY, 1'b1}, 32'hF, 2000, "ISOLATION");

    $display("requests in isolation are answered SLVERR without reaching the slave");
    env.expect_destination(stuck, MASK_SLVERR);
    taken = env.slave_requests[stuck];
    for (int unsigned round = 0; round < 6; round++) begin
      void'(send(b, round % 2, round, slice_addr(b, stuck, 256 * round), $urandom_range(15)));
    end
    wait_quiet("requests in isolation");
    if (env.slave_requests[stuck] != taken) fail("a request reached the slave in isolation");
    ni_expect(stuck, NI_REG_ISOLATED_REQS, 6, '1, "ISOLATED_REQS");
    ni_expect(stuck, NI_REG_IRQ_STATUS, 32'h6, 32'h6, "IRQ_STATUS");

    $display("the slave takes W again: the started burst ends with empty strobes");
    while (cycle < drop_start + 3400) @(posedge clk);
    // The beat on the bus when WREADY fell must stay as it was, so 5 or 6 beats are empty
    if (!(env.slave_zero_strobe_beats[stuck] inside {5, 6})) begin
      fail($sformatf(
           "%0d beats with empty strobes finished the 8-beat burst after 2 beats, expected 5 or 6",
           env.slave_zero_strobe_beats[stuck]
           ));
    end
    ni_expect(stuck, NI_REG_LATE_DROPS, 1, '1, "LATE_DROPS");
    ni_expect(stuck, NI_REG_ISOLATION, 1, 1, "ISOLATION before the write");
    ni_write(stuck, NI_REG_ISOLATION, 1);
    ni_expect(stuck, NI_REG_ISOLATION, 0, 32'hF, "ISOLATION after the write");
    env.expect_destination(stuck, MASK_NONE);
    queue_random(10, TRAFFIC_MIXED, (TILES'(1) << a) | (TILES'(1) << b), TILES'(1) << stuck);
    wait_quiet("requests after isolation");
  endtask

  // A full table whose oldest slot timed out isolates the target
  task automatic test_isolation_full();
    int unsigned stuck = COLS + 1;
    int unsigned taken;
    boot();
    random_knobs(1);
    program_timeouts(3, 4000, 25);
    env.timeouts_possible             = 1'b1;
    env.slave_knobs[stuck].never_read = 1'b1;
    env.expect_destination(stuck, MASK_SLVERR);
    for (int unsigned round = 0; round < 2 * TGT_SLOTS + 8; round++) begin
      int unsigned source = round % TILES;
      if (source == stuck) source = (source + 1) % TILES;
      void'(send(
          source, 1'b0, round / TILES, slice_addr(source, stuck, 64 * round), $urandom_range(3)
      ));
    end
    wait_quiet("reads that the slave never answers");
    wait_register(stuck, NI_REG_ISOLATION, {28'h0, ISO_FULL, 1'b1}, 32'hF, 2000, "ISOLATION");
    taken = env.slave_requests[stuck];

    $display("the slave answers all %0d reads late", taken);
    env.slave_knobs[stuck].never_read = 1'b0;
    repeat (600) @(posedge clk);
    ni_expect(stuck, NI_REG_TGT_TIMEOUTS, TGT_SLOTS, '1, "TGT_TIMEOUTS");
    ni_expect(stuck, NI_REG_LATE_DROPS, taken, '1, "LATE_DROPS");
    ni_write(stuck, NI_REG_ISOLATION, 1);
    ni_expect(stuck, NI_REG_ISOLATION, 0, 32'hF, "ISOLATION after the write");
    env.expect_destination(stuck, MASK_NONE);
    ni_write(stuck, NI_REG_TGT_TIMEOUT, 250);
    queue_random(8, TRAFFIC_MIXED, '1, TILES'(1) << stuck);
    wait_quiet("requests after isolation");
  endtask

  // Random traffic across a run-time retirement that also disables a neighbour
  task automatic test_retire_load(int unsigned per_master);
    logic            [TILES-1:0] retiring;
    logic            [TILES-1:0] joined;
    int unsigned                 tile;
    longint unsigned             cycles;
    traffic_t                    traffic = TRAFFIC_MIXED;
    harvest  = tile_plusarg("HARVEST", TILES'(1) << (COLS + 1));
    retiring = tile_plusarg("RETIRE", TILES'(1) << (3 * COLS + 1));
    tile     = first_tile(retiring);
    boot();
    joined = formation(disabled | retiring) & ~disabled;
    if (joined == retiring) fail($sformatf("retiring tile %0d disables no further tile", tile));
    program_timeouts(15, 1024, 512);
    random_knobs();
    traffic.gap_max = 12;
    queue_random(per_master, traffic);
    repeat (1500) @(posedge clk);
    retire(tile, cycles);
    queue_random(per_master / 2, traffic);
    wait_quiet("traffic across the retirement");
  endtask

  // Partition rule reached by the boot harvest and again by a retirement under traffic
  task automatic test_fault_cut(int unsigned per_master);
    logic            [TILES-1:0] retiring;
    logic            [TILES-1:0] enabled;
    logic            [TILES-1:0] joined;
    int unsigned                 tile;
    longint unsigned             cycles;
    traffic_t                    traffic = TRAFFIC_MIXED;
    harvest  = tile_plusarg("HARVEST", '0);
    retiring = tile_plusarg("RETIRE", '0);
    if ($countones(retiring) != 1) begin
      fail($sformatf("fault_cut needs exactly one tile in +RETIRE, got 0x%0h", retiring));
      return;
    end
    tile = first_tile(retiring);

    // Check that the pattern reaches the partition rule twice
    boot();
    if (!(formation_flags(harvest) & SET_CUT)) begin
      fail($sformatf("harvest 0x%0h reaches no partition rule at boot", harvest));
    end
    joined = formation(disabled | retiring) & ~disabled;
    if (!(formation_flags(disabled | retiring) & SET_CUT)) begin
      fail($sformatf("retiring tile %0d reaches no partition rule", tile));
    end
    if (disabled[tile]) fail($sformatf("retiring tile %0d is disabled at boot", tile));
    enabled = ~disabled;
    $display("%0d enabled tiles, retiring tile %0d disables 0x%0h", $countones(enabled), tile,
             joined);

    // Run all-to-all traffic between enabled tiles across the retirement
    program_timeouts(15, 1024, 512);
    random_knobs();
    traffic.gap_max = 12;
    queue_random(per_master, traffic, enabled, enabled);
    repeat (1500) @(posedge clk);
    if (env.waiting() == 0) fail("no request waits when the retirement starts");
    retire(tile, cycles);

    // Send to and from the newly disabled tiles, and on between the rest
    enabled = ~disabled;
    queue_random(per_master / 2, traffic, enabled, enabled);
    queue_random(6, traffic, enabled, joined);
    queue_random(6, traffic, joined, '1);
    wait_quiet("traffic across the retirement and toward the disabled tiles");
  endtask

  // Reset while traffic runs, with requests and an APB access in the first cycle after it
  logic [TILES-1:0] first_cycle_offers;

  always @(posedge clk) begin
    if (rst_n && cycle == release_cycle) first_cycle_offers <= s_arvalid | s_awvalid;
  end

  task automatic test_reset_mid_traffic(int unsigned per_master);
    int unsigned a = 0;
    int unsigned b = TILES - 1;
    axi_txn      read;
    axi_txn      write;
    boot();
    random_knobs();
    queue_random(per_master, TRAFFIC_MIXED);
    repeat ($urandom_range(2500, 800)) @(posedge clk);
    $display("cycle %0d: reset with %0d requests waiting", cycle, env.waiting());
    start_reset(10);
    read  = make_txn(a, 1'b0, 1, slice_addr(a, b, 0), 3);
    write = make_txn(b, 1'b1, 2, slice_addr(b, a, 0), 3);
    env.issue(read);
    env.issue(write);
    expect_disabled();
    release_reset();
    wait_boot();
    if (!first_cycle_offers[a] || !first_cycle_offers[b]) begin
      fail($sformatf(
           "requests not offered in the first cycle after reset: 0x%0h", first_cycle_offers));
    end
    wait_quiet("requests of the first cycle");
    random_knobs();
    queue_random(per_master, TRAFFIC_MIXED);
    wait_quiet("traffic after the reset");
  endtask

  // N1: one ID toward a live tile, a dead-listed tile and an undecoded address
  task automatic test_n1_local_order();
    int unsigned a = 0;
    int unsigned live = 1;
    int unsigned dead = TILES - 1;
    axi_txn      order            [2][3];
    boot();
    random_knobs(1);
    program_timeouts(3, 50, 100);
    env.timeouts_possible             = 1'b1;
    env.slave_knobs[dead].never_read  = 1'b1;
    env.slave_knobs[dead].never_write = 1'b1;
    wait_answer(send(a, 1'b0, 7, slice_addr(a, dead, 0), 0, MASK_SLVERR));
    env.expect_pair(a, dead, MASK_SLVERR);
    ni_expect(a, NI_REG_DEAD, env.coord_of(dead), 32'hFF, "DEAD entry 0");
    ni_write(a, NI_REG_INIT_TIMEOUT, 0);
    env.slave_knobs[live].delay_min = 300;
    env.slave_knobs[live].delay_max = 300;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      order[kind][0] = send(a, kind, 2, slice_addr(a, live, 1024 * kind), 15);
      order[kind][1] = send(a, kind, 2, slice_addr(a, dead, 4096), 15);
      order[kind][2] = send(a, kind, 2, env.undecoded(slice_addr(a, live, 8192)), 15);
    end
    wait_quiet("same-ID requests to live, dead-listed and undecoded destinations");
    for (int unsigned kind = 0; kind < 2; kind++) begin
      if (!(order[kind][0].answer_cycle < order[kind][1].answer_cycle
            && order[kind][1].answer_cycle < order[kind][2].answer_cycle)) begin
        fail($sformatf(
             "%s answers out of ID order: cycles %0d, %0d, %0d",
             kind ? "write" : "read",
             order[kind][0].answer_cycle,
             order[kind][1].answer_cycle,
             order[kind][2].answer_cycle
             ));
      end
    end
    repeat (600) @(posedge clk);
  endtask

  // N2: W beats held back until the master's own read returns
  task automatic test_n2_w_after_read(int unsigned rounds);
    int unsigned exercised = 0;
    axi_txn      writes        [$];
    axi_txn      reads         [$];
    boot();
    random_knobs();
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned a = $urandom_range(TILES - 1);
      axi_txn read = make_txn(
          a,
          1'b0,
          1,
          slice_addr(
              $urandom_range(TILES - 1), $urandom_range(TILES - 1), 64 * round
          ),
          $urandom_range(
              15)
      );
      axi_txn write = make_txn(
          a,
          1'b1,
          0,
          slice_addr(
              a, $urandom_range(TILES - 1), 8192 + 64 * round
          ),
          $urandom_range(
              15)
      );
      axi_txn behind = make_txn(
          a,
          1'b1,
          2,
          slice_addr(
              a, $urandom_range(TILES - 1), 16384 + 64 * round
          ),
          $urandom_range(
              15)
      );
      write.w_after     = read;
      write.not_before  = cycle + 40 * round;
      behind.not_before = write.not_before;
      read.not_before   = write.not_before + 5;
      env.issue(write);
      env.issue(behind);
      env.issue(read);
      for (int unsigned extra = 0; extra < 3; extra++) begin
        axi_txn other = make_txn(
            a, 1'b0, 3 + extra, slice_addr(a, $urandom_range(TILES - 1), 24576 + 64 * round), 3
        );
        other.not_before = read.not_before;
        env.issue(other);
      end
      writes.push_back(write);
      reads.push_back(read);
    end
    wait_quiet("writes whose W waits for a read");
    foreach (writes[index]) exercised += writes[index].accept_cycle < reads[index].answer_cycle;
    $display("%0d of %0d writes accepted before the read that their W waited for", exercised,
             rounds);
    if (exercised < rounds / 2) fail("too few writes held W while their read was answered");
  endtask

  // N2: W paused mid-burst while a retirement runs
  task automatic test_n2_w_pause_retire();
    int unsigned     a = 0;
    int unsigned     target = TILES - 1;
    int unsigned     retiring = COLS + 2;
    longint unsigned cycles;
    axi_txn          write;
    boot();
    random_knobs(1);
    queue_random(30, TRAFFIC_MIXED, ~(TILES'(1) << a));
    write              = make_txn(a, 1'b1, 3, slice_addr(a, target, 0), 15);
    write.w_pause_beat = 5;
    write.not_before   = cycle;
    env.w_hold[a]      = 1'b1;
    env.issue(write);
    repeat (200) @(posedge clk);
    retire(retiring, cycles);
    if (write.answered) fail("write answered while its W beats were held");
    env.w_hold[a] = 1'b0;
    wait_answer(write);
    queue_random(20, TRAFFIC_MIXED);
    wait_quiet("traffic after the paused write");
  endtask

  // N3: a target whose slave misbehaves is isolated, then retired
  task automatic test_n3_retire_misbehaving(bit reads);
    int unsigned     stuck = COLS + 2;
    longint unsigned cycles;
    boot();
    random_knobs(1);
    program_timeouts(3, 1000, 25);
    env.timeouts_possible     = 1'b1;
    env.zero_strobe_ok[stuck] = 1'b1;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (tile != stuck) ni_write(tile, NI_REG_TGT_TIMEOUT, 250);
    end
    if (reads) begin
      env.slave_knobs[stuck].never_read = 1'b1;
    end else begin
      env.slave_knobs[stuck].wready_drop_beat   = 2;
      env.slave_knobs[stuck].wready_drop_cycles = 0;
    end
    env.expect_destination(stuck, MASK_OKAY | MASK_SLVERR);
    queue_random(20, TRAFFIC_MIXED, ~(TILES'(1) << stuck), ~(TILES'(1) << stuck));
    for (int unsigned round = 0; round < 2 * TGT_SLOTS + 8; round++) begin
      int unsigned source = round % TILES;
      if (source == stuck) source = (source + 1) % TILES;
      void'(send(
          source, !reads, round / TILES, slice_addr(source, stuck, 64 * round), $urandom_range(7)
      ));
    end
    wait_register(stuck, NI_REG_ISOLATION, {28'h0, reads ? ISO_FULL : ISO_WREADY, 1'b1}, 32'hF,
                  20000, "ISOLATION");
    retire(stuck, cycles, MASK_OKAY | MASK_SLVERR | MASK_DECERR);
    wait_quiet("requests around the retirement");
    if (!reads) begin
      env.slave_knobs[stuck].wready_drop_beat = -1;
      repeat (400) @(posedge clk);
      if (env.slave_zero_strobe_beats[stuck] == 0) fail("the started W burst was never finished");
    end
    queue_random(10, TRAFFIC_MIXED);
    wait_quiet("traffic after the retirement");
  endtask

  // N3: retirement under load with timeouts shorter than the epoch
  task automatic test_n3_retire_short_timeout(int unsigned per_master);
    int unsigned     prescale = 7;
    int unsigned     target_ticks = 25;
    int unsigned     init_ticks = 50;
    int unsigned     retiring = COLS + 2;
    longint unsigned cycles;
    traffic_t        traffic = TRAFFIC_MIXED;
    traffic.long_pct = 0;
    traffic.max_len  = 8;
    traffic.gap_max  = 120;
    boot();
    random_knobs(1);
    program_timeouts(prescale, init_ticks, target_ticks);
    queue_random(per_master, traffic);
    repeat (1500) @(posedge clk);
    retire(retiring, cycles);
    if (cycles <= init_ticks * (prescale + 1)) begin
      fail($sformatf(
           "the retirement took %0d cycles, not longer than the %0d-cycle timeout",
           cycles,
           init_ticks * (prescale + 1)
           ));
    end
    wait_quiet("traffic across the retirement");
    check_no_timeouts = 1'b1;
  endtask

  // N4: R beats of all open IDs interleaved at the extremes
  task automatic test_n4_extremes(int unsigned per_master);
    int unsigned target = COLS + 1;
    boot();
    random_knobs(1);
    env.slave_knobs[target].extremes  = 1'b1;
    env.slave_knobs[target].delay_min = 40;
    env.slave_knobs[target].delay_max = 60;
    for (int unsigned source = 0; source < TILES; source++) begin
      for (int unsigned round = 0; round < per_master; round++) begin
        axi_txn txn = make_txn(
            source,
            round % 5 == 4,
            $urandom_range(
                3
            ),
            slice_addr(
                source, target, 256 * round
            ),
            (round % 3 == 0) ? $urandom_range(
                15) : 15
        );
        txn.not_before = cycle + 4 * round;
        env.issue(txn);
      end
    end
    wait_quiet("reads interleaved at the extremes");
    $display("at most %0d reads open at once at the slave of tile %0d",
             env.slave_max_open_reads[target], target);
    if (env.slave_max_open_reads[target] < 3) fail("too few reads open at once at the slave");
  endtask

  // N5: late completions after two timeouts of one slot
  task automatic test_n5_late_completions();
    int unsigned a = 0;
    int unsigned slow = COLS + 1;
    int unsigned busy = TILES - 1;
    axi_txn      first;
    axi_txn      second;
    axi_txn      fresh;
    boot();
    random_knobs(1);
    program_timeouts(3, 75, 0);
    ni_write(a, NI_REG_IRQ_ENABLE, 32'h1F);
    env.timeouts_possible           = 1'b1;

    env.slave_knobs[slow].delay_min = 3000;
    env.slave_knobs[slow].delay_max = 3000;
    first                           = send(a, 1'b0, 1, slice_addr(a, slow, 0), 3, MASK_SLVERR);
    wait_answer(first);
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
    env.slave_knobs[slow].delay_min = 3800;
    env.slave_knobs[slow].delay_max = 3800;
    second                          = send(a, 1'b0, 2, slice_addr(a, slow, 64), 3, MASK_SLVERR);
    wait_answer(second);
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
    for (int unsigned tile = 0; tile < TILES; tile++) ni_write(tile, NI_REG_INIT_TIMEOUT, 0);
    ni_expect(a, NI_REG_INIT_TIMEOUTS, 2, '1, "INIT_TIMEOUTS");

    $display("fill the other slots, wait for the first late answer, then read again");
    env.slave_knobs[busy].delay_min = 4000;
    env.slave_knobs[busy].delay_max = 4000;
    for (int unsigned slot = 1; slot < NI_SLOTS; slot++) begin
      void'(send(a, 1'b0, 2 + slot, slice_addr(a, busy, 64 * slot), 1));
    end
    while (!first.chunks[0].done) @(posedge clk);
    repeat (100) @(posedge clk);
    env.slave_knobs[busy].delay_min = 800;
    env.slave_knobs[busy].delay_max = 800;
    fresh                           = send(a, 1'b0, 1, slice_addr(a, busy, 4096), 7);
    while (!fresh.accepted) @(posedge clk);
    if (second.chunks[0].done) begin
      fail("the second late answer came before the new read took its slot");
    end
    wait_quiet("the new read and the filler reads");
    ni_expect(a, NI_REG_LATE_DROPS, 2, '1, "LATE_DROPS");
    ni_expect(a, NI_REG_IRQ_STATUS, 32'h11, 32'h11, "IRQ_STATUS");
  endtask

  // N5: 256-beat narrow INCR bursts from unaligned addresses travel as 16 chunks
  task automatic test_n5_long_narrow();
    int unsigned a = 0;
    int unsigned target = TILES - 1;
    int unsigned offsets            [4] = '{4, 5, 6, 3};
    int unsigned sizes              [4] = '{2, 2, 1, 0};
    boot();
    random_knobs();
    for (int unsigned round = 0; round < 4; round++) begin
      addr_t  base = slice_addr(a, target, 4096 * round + offsets[round]);
      axi_txn write = make_txn(a, 1'b1, 1, base, 255, sizes[round]);
      axi_txn read = make_txn(a, 1'b0, 1, base, 255, sizes[round]);
      write.not_before = cycle;
      read.after       = write;
      env.issue(write);
      env.issue(read);
      wait_answer(read);
      if (write.chunks.size() != 16 || read.chunks.size() != 16) begin
        fail($sformatf("%s travels as %0d chunks", write.describe(), write.chunks.size()));
      end
    end
    wait_quiet("long narrow bursts");
  endtask

  // Rising edges of irq_o and gaps in R bursts, for the counterexample tests
  logic            [TILES-1:0] irq_before;
  longint unsigned             irq_rise   [TILES];
  axi_txn                      gap_watch;
  int unsigned                 gap_beat;
  bit                          gap_seen;

  always @(posedge clk) begin
    irq_before <= irq;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (irq[tile] && !irq_before[tile]) irq_rise[tile] = cycle;
    end
  end

  // Sample between edges, after the master model has taken the beats of the rising edge
  always @(negedge clk) begin
    if (gap_watch != null && env.read_current[gap_watch.source] == gap_watch
        && gap_watch.beat == gap_beat && !s_rvalid[gap_watch.source]) begin
      gap_seen = 1'b1;
    end
  end

  // Set the smallest initiator timeout on one tile
  task automatic shortest_init_timeout(int unsigned tile);
    ni_write(tile, NI_REG_PRESCALE, 0);
    ni_write(tile, NI_REG_INIT_TIMEOUT, 1);
    env.timeouts_possible = 1'b1;
  endtask

  // Chunks of timed-out requests that reached a slave: each one owes a late completion
  function automatic int unsigned chunks_seen(axi_txn list[$]);
    int unsigned count = 0;
    foreach (list[index]) begin
      foreach (list[index].chunks[part]) count += list[index].chunks[part].seen;
    end
    return count;
  endfunction

  // Wait for every slave answer of the chunks that were seen, then compare LATE_DROPS
  task automatic expect_late_drops(int unsigned tile, axi_txn list[$], int unsigned extra = 0);
    longint unsigned start = cycle;
    bit              open;
    do begin
      open = 1'b0;
      foreach (list[index]) begin
        foreach (list[index].chunks[part]) begin
          if (list[index].chunks[part].seen && !list[index].chunks[part].done) open = 1'b1;
        end
      end
      @(posedge clk);
    end while (open && cycle - start < 10000);
    repeat (100) @(posedge clk);
    ni_expect(tile, NI_REG_LATE_DROPS, chunks_seen(list) + extra, '1, "LATE_DROPS");
  endtask

  // CE1: RELEASE of a retired destination while the refusal of a timed-out read is on its way
  task automatic test_ce1_release_echo(int unsigned rounds);
    int unsigned            a = 0;
    int unsigned            retired = TILES - 1;
    int unsigned            live = COLS + 1;
    int unsigned            timed_out = 0;
    int unsigned            window = 0;
    longint unsigned        release_done;
    longint unsigned        cycles;
    logic            [31:0] refusals;
    logic            [31:0] earlier;
    axi_txn                 late                [$];
    boot();
    random_knobs(1);
    retire(retired, cycles);
    ni_write(a, NI_REG_PRESCALE, 0);
    ni_write(a, NI_REG_IRQ_ENABLE, 32'h1 << IRQ_LATE_DROP);
    env.timeouts_possible           = 1'b1;
    env.slave_knobs[live].delay_min = 30;
    env.slave_knobs[live].delay_max = 30;

    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned stuck = 1 + round % (COLS - 1);
      int unsigned offset = round % 12;
      axi_txn      blocker;
      axi_txn      read;
      axi_txn      follower;

      // Clear the dead list and the late-drop status
      ni_write(a, NI_REG_INIT_TIMEOUT, 0);
      ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
      ni_write(a, NI_REG_IRQ_STATUS, 32'h1F);
      ni_read(a, NI_REG_REFUSALS, earlier);
      irq_rise[a] = 0;

      // Stall a write worm of this initiator in the request mesh, so a refusal comes late
      env.slave_knobs[stuck].wready_drop_beat = 1;
      env.slave_knobs[stuck].wready_drop_cycles = 100 + 9 * (round % 7);
      blocker = send(a, 1'b1, 2, slice_addr(a, stuck, 256 * round), 7 + round % 9,
                     MASK_OKAY | MASK_SLVERR);
      while (!blocker.accepted || !blocker.chunks[0].seen) @(posedge clk);
      repeat (4 + round % 5) @(posedge clk);
      ni_write(a, NI_REG_INIT_TIMEOUT, 1);

      // Read the retired tile and release it a few cycles later
      read = send(a, 1'b0, 1, slice_addr(a, retired, 256 * round), 15, MASK_SLVERR | MASK_DECERR);
      while (!read.accepted) @(posedge clk);
      repeat (offset) @(posedge clk);
      ni_write(a, NI_REG_RELEASE, env.coord_of(retired));
      release_done = cycle;
      wait_answer(read);
      wait_answer(blocker);
      while (!blocker.chunks[0].done) @(posedge clk);
      repeat (40) @(posedge clk);
      wait_register(a, NI_REG_STATE, 0, 32'h4, 400, "STATE after RELEASE");
      ni_read(a, NI_REG_REFUSALS, refusals);
      if (blocker.resp == RESP_SLVERR) late.push_back(blocker);
      if (refusals - earlier > 1 || (read.resp == RESP_DECERR && refusals - earlier != 1)) begin
        fail($sformatf(
             "%s answered %s with %0d refusals counted",
             read.describe(),
             resp_name(
                 read.resp
             ),
             refusals - earlier
             ));
      end
      if (read.resp == RESP_SLVERR && refusals - earlier == 1) begin
        timed_out++;
        if (release_done < irq_rise[a]) window++;
      end

      // Reuse the slot with a read that times out and is answered late
      follower = send(a, 1'b0, 1, slice_addr(a, live, 256 * round), 3, MASK_SLVERR);
      wait_answer(follower);
      late.push_back(follower);
      repeat (80) @(posedge clk);
    end

    $display(
        "%0d of %0d refused reads timed out before their refusal, %0d of them with RELEASE written before the late drop",
        timed_out, rounds, window);
    if (window < rounds / 20) begin
      fail($sformatf("RELEASE met a refusal on its way in only %0d rounds", window));
    end
    ni_write(a, NI_REG_INIT_TIMEOUT, 0);
    expect_late_drops(a, late, timed_out);
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
    queue_random(10, TRAFFIC_MIXED, TILES'(1) << a, ~disabled);
    wait_quiet("traffic after the releases");
  endtask

  // CE2 and PICK-2: a slot that timed out twice meets the late answer of its first request
  // Arm the shortest timeout once a request's first chunk has reached its slave
  task automatic arm_after_send(int unsigned tile, axi_txn txn);
    while (!txn.accepted || !txn.chunks[0].seen) @(posedge clk);
    ni_write(tile, NI_REG_INIT_TIMEOUT, 1);
  endtask

  task automatic test_two_generations(bit write, int unsigned rounds);
    int unsigned a = 0;
    int unsigned slow = TILES - 1;
    int unsigned silent = COLS + 2;
    int unsigned reached = 0;
    axi_txn      timed_out         [$];
    boot();
    random_knobs(1);
    for (int unsigned tile = 0; tile < TILES; tile++) env.master_knobs[tile].w_early = 1'b1;
    shortest_init_timeout(a);

    for (int unsigned round = 0; round < rounds; round++) begin
      axi_txn      first;
      axi_txn      second;
      int unsigned delay = 600 + 97 * round;
      ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
      env.slave_knobs[slow].delay_min     = delay;
      env.slave_knobs[slow].delay_max     = delay;
      env.slave_knobs[silent].never_read  = 1'b1;
      env.slave_knobs[silent].never_write = 1'b1;

      // First request to the slow tile, second on the same slot to the silent one
      if (write) ni_write(a, NI_REG_INIT_TIMEOUT, 0);
      first =
          send(a, write, 1, slice_addr(a, slow, 256 * round), write ? round % 2 : 15, MASK_SLVERR);
      if (write) arm_after_send(a, first);
      wait_answer(first);
      second =
          make_txn(a, write, write ? 0 : 1, slice_addr(a, silent, 256 * round), write ? 0 : 15);
      second.expect_mask = MASK_SLVERR;
      second.not_before = cycle;
      if (write) ni_write(a, NI_REG_INIT_TIMEOUT, 0);
      env.issue(second);
      if (write) arm_after_send(a, second);
      wait_answer(second);
      timed_out.push_back(first);
      timed_out.push_back(second);
      if (first.chunks[0].seen && second.chunks[0].seen) reached++;

      // Both answers come after the second timeout
      if (first.chunks[0].done)
        fail($sformatf("%s answered by its slave before the second timeout", first.describe()));
      while (first.chunks[0].seen && !first.chunks[0].done) @(posedge clk);
      repeat (50) @(posedge clk);
      env.slave_knobs[silent].never_read  = 1'b0;
      env.slave_knobs[silent].never_write = 1'b0;
      repeat (50) @(posedge clk);
    end

    $display("%0d of %0d rounds sent both chunks before their timeouts", reached, rounds);
    if (reached < rounds / 2) fail($sformatf("both chunks were sent in only %0d rounds", reached));
    ni_write(a, NI_REG_INIT_TIMEOUT, 0);
    ni_expect(a, NI_REG_INIT_TIMEOUTS, 2 * rounds, '1, "INIT_TIMEOUTS");
    expect_late_drops(a, timed_out);
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
    for (int unsigned id = 0; id < 2; id++) begin
      void'(send(a, write, id, slice_addr(a, slow, 8192), 7));
      void'(send(a, write, id, slice_addr(a, silent, 8192), 7));
    end
    wait_quiet("the same IDs after the late answers");
  endtask

  // CE3: a read that times out while every read-data block is held starts on R at once
  task automatic test_ce3_timed_out_read(int unsigned rounds);
    int unsigned a = 0;
    int unsigned slow = TILES - 1;
    int unsigned other = COLS + 2;
    int unsigned reached = 0;
    axi_txn      timed_out        [$];
    boot();
    random_knobs(1);
    shortest_init_timeout(a);

    for (int unsigned round = 0; round < rounds; round++) begin
      axi_txn      held                     [2];
      axi_txn      blocked;
      axi_txn      local_read;
      int unsigned delay = 400 + 53 * round;
      ni_write(a, NI_REG_INIT_TIMEOUT, 0);
      ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
      env.slave_knobs[slow].delay_min = delay;
      env.slave_knobs[slow].delay_max = delay;

      // Two ID 0 reads hold both blocks, then two ID 1 reads
      foreach (held[index]) begin
        held[index] = make_txn(a, 1'b0, 0, slice_addr(a, slow, 512 * round + 128 * index), 15);
        held[index].expect_mask = MASK_SLVERR;
        held[index].not_before = cycle;
        env.issue(held[index]);
      end
      arm_after_send(a, held[0]);
      arm_after_send(a, held[1]);
      blocked             = make_txn(a, 1'b0, 1, slice_addr(a, other, 256 * round), 15);
      blocked.expect_mask = MASK_SLVERR;
      blocked.not_before  = cycle + round % 3;
      env.issue(blocked);
      local_read            = make_txn(a, 1'b0, 1, env.undecoded(slice_addr(a, other, 4096)), 15);
      local_read.not_before = blocked.not_before;
      env.issue(local_read);

      wait_answer(local_read);
      if (local_read.answer_cycle - blocked.accept_cycle > 200) begin
        fail($sformatf(
             "ID 1 answered %0d cycles after the blocked read's acceptance",
             local_read.answer_cycle - blocked.accept_cycle
             ));
      end
      if (held[0].chunks.size() != 0 && held[0].chunks[0].done) begin
        fail("ID 1 answered only after the slave answered the ID 0 reads");
      end
      wait_answer(held[0]);
      wait_answer(held[1]);
      $display(
          "cycle %0d: round %0d, ID 0 chunks at the slave %0b%0b, ID 1 chunk at the slave %0b",
          cycle, round, held[0].chunks[0].seen, held[1].chunks[0].seen, blocked.chunks[0].seen);
      if (held[0].chunks.size() != 0 && held[1].chunks.size() != 0 && held[0].chunks[0].seen
          && held[1].chunks[0].seen && !blocked.chunks[0].seen) begin
        reached++;
      end
      timed_out.push_back(held[0]);
      timed_out.push_back(held[1]);
      timed_out.push_back(blocked);
      while ((held[0].chunks.size() != 0 && held[0].chunks[0].seen && !held[0].chunks[0].done)
             || (held[1].chunks.size() != 0 && held[1].chunks[0].seen && !held[1].chunks[0].done)) begin
        @(posedge clk);
      end
      repeat (60) @(posedge clk);
    end

    $display("%0d of %0d rounds had both blocks held and the ID 1 read unsent", reached, rounds);
    if (reached < rounds / 4) fail($sformatf("both blocks were held in only %0d rounds", reached));
    ni_write(a, NI_REG_INIT_TIMEOUT, 0);
    expect_late_drops(a, timed_out);
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
    queue_random(10, TRAFFIC_MIXED, TILES'(1) << a);
    wait_quiet("traffic after the timed-out reads");
  endtask

  // W1: a slot that owes a completion at each generation is not taken by a local answer
  task automatic test_w1_reuse();
    int unsigned a = 0;
    int unsigned slow = COLS + 1;
    int unsigned busy = TILES - 1;
    axi_txn      first;
    axi_txn      second;
    axi_txn      third;
    axi_txn      fillers          [$];
    axi_txn      late             [$];
    boot();
    random_knobs(1);
    shortest_init_timeout(a);

    // Two timeouts of slot 0 to the same tile
    env.slave_knobs[slow].delay_min = 2500;
    env.slave_knobs[slow].delay_max = 2500;
    first                           = send(a, 1'b0, 1, slice_addr(a, slow, 0), 3, MASK_SLVERR);
    wait_answer(first);
    check_dead_listed(a, slow);
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
    env.slave_knobs[slow].delay_min = 3500;
    env.slave_knobs[slow].delay_max = 3500;
    second                          = send(a, 1'b0, 0, slice_addr(a, slow, 64), 3, MASK_SLVERR);
    wait_answer(second);
    check_dead_listed(a, slow);
    ni_write(a, NI_REG_INIT_TIMEOUT, 0);
    if (!first.chunks[0].seen || !second.chunks[0].seen)
      fail("a timed-out read never reached its slave");

    // Fill every other slot, then a read that the dead list answers
    env.slave_knobs[busy].delay_min = 4000;
    env.slave_knobs[busy].delay_max = 4000;
    for (int unsigned slot = 1; slot < NI_SLOTS; slot++) begin
      fillers.push_back(send(a, 1'b0, 2 + slot % 4, slice_addr(a, busy, 64 * slot), 1));
    end
    foreach (fillers[index]) while (!fillers[index].accepted) @(posedge clk);
    if (first.chunks[0].done) fail("the first late answer came before every other slot was taken");
    env.expect_pair(a, slow, MASK_SLVERR);
    third = send(a, 1'b0, 1, slice_addr(a, slow, 128), 3, MASK_SLVERR);
    wait_answer(third);
    // The AR handshake only fills the input register, which does not wait for
    // a slot, so the local answer, which needs slot 0, is what must follow the
    // first late answer
    $display(
        "cycle %0d: first late answer at the slave in cycle %0d, local read answered in cycle %0d",
        cycle, first.chunks[0].done_cycle, third.answer_cycle);
    if (!first.chunks[0].done || third.answer_cycle <= first.chunks[0].done_cycle) begin
      fail("the local read took slot 0 while its generation still owed the first answer");
    end
    if (second.chunks[0].done) fail("the second late answer came before the local read");
    if (!(first.answer_cycle < second.answer_cycle && second.answer_cycle < third.answer_cycle)) begin
      fail($sformatf(
           "SLVERR answers in cycles %0d, %0d, %0d, expected in issue order",
           first.answer_cycle,
           second.answer_cycle,
           third.answer_cycle
           ));
    end
    wait_quiet("the filler reads");
    late.push_back(first);
    late.push_back(second);
    expect_late_drops(a, late);
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
    env.expect_pair(a, slow, MASK_NONE);
    void'(send(a, 1'b0, 1, slice_addr(a, slow, 0), 7));
    void'(send(a, 1'b0, 0, slice_addr(a, slow, 64), 7));
    wait_quiet("reads of the same tile after the late answers");
  endtask

  // PICK-1: read data of T mixed with refusal echoes at the initiator's completion intake
  task automatic test_pick1_read_tail(int unsigned rounds);
    int unsigned a = 0;
    int unsigned target = TILES - 1;
    int unsigned refused_tile = COLS + 2;
    int unsigned gaps = 0;
    int unsigned echoes = 0;
    harvest = TILES'(1) << refused_tile;
    boot();
    random_knobs(1);

    for (int unsigned round = 0; round < rounds; round++) begin
      axi_txn          single;
      axi_txn          long_read;
      axi_txn          refused       [$];
      longint unsigned start = cycle;
      env.slave_knobs[target].delay_min = round % 5;
      env.slave_knobs[target].delay_max = round % 9;

      // One beat, then 32 beats, with refused requests around both answers
      single = make_txn(a, 1'b0, 1, slice_addr($urandom_range(TILES - 1), target, 64 * round), 0);
      single.expect_mask = MASK_OKAY;
      single.not_before = start;
      env.issue(single);
      long_read =
          make_txn(a, 1'b0, 0, slice_addr($urandom_range(TILES - 1), target, 512 * round), 31);
      long_read.expect_mask = MASK_OKAY;
      long_read.after = single;
      env.issue(long_read);
      for (int unsigned count = 0; count < 6; count++) begin
        axi_txn txn = make_txn(
            a, count % 2, 2 + count % 3, slice_addr(a, refused_tile, 64 * count), $urandom_range(3)
        );
        txn.not_before = start + $urandom_range(30, 6);
        env.issue(txn);
        refused.push_back(txn);
      end
      gap_watch = long_read;
      gap_beat  = 16;
      gap_seen  = 1'b0;
      wait_answer(long_read);
      foreach (refused[index]) wait_answer(refused[index]);
      gaps += gap_seen;
      foreach (refused[index]) begin
        if (refused[index].accept_cycle >= single.accept_cycle
            && refused[index].accept_cycle <= single.answer_cycle) begin
          echoes++;
          break;
        end
      end
      gap_watch = null;
      repeat (20) @(posedge clk);
    end

    $display("%0d of %0d 32-beat reads waited at beat 16, %0d single-beat reads met a refusal",
             gaps, rounds, echoes);
    if (gaps < rounds / 4) fail($sformatf("R waited at beat 16 in only %0d rounds", gaps));
    if (echoes < rounds / 4)
      fail($sformatf("a refusal met the one-beat read in only %0d rounds", echoes));
  endtask

  // RETIRE-1: the retiring tile's master keeps every slot busy during its retirement
  task automatic test_retire1_busy_master();
    int unsigned     retiring = COLS + 1;
    int unsigned     target = TILES - 1;
    int unsigned     decerr = 0;
    int unsigned     busy_cycles = 0;
    int unsigned     retire_cycles_seen = 0;
    int unsigned     fewest = NI_SLOTS;
    bit              done = 1'b0;
    longint unsigned cycles;
    axi_txn          reads                  [$];
    boot();
    random_knobs(1);

    fork
      // Keep NI_SLOTS reads open, the next issued as an answer arrives
      begin
        int unsigned extra = 0;
        while (!done || extra < 4 * NI_SLOTS) begin
          if (env.ar_queue[retiring].size() < 2) begin
            axi_txn txn = make_txn(
                retiring,
                1'b0,
                reads.size() % 4,
                slice_addr(
                    $urandom_range(TILES - 1), target, 64 * (reads.size() % 1024)
                ),
                3
            );
            txn.not_before = cycle;
            if (reads.size() >= NI_SLOTS) txn.after = reads[reads.size()-NI_SLOTS];
            env.issue(txn);
            reads.push_back(txn);
            if (done) extra++;
          end
          @(posedge clk);
        end
      end

      // Retire once the reads run, and count the cycles in which the master held a slot
      begin
        repeat (600) @(posedge clk);
        fork
          retire(retiring, cycles);
          while (retire_ack[retiring] !== 1'b1 && retire_cycles_seen < RETIRE_LIMIT) begin
            int unsigned open = env.accepted_count[retiring] - env.answered_count[retiring];
            @(posedge clk);
            if (retire_req[retiring]) begin
              retire_cycles_seen++;
              busy_cycles += open != 0;
              if (open < fewest) fewest = open;
            end
          end
        join
        done = 1'b1;
      end
    join
    wait_quiet("reads across the retirement");

    foreach (reads[index]) decerr += reads[index].resp == RESP_DECERR;
    $display(
        "%0d reads, %0d DECERR; %0d of %0d retirement cycles with a slot held, at least %0d open",
        reads.size(), decerr, busy_cycles, retire_cycles_seen, fewest);
    if (cycles > RETIRE_TARGET)
      fail($sformatf("retirement took %0d cycles, more than %0d", cycles, RETIRE_TARGET));
    if (busy_cycles < retire_cycles_seen * 9 / 10)
      fail("the master held no slot for much of the retirement");
    if (decerr == 0) fail("no read was refused after the request mesh acknowledged");
    ni_expect(retiring, NI_REG_REFUSALS, decerr, '1, "REFUSALS");
    ni_expect(target, NI_REG_REFUSALS, 0, '1, "REFUSALS of the target");
  endtask

  // Request and response mesh ports inside the top, read by hierarchical reference as
  // observations of the meshes' own ports
  logic            [TILES-1:0] req_inj_body;
  logic            [TILES-1:0] req_ej_body;
  int unsigned                 req_inj_heads       [TILES];
  head_t                       req_inj_head        [TILES];
  int unsigned                 req_errors          [TILES];
  int                          intake_watch = -1;
  longint unsigned             intake_reads        [    $];
  longint unsigned             intake_worst_wait;
  int unsigned                 intake_reads_issued;
  int unsigned                 full_pause_cycles;

  function automatic logic [2:0] mesh_status(bit response, int unsigned tile);
    return response ? 3'(dut.u_rsp_mesh.tile_status_o[tile]) :
        3'(dut.u_req_mesh.tile_status_o[tile]);
  endfunction

  // Bit busy of the request mesh's tile status, unknown where the mesh has no such bit
  function automatic logic request_busy(int unsigned tile);
    logic [2:0] status = mesh_status(1'b0, tile);
    return ($bits(tile_status_t) > 2) ? status[2] : 1'bx;
  endfunction

  always @(posedge clk) begin
    logic [2:0] watched_status;
    if (!rst_n) begin
      req_inj_body <= '0;
      req_ej_body  <= '0;
    end else begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        if (dut.u_req_mesh.inj_tvalid_i[tile] && dut.u_req_mesh.inj_tready_o[tile]) begin
          if (!req_inj_body[tile]) begin
            req_inj_heads[tile]++;
            req_inj_head[tile] = head_t'(dut.u_req_mesh.inj_tdata_i[tile][HEAD_W-1:0]);
          end
          req_inj_body[tile] <= !dut.u_req_mesh.inj_tlast_i[tile];
        end
        if (dut.u_req_mesh.err_valid_o[tile] && dut.u_req_mesh.err_ready_i[tile]) begin
          req_errors[tile]++;
        end
        if (dut.u_req_mesh.ej_tvalid_o[tile] && dut.u_req_mesh.ej_tready_i[tile]) begin
          if (!req_ej_body[tile] && tile == intake_watch && head_tag(
                  head_t'(dut.u_req_mesh.ej_tdata_o[tile][HEAD_W-1:0])
              ).kind == KIND_READ) begin
            intake_reads.push_back(cycle);
          end
          req_ej_body[tile] <= !dut.u_req_mesh.ej_tlast_o[tile];
        end
      end

      // The target takes reads in arrival order and issues them in that order, so the n-th
      // AR belongs to the n-th read head that the request mesh ejected
      if (intake_watch >= 0) begin
        if (m_arvalid[intake_watch] && m_arready[intake_watch] && intake_reads.size() != 0) begin
          intake_reads_issued++;
          if (cycle - intake_reads[0] > intake_worst_wait) begin
            intake_worst_wait = cycle - intake_reads[0];
          end
          void'(intake_reads.pop_front());
        end
        watched_status = mesh_status(1'b1, intake_watch);
        if (watched_status[1] && dut.u_req_mesh.ej_tvalid_o[intake_watch]
            && !dut.u_req_mesh.ej_tready_i[intake_watch]) begin
          full_pause_cycles++;
        end
      end
    end
  end

  // Wait for the next request head that a tile's ingress takes, or give up after a bound
  task automatic wait_inj_head(input int unsigned tile, input int unsigned heads_before,
                               input longint unsigned bound, output bit taken);
    longint unsigned start = cycle;
    while (req_inj_heads[tile] == heads_before && cycle - start < bound) @(posedge clk);
    taken = req_inj_heads[tile] != heads_before;
  endtask

  // CE4: RELEASE while the source's ingress holds a head to the released destination. The
  // destination is harvested at boot, because a retirement drains the network, which returns
  // every local input credit, so a head held across that epoch is refused as the ingress
  // reopens, before the release may be written.
  task automatic test_ce4_release_ingress();
    int unsigned            a = 0;
    int unsigned            target = 1;
    int unsigned            dead = TILES - 1;
    int unsigned            filler_tiles        [3] = '{3 * COLS, 3 * COLS + 2, 2 * COLS};
    int unsigned            live = 3 * COLS + 1;
    int unsigned            feeders             [2] = '{2, COLS + 1};
    int unsigned            heads;
    int unsigned            state_reads = 0;
    int unsigned            busy_reads = 0;
    int unsigned            refusals_before;
    bit                     taken;
    bit                     held = 1'b0;
    logic                   busy_before;
    logic                   busy_after;
    logic            [31:0] state;
    axi_txn                 backlog             [$];
    axi_txn                 fillers             [$];
    longint unsigned        start;
    axi_txn                 stale;
    axi_txn                 fresh;
    harvest = TILES'(1) << dead;
    boot();
    random_knobs(1);
    env.timeouts_possible               = 1'b1;
    env.slave_knobs[target].read_budget = 0;
    env.slave_knobs[live].delay_min     = 300;
    env.slave_knobs[live].delay_max     = 300;

    $display("fill the table of tile %0d from tiles %0d and %0d", target, feeders[0], feeders[1]);
    heads = req_inj_heads[a];
    for (int unsigned count = 0; count < TGT_SLOTS; count++) begin
      int unsigned source = feeders[count%2];
      void'(send(source, 1'b0, count % 4, slice_addr(source, target, 64 * count), 0));
    end
    while (env.accepted_count[feeders[0]] + env.accepted_count[feeders[1]] < TGT_SLOTS) begin
      @(posedge clk);
    end
    repeat (300) @(posedge clk);

    $display("back up reads of tile %0d until its ingress holds one", a);
    for (int unsigned count = 0; count < NI_SLOTS - 2 && !held; count++) begin
      heads = req_inj_heads[a];
      backlog.push_back(send(a, 1'b0, count % 4, slice_addr(a, target, 64 * count), 0, MASK_SLVERR
                        ));
      wait_inj_head(a, heads, 200, taken);
      held = !taken;
    end
    if (!held) begin
      fail($sformatf("%0d reads of tile %0d did not back up its ingress", backlog.size(), a));
      return;
    end

    $display("cycle %0d: %0d reads backed up; a read of harvested tile %0d follows", cycle,
             backlog.size(), dead);
    stale = send(a, 1'b0, 5, slice_addr(a, dead, 0), 0, MASK_SLVERR);
    while (!stale.accepted) @(posedge clk);
    refusals_before = req_errors[a];

    // Let the target answer one read at a time until the ingress takes the stale read's head
    taken           = 1'b0;
    for (int unsigned shift = 0; shift < 4 && !taken; shift++) begin
      heads                               = req_inj_heads[a];
      env.slave_knobs[target].read_budget = 1;
      wait_inj_head(a, heads, 2000, taken);
      taken = taken && req_inj_head[a].dst == env.coord_of(dead);
    end
    if (!taken) begin
      fail("the ingress never took the head of the read to the harvested tile");
      return;
    end
    repeat (100) @(posedge clk);
    $display("cycle %0d: head to tile %0d held, busy %b, refusals %0d", cycle, dead, request_busy(a
             ), req_errors[a] - refusals_before);
    if (req_errors[a] != refusals_before || stale.answered) begin
      fail("the head to the harvested tile was refused while its input port had no credit");
    end
    if (request_busy(a) !== 1'b1) begin
      fail($sformatf("request mesh busy of tile %0d is %b with a head held", a, request_busy(a)));
    end

    $display("time out every read of tile %0d, then take their slots with writes that time out", a);
    shortest_init_timeout(a);
    foreach (backlog[index]) wait_answer(backlog[index]);
    wait_answer(stale);
    env.expect_pair(a, target, MASK_SLVERR);
    env.expect_pair(a, dead, MASK_SLVERR);

    // The fillers are writes whose W the master holds, so that no filler head is ever offered,
    // because an offered head would hold the release by itself. The dead list holds the target
    // and the harvested tile, so the first two fillers fill it and the rest go to a third tile
    // that it cannot take, and none of them is answered locally.
    env.w_hold[a] = 1'b1;
    for (int unsigned count = 0; count <= backlog.size(); count++) begin
      int unsigned filler_tile = filler_tiles[(count<2)?count : 2];
      axi_txn filler = make_txn(a, 1'b1, 6 + count % 2, slice_addr(a, filler_tile, 64 * count), 0);
      filler.expect_mask  = MASK_SLVERR;
      filler.w_pause_beat = 0;
      filler.not_before   = cycle;
      env.issue(filler);
      fillers.push_back(filler);
    end
    wait_register(a, NI_REG_INIT_TIMEOUTS, 2 * backlog.size() + 2, '1, 2000, "INIT_TIMEOUTS");
    ni_write(a, NI_REG_INIT_TIMEOUT, 0);
    env.w_hold[a] = 1'b0;
    foreach (fillers[index]) wait_answer(fillers[index]);
    env.expect_pair(a, filler_tiles[0], MASK_SLVERR);
    env.expect_pair(a, filler_tiles[1], MASK_SLVERR);
    ni_expect(a, NI_REG_INIT_TIMEOUTS, 2 * backlog.size() + 2, '1, "INIT_TIMEOUTS");

    $display("cycle %0d: RELEASE of tile %0d while the head is held", cycle, dead);
    ni_write(a, NI_REG_RELEASE, env.coord_of(dead));
    while (state_reads < 40) begin
      logic [31:0] previous = state;
      busy_before = request_busy(a);
      ni_read(a, NI_REG_STATE, state);
      busy_after = request_busy(a);
      if (state_reads == 0 || state != previous) begin
        $display("cycle %0d: STATE 0x%0h, busy %b, request head on offer %b", cycle, state,
                 busy_after, dut.u_req_mesh.inj_tvalid_i[a]);
      end
      state_reads++;
      if (busy_before === 1'b1 && busy_after === 1'b1) busy_reads++;
      if (!state[2] && req_errors[a] == refusals_before) begin
        fail($sformatf(
             "STATE 0x%0h: the release ended while the ingress held a head to tile %0d", state, dead
             ));
        break;
      end
      repeat (10) @(posedge clk);
    end
    $display("cycle %0d: STATE read %0d times, %0d of them with busy high throughout", cycle,
             state_reads, busy_reads);
    if (busy_reads != state_reads) begin
      fail($sformatf(
           "busy was high throughout only %0d of %0d STATE reads with the head held",
           busy_reads,
           state_reads
           ));
    end

    // Issue the new read only now, because a request head on offer holds the release by itself.
    // It takes the stale read's slot if the release has forgotten what that slot owes.
    fresh = send(a, 1'b0, 5, slice_addr(a, live, 0), 3, MASK_OKAY);
    repeat (50) @(posedge clk);

    $display("let the target answer, so that the held head is refused");
    env.slave_knobs[target].read_budget = -1;
    wait_register(a, NI_REG_STATE, 0, 32'h4, 4000, "STATE after the refusal");
    wait_answer(fresh);
    if (req_errors[a] - refusals_before != 1) begin
      fail($sformatf("%0d refusals at tile %0d, expected 1", req_errors[a] - refusals_before, a));
    end
    ni_expect(a, NI_REG_REFUSALS, 1, '1, "REFUSALS");
    wait_quiet("the reads behind the released head");
    start = cycle;
    foreach (backlog[index]) begin
      while (!backlog[index].chunks[0].done && cycle - start < 20000) @(posedge clk);
    end
    foreach (fillers[index]) begin
      while (fillers[index].chunks[0].seen && !fillers[index].chunks[0].done
             && cycle - start < 20000) begin
        @(posedge clk);
      end
    end
    repeat (100) @(posedge clk);
    ni_expect(a, NI_REG_LATE_DROPS, backlog.size() + chunks_seen(fillers) + 1, '1, "LATE_DROPS");

    $display("every slot of tile %0d takes a request again", a);
    ni_write(a, NI_REG_DEAD_CLEAR, 32'h1F);
    env.expect_pair(a, target, MASK_NONE);
    env.expect_pair(a, filler_tiles[0], MASK_NONE);
    env.expect_pair(a, filler_tiles[1], MASK_NONE);
    for (int unsigned slot = 0; slot < NI_SLOTS; slot++) begin
      void'(send(a, 1'b0, slot % 4, slice_addr(a, slot % 2 ? target : live, 4096 + 64 * slot), 3));
    end
    wait_quiet("one read per slot");
  endtask

  // Readable registers of an interface window, in offset order
  task automatic ni_snapshot(input int unsigned tile, output logic [31:0] values[$]);
    logic [9:0] offsets[$] = '{
        NI_REG_BUILD,
        NI_REG_INIT_TIMEOUT,
        NI_REG_TGT_TIMEOUT,
        NI_REG_PRESCALE,
        NI_REG_DEAD,
        NI_REG_DEAD_CLEAR,
        NI_REG_RELEASE,
        NI_REG_ISOLATION,
        NI_REG_IRQ_STATUS,
        NI_REG_IRQ_ENABLE,
        NI_REG_STATE
    };
    for (logic [9:0] offset = NI_REG_REQUESTS; offset <= NI_REG_RELEASE_REFUSALS; offset += 4) begin
      offsets.push_back(offset);
    end
    values.delete();
    foreach (offsets[index]) begin
      logic [31:0] value;
      ni_read(tile, offsets[index], value);
      values.push_back(value);
    end
  endtask

  // A fifth RELEASE while four wait ends with pslverr and changes nothing but its counter
  task automatic test_release_refused();
    int unsigned a = 0;
    int unsigned target = 1;
    int unsigned destinations[5] = '{COLS + 2, COLS + 3, 2 * COLS + 2, 2 * COLS + 3, 3 * COLS + 2};
    int unsigned refusal_index;
    longint unsigned start;
    logic [31:0] earlier_values[$];
    logic [31:0] later_values[$];
    logic [31:0] unused;
    axi_txn blockers[2];
    harvest = (TILES'(1) << (COLS + 2)) | (TILES'(1) << (TILES - 1));
    boot();
    foreach (destinations[index]) begin
      if (!disabled[destinations[index]]) begin
        fail($sformatf("tile %0d is not disabled after boot", destinations[index]));
      end
    end
    random_knobs(1);

    $display("stall two writes of tile %0d, so that one stays part way into the request mesh", a);
    env.zero_strobe_ok[target]                 = 1'b1;
    env.slave_knobs[target].wready_drop_beat   = 1;
    env.slave_knobs[target].wready_drop_cycles = 0;
    blockers[0]                                = send(a, 1'b1, 1, slice_addr(a, target, 0), 15);
    blockers[1]                                = send(a, 1'b1, 2, slice_addr(a, target, 4096), 15);
    start                                      = cycle;
    while (cycle - start < 3000) begin
      int unsigned steady = 0;
      while (req_inj_body[a] && !dut.u_req_mesh.inj_tready_o[a] && steady < 200) begin
        steady++;
        @(posedge clk);
      end
      if (steady == 200) break;
      @(posedge clk);
    end
    if (!req_inj_body[a]) begin
      fail($sformatf("no packet of tile %0d stayed part way into the request mesh", a));
      return;
    end

    $display("cycle %0d: four releases wait", cycle);
    for (int unsigned index = 0; index < 4; index++) begin
      apb_access(1'b1, ni_reg(a, NI_REG_RELEASE), env.coord_of(destinations[index]), unused, 0, 1);
    end
    ni_expect(a, NI_REG_STATE, 32'h4, 32'h4, "STATE with four releases waiting");
    ni_snapshot(a, earlier_values);

    $display("a fifth destination is refused");
    apb_access(1'b1, ni_reg(a, NI_REG_RELEASE), env.coord_of(destinations[4]), unused, 1, 1);
    ni_snapshot(a, later_values);
    refusal_index = earlier_values.size() - 1;
    foreach (earlier_values[index]) begin
      logic [31:0] expected = earlier_values[index] + (index == refusal_index);
      if (later_values[index] !== expected) begin
        fail($sformatf(
             "register %0d of tile %0d reads 0x%08h after the refused release, expected 0x%08h",
             index,
             a,
             later_values[index],
             expected
             ));
      end
    end
    ni_expect(a, NI_REG_RELEASE_REFUSALS, 1, '1, "RELEASE_REFUSALS");

    $display("a destination that already waits joins its release");
    apb_access(1'b1, ni_reg(a, NI_REG_RELEASE), env.coord_of(destinations[1]), unused, 0, 1);
    ni_expect(a, NI_REG_RELEASE_REFUSALS, 1, '1, "RELEASE_REFUSALS after a repeated release");
    ni_expect(a, NI_REG_STATE, 32'h4, 32'h4, "STATE after a repeated release");

    $display("let the writes go: the four releases complete");
    env.slave_knobs[target].wready_drop_beat = -1;
    wait_answer(blockers[0]);
    wait_answer(blockers[1]);
    wait_register(a, NI_REG_STATE, 0, 32'h4, 2000, "STATE after the writes");
    apb_access(1'b1, ni_reg(a, NI_REG_RELEASE), env.coord_of(destinations[4]), unused, 0, 1);
    wait_register(a, NI_REG_STATE, 0, 32'h4, 2000, "STATE after the fifth release");
    ni_expect(a, NI_REG_RELEASE_REFUSALS, 1, '1, "RELEASE_REFUSALS at the end");
    ni_write(a, NI_REG_RELEASE_REFUSALS, 32'h1234);
    ni_expect(a, NI_REG_RELEASE_REFUSALS, 0, '1, "RELEASE_REFUSALS after a write");
    queue_random(10, TRAFFIC_MIXED, TILES'(1) << a, ~disabled);
    wait_quiet("traffic after the releases");
  endtask

  // A target queue longer than its timeout in front of a slave of fixed latency, optionally
  // across an epoch that pauses the response mesh
  task automatic test_tgt_timer_queue(bit epoch);
    int unsigned     target = TILES - 1;
    int unsigned     retiring = COLS + 2;
    int unsigned     latency = 200;
    int unsigned     prescale = 3;
    int unsigned     ticks = 60;
    int unsigned     per_source = 12;
    longint unsigned timeout_cycles = ticks * (prescale + 1);
    longint unsigned cycles;
    boot();
    random_knobs(1);
    program_timeouts(prescale, 16'hFFFF, ticks);
    ni_write(target, NI_REG_IRQ_ENABLE, 32'h1F);
    env.slave_knobs[target].delay_min = latency;
    env.slave_knobs[target].delay_max = latency;
    intake_watch                      = target;
    intake_worst_wait                 = 0;
    intake_reads_issued               = 0;
    full_pause_cycles                 = 0;

    $display("every source sends %0d requests to tile %0d at once", per_source, target);
    for (int unsigned source = 0; source < TILES; source++) begin
      if (source == target || (epoch && source == retiring)) continue;
      for (int unsigned round = 0; round < per_source; round++) begin
        void'(send(
            source,
            round % 4 == 3,
            round % 4,
            slice_addr(
                source, target, 256 * round
            ),
            $urandom_range(
                3
            ),
            MASK_OKAY
        ));
      end
    end
    if (epoch) begin
      repeat (400) @(posedge clk);
      retire(retiring, cycles);
    end
    wait_quiet("requests queued at the target");
    intake_watch = -1;

    $display(
        "slave answers within %0d cycles, reads waited up to %0d cycles in the target, timeout %0d cycles",
        env.slave_worst_answer[target], intake_worst_wait, timeout_cycles);
    if (env.slave_worst_answer[target] >= timeout_cycles) begin
      fail("the slave answered later than the target timeout");
    end
    if (intake_worst_wait < 2 * timeout_cycles) begin
      fail("no read waited in the target for twice the timeout");
    end
    if (epoch) begin
      $display("%0d cycles with the response mesh paused and the target's table full",
               full_pause_cycles);
      if (full_pause_cycles == 0) fail("the response mesh never paused while the table was full");
    end
    ni_expect(target, NI_REG_ISOLATION, 0, 32'hF, "ISOLATION");
    ni_expect(target, NI_REG_IRQ_STATUS, 0, 32'h6, "IRQ_STATUS");
    ni_expect(target, NI_REG_ISOLATED_REQS, 0, '1, "ISOLATED_REQS");
    if (irq[target]) fail("irq_o high at the target");
    check_no_timeouts = 1'b1;
  endtask

  // Register windows: build, reset values, read-write fields and errors
  task automatic test_ni_registers();
    logic [31:0] build;
    logic [31:0] rdata;
    logic [ 9:0] bad_offsets[6] = '{10'h02C, 10'h030, 10'h03C, 10'h060, 10'h100, 10'h3FC};
    boot();
    build = {
      1'b0, 4'(ID_W), 5'(TGT_READ_BLOCKS), 4'(W_BLOCKS), 6'(TGT_SLOTS), 6'(ROB_BLOCKS), 6'(NI_SLOTS)
    };
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      ni_expect(tile, NI_REG_BUILD, build, 32'h7FFF_FFFF, "BUILD");
      ni_expect(tile, NI_REG_INIT_TIMEOUT, 0, 32'hFFFF, "INIT_TIMEOUT");
      ni_expect(tile, NI_REG_TGT_TIMEOUT, 0, 32'hFFFF, "TGT_TIMEOUT");
      ni_expect(tile, NI_REG_PRESCALE, 0, 32'hFFFF, "PRESCALE");
      ni_expect(tile, NI_REG_DEAD_CLEAR, 0, 32'h1F, "DEAD_CLEAR");
      ni_expect(tile, NI_REG_ISOLATION, 0, 32'hF, "ISOLATION");
      ni_expect(tile, NI_REG_IRQ_STATUS, 0, 32'h1F, "IRQ_STATUS");
      ni_expect(tile, NI_REG_IRQ_ENABLE, 0, 32'h1F, "IRQ_ENABLE");
      ni_expect(tile, NI_REG_STATE, 3, 32'h3, "STATE");
      ni_expect(tile, NI_REG_RELEASE, 0, '1, "RELEASE");
      for (
          logic [9:0] offset = NI_REG_REQUESTS; offset <= NI_REG_RELEASE_REFUSALS; offset += 4
      ) begin
        ni_expect(tile, offset, 0, '1, "a counter");
      end
    end

    $display("read-write fields of tile %0d", TILES - 1);
    ni_write(TILES - 1, NI_REG_INIT_TIMEOUT, 32'hFFFF_A5C3);
    ni_write(TILES - 1, NI_REG_TGT_TIMEOUT, 32'h0000_5A3C);
    ni_write(TILES - 1, NI_REG_PRESCALE, 32'h0000_1234);
    ni_write(TILES - 1, NI_REG_IRQ_ENABLE, 32'h0000_0015);
    ni_expect(TILES - 1, NI_REG_INIT_TIMEOUT, 32'hA5C3, 32'hFFFF, "INIT_TIMEOUT");
    ni_expect(TILES - 1, NI_REG_TGT_TIMEOUT, 32'h5A3C, 32'hFFFF, "TGT_TIMEOUT");
    ni_expect(TILES - 1, NI_REG_PRESCALE, 32'h1234, 32'hFFFF, "PRESCALE");
    ni_expect(TILES - 1, NI_REG_IRQ_ENABLE, 32'h15, 32'h1F, "IRQ_ENABLE");
    ni_expect(0, NI_REG_INIT_TIMEOUT, 0, 32'hFFFF, "INIT_TIMEOUT of another tile");
    if (irq != '0) fail($sformatf("irq_o 0x%0h with no status bit set", irq));
    ni_write(TILES - 1, NI_REG_INIT_TIMEOUT, 0);
    ni_write(TILES - 1, NI_REG_TGT_TIMEOUT, 0);
    ni_write(TILES - 1, NI_REG_PRESCALE, 0);

    $display("counters count requests and answers and clear on a write");
    random_knobs(1);
    queue_random(4, TRAFFIC_MIXED);
    wait_quiet("counted traffic");
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      ni_expect(tile, NI_REG_REQUESTS, env.accepted_count[tile], '1, "REQUESTS");
      ni_expect(tile, NI_REG_RESPONSES, env.answered_count[tile], '1, "RESPONSES");
    end
    ni_write(0, NI_REG_REQUESTS, 32'h1234);
    ni_expect(0, NI_REG_REQUESTS, 0, '1, "REQUESTS after a write");
    check_counters = 1'b0;

    $display("errors: unknown offsets, tiles outside the mesh, window 3");
    foreach (bad_offsets[index]) begin
      apb_access(1'b0, ni_reg(0, bad_offsets[index]), '0, rdata, 1, 1);
      apb_access(1'b1, ni_reg(0, bad_offsets[index]), 32'hFFFF_FFFF, rdata, 1, 1);
    end
    if (COLS < 16) apb_access(1'b0, {AXI_SEL_NI, 2'b00, 4'd0, 4'(COLS), 10'h000}, '0, rdata, 1);
    if (ROWS < 16) apb_access(1'b0, {AXI_SEL_NI, 2'b00, 4'(ROWS), 4'd0, 10'h000}, '0, rdata, 1);
    apb_access(1'b0, {2'b11, 20'h00000}, '0, rdata, 1);
    apb_access(1'b1, {2'b11, 20'h00010}, 32'h1, rdata, 1);
    ni_expect(0, NI_REG_STATE, 3, 32'h3, "STATE after the errors");
  endtask

  // Zero-load latency of the four crossings, one transaction at a time
  task automatic test_perf_latency();
    int unsigned a = 0;
    int unsigned lengths[3] = '{0, 3, 15};
    string names[4] = '{
        "ni_latency_request_inject",
        "ni_latency_target_issue",
        "ni_latency_response_inject",
        "ni_latency_answer"
    };
    boot();
    random_knobs(1);
    if (!probe_bound) begin
      fail("the latency probe is not bound to the testbench (tb_axi_probe.f)");
      return;
    end
    foreach (latency_samples[crossing]) latency_samples[crossing].delete();
    for (int unsigned round = 0; round < 12; round++) begin
      int unsigned target = (round % 2) ? TILES - 1 : 1;
      axi_txn txn = send(
          a, round % 4 >= 2, round % 4, slice_addr(a, target, 64 * round), lengths[round%3]
      );
      wait_answer(txn);
      repeat (40) @(posedge clk);
    end
    foreach (names[crossing]) begin
      int unsigned worst = 0;
      for (int index = 0; index < latency_samples[crossing].size(); index++) begin
        if (latency_samples[crossing][index] > worst) worst = latency_samples[crossing][index];
      end
      $display("%s: %0d samples, worst %0d cycles", names[crossing],
               latency_samples[crossing].size(), worst);
      if (latency_samples[crossing].size() < 12) begin
        fail($sformatf(
             "%s has %0d samples, expected 12", names[crossing], latency_samples[crossing].size()));
      end
      figure(names[crossing], worst, LATENCY_TARGET, 0, "cycles");
    end
  endtask

  // One initiator to one target, 16-beat INCR bursts on 4 IDs
  task automatic test_perf_bandwidth(bit write);
    int unsigned     a = 0;
    int unsigned     target = COLS + 1;
    int unsigned     count = 256;
    longint unsigned span;
    boot();
    random_knobs(1);
    for (int unsigned tile = 0; tile < TILES; tile++) env.master_knobs[tile].w_early = 1'b0;
    env.first_accept_cycle = 0;
    for (int unsigned index = 0; index < count; index++) begin
      axi_txn txn = make_txn(a, write, index % 4, slice_addr(a, target, 128 * (index % 256)), 15);
      txn.not_before = cycle;
      env.issue(txn);
    end
    wait_quiet("bandwidth run");
    span = env.last_answer_cycle - env.first_accept_cycle + 1;
    $display("%0d beats in %0d cycles", count * 16, span);
    figure(write ? "bandwidth_write" : "bandwidth_read", real'(count * 16) / real'(span),
           BANDWIDTH_TARGET, 1, "beats per cycle");
  endtask

  // Retirement while every master offers 0.4 data beats per cycle in 4-beat bursts
  task automatic test_perf_retire_load();
    int unsigned     retiring = COLS + 2;
    int unsigned     duration = 9000;
    longint unsigned cycles;
    traffic_t        traffic = TRAFFIC_MIXED;
    boot();
    random_knobs(1);
    program_timeouts(15, 256, 128);
    for (int unsigned source = 0; source < TILES; source++) begin
      longint unsigned at = cycle;
      while (at < cycle + duration) begin
        axi_txn txn = make_txn(
            source,
            $urandom_range(
                1
            ),
            $urandom_range(
                7
            ),
            slice_addr(
                source, pick_tile('1), 64 * $urandom_range(63)
            ),
            3
        );
        if (!txn.write)
          txn.addr = slice_addr(
              $urandom_range(TILES - 1), env.decode(txn.addr), 64 * $urandom_range(63)
          );
        at += $urandom_range(19, 1);
        txn.not_before = at;
        env.issue(txn);
      end
    end
    repeat (2500) @(posedge clk);
    retire(retiring, cycles);
    figure("retire_40pct_cycles", cycles, RETIRE_TARGET, 0, "cycles");
    wait_quiet("traffic at 40 % load");
    check_no_timeouts = 1'b1;
  endtask

  // All-to-all throughput with every master offering requests back to back
  task automatic test_perf_all_to_all(int unsigned per_master);
    traffic_t traffic = TRAFFIC_MIXED;
    real      throughput;
    traffic.gap_max       = 0;
    traffic.undecoded_pct = 0;
    traffic.exclusive_pct = 0;
    boot();
    random_knobs(1);
    env.first_accept_cycle = 0;
    env.beats_answered     = 0;
    queue_random(per_master, traffic);
    wait_quiet("all-to-all traffic");
    throughput = real'(env.beats_answered) / real'(env.last_answer_cycle - env.first_accept_cycle
                                                   + 1) / TILES;
    $display("FIGURE all_to_all_throughput %0.3f", throughput);
  endtask

  // A one-beat read waits in the read engine behind a 256-beat read that holds every read-data
  // block, times out unsent and is answered SLVERR. It must never be sent afterwards, and new
  // requests that take its slot must reach their slave once each.
  task automatic test_timeout_queued_read();
    int unsigned a = 0;
    int unsigned long_target = 1;
    int unsigned queued_target = TILES - 1;
    int unsigned fresh_target = COLS;
    int unsigned rounds = 12;
    int unsigned reached = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned     ticks = 1 + round % 4;
      int unsigned     follow = round / 4;
      int unsigned     fresh_before;
      int unsigned     queued_before;
      int unsigned     fresh_expected;
      bit              unsent;
      bit              open;
      longint unsigned start;
      string           plan;
      axi_txn          long_read;
      axi_txn          queued;
      axi_txn          write;
      axi_txn          read;

      boot();
      random_knobs(1);
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        env.slave_knobs[tile].delay_min = 2;
        env.slave_knobs[tile].delay_max = 6;
      end
      ni_write(a, NI_REG_PRESCALE, 0);
      ni_write(a, NI_REG_INIT_TIMEOUT, ticks);
      env.timeouts_possible = 1'b1;
      fresh_before          = env.slave_requests[fresh_target];
      queued_before         = env.slave_requests[queued_target];
      case (follow)
        0:       plan = "no request follows";
        1:       plan = "a write, then a read follow";
        default: plan = "a read, then a write follow";
      endcase
      $display("cycle %0d: round %0d, INIT_TIMEOUT %0d, %s", cycle, round, ticks, plan);

      // Queue a one-beat read behind a 256-beat read of the same master
      long_read             = make_txn(a, 1'b0, 1, slice_addr(a, long_target, 0), 255);
      long_read.expect_mask = MASK_OKAY | MASK_SLVERR;
      long_read.not_before  = cycle;
      env.issue(long_read);
      queued             = make_txn(a, 1'b0, 2, slice_addr(a, queued_target, 64 * round), 0);
      queued.expect_mask = MASK_SLVERR;
      queued.not_before  = cycle + 1;
      env.issue(queued);
      wait_answer(queued);
      unsent = !queued.chunks[0].sent;
      reached += unsent;
      $display("cycle %0d: queued read answered %s in cycle %0d, %s", cycle, resp_name(queued.resp
               ), queued.answer_cycle, unsent ? "never sent" : "sent before its answer");
      ni_write(a, NI_REG_INIT_TIMEOUT, 0);

      // Send a write and a read to a third tile, so that one of them takes the freed slot
      fresh_expected = 0;
      if (follow != 0) begin
        write             = make_txn(a, 1'b1, 5, slice_addr(a, fresh_target, 64 * round), 0);
        read              = make_txn(a, 1'b0, 4, slice_addr(a, fresh_target, 4096 + 64 * round), 0);
        write.expect_mask = MASK_OKAY;
        read.expect_mask  = MASK_OKAY;
        write.not_before  = cycle + ((follow == 1) ? 0 : 1);
        read.not_before   = cycle + ((follow == 1) ? 1 : 0);
        env.issue(write);
        env.issue(read);
        fresh_expected = 2;
      end
      wait_quiet("the reads and what followed them");

      // Wait for the answers of every chunk that reached a slave, then leave room for a stray one
      start = cycle;
      do begin
        open = 1'b0;
        foreach (long_read.chunks[index]) begin
          if (long_read.chunks[index].seen && !long_read.chunks[index].done) open = 1'b1;
        end
        if (queued.chunks[0].seen && !queued.chunks[0].done) open = 1'b1;
        @(posedge clk);
      end while (open && cycle - start < 5000);
      repeat (400) @(posedge clk);

      if (env.slave_requests[fresh_target] - fresh_before != fresh_expected) begin
        fail($sformatf(
             "the slave of tile %0d received %0d requests in round %0d, expected %0d",
             fresh_target,
             env.slave_requests[fresh_target] - fresh_before,
             round,
             fresh_expected
             ));
      end
      if (unsent && env.slave_requests[queued_target] != queued_before) begin
        fail($sformatf(
             "the slave of tile %0d received %0d requests after the read to it timed out unsent",
             queued_target,
             env.slave_requests[queued_target] - queued_before
             ));
      end
    end
    $display("%0d of %0d queued reads timed out before they were sent", reached, rounds);
    if (reached < rounds / 2) begin
      fail($sformatf("the queued read timed out unsent in only %0d rounds", reached));
    end
  endtask

  // Request packets ejected at the target of a stalled write, and whether the stalled chunk's
  // packet was still being taken when irq_o rose for the isolation. irq_o rises after isolation
  // has begun, so a packet still open then was open when isolation began.
  int              stream_tile = -1;
  int unsigned     stream_chunk;
  int unsigned     stream_heads;
  bit              stream_rise;
  bit              stream_open;
  longint unsigned stream_rise_cycle;

  always @(posedge clk) begin
    if (rst_n && stream_tile >= 0) begin
      if (irq[stream_tile] && !irq_before[stream_tile] && !stream_rise) begin
        stream_rise       = 1'b1;
        stream_rise_cycle = cycle;
        stream_open       = req_ej_body[stream_tile] && stream_heads == stream_chunk + 1;
      end
      if (dut.u_req_mesh.ej_tvalid_o[stream_tile] && dut.u_req_mesh.ej_tready_i[stream_tile]
          && !req_ej_body[stream_tile]) begin
        stream_heads++;
      end
    end
  end

  // WREADY held low against one beat of a write until the target enters isolation. That beat
  // keeps its data, and every later beat reaches the slave with empty strobes.
  task automatic stalled_write_round(input int unsigned a, input int unsigned stuck,
                                     input int unsigned beats, input int unsigned stall,
                                     input bit hold, input int unsigned round, output bit streamed);
    axi_txn                 write;
    axi_chunk               chunk;
    longint unsigned        start;
    logic            [31:0] isolation;
    logic            [31:0] timeouts;
    logic            [31:0] isolated;
    axi_resp_e              expected;
    string                  reason;
    string                  observed;
    string                  wanted;
    bit                     open;

    // Clear the counters and start watching the target's ejection port
    ni_write(stuck, NI_REG_TGT_TIMEOUTS, 0);
    ni_write(stuck, NI_REG_ISOLATED_REQS, 0);
    env.cleared_beats[stuck] = 0;
    stream_tile = stuck;
    stream_chunk = stall / CHUNK_BEATS;
    stream_heads = 0;
    stream_rise = 1'b0;
    stream_open = 1'b0;

    env.slave_knobs[stuck].wready_drop_beat = stall % CHUNK_BEATS;
    env.slave_knobs[stuck].wready_drop_skip = stall / CHUNK_BEATS;
    env.slave_knobs[stuck].wready_drop_cycles = 0;
    write = make_txn(a, 1'b1, round % 4, slice_addr(a, stuck, 1024 * round), beats - 1);
    write.expect_mask = hold ? MASK_SLVERR : MASK_OKAY | MASK_SLVERR;
    write.not_before = cycle;
    env.stalled_write[stuck] = write;
    env.stalled_beat[stuck] = stall;
    env.issue(write);

    // Poll ISOLATION back to back, so that WREADY can rise within a few cycles of isolation
    start = cycle;
    do begin
      ni_read(stuck, NI_REG_ISOLATION, isolation);
    end while (!isolation[0] && cycle - start < 2000);
    $display("cycle %0d: %0d-beat write stalled at beat %0d, ISOLATION 0x%0h", cycle, beats, stall,
             isolation);
    if (isolation[3:0] != {ISO_WREADY, 1'b1}) begin
      fail($sformatf(
           "ISOLATION of tile %0d reads 0x%0h with WREADY held low at beat %0d, expected 0x%0h",
           stuck,
           isolation,
           stall,
           {
             ISO_WREADY, 1'b1
           }
           ));
    end

    // Raise WREADY at once, or only after the write's timeout answer
    if (hold) wait_answer(write);
    env.slave_knobs[stuck].wready_drop_beat = -1;
    wait_answer(write);
    chunk = write.chunks[stall/CHUNK_BEATS];
    start = cycle;
    while (!chunk.done && cycle - start < 2000) @(posedge clk);
    if (!chunk.done) begin
      fail(
          $sformatf(
          "the started W burst of chunk %0d of %s was never finished", chunk.index, write.describe()
          ));
    end
    $display("cycle %0d: write answered %s, stalled chunk finished at the slave in cycle %0d",
             cycle, resp_name(write.resp), chunk.done_cycle);

    // Tell whether the stalled chunk's packet was still being taken when isolation began
    if (!stream_rise) fail($sformatf("irq_o of tile %0d did not rise for the isolation", stuck));
    streamed = stream_open;
    $display("cycle %0d: irq_o rose, packet of chunk %0d %s", stream_rise_cycle, stream_chunk,
             streamed ? "still being taken" : "taken in full");

    // Wait for every chunk that reached the slave, so that all cleared beats are counted
    start = cycle;
    do begin
      open = 1'b0;
      foreach (write.chunks[index]) begin
        if (write.chunks[index].seen && !write.chunks[index].done) open = 1'b1;
      end
      @(posedge clk);
    end while (open && cycle - start < 2000);

    // Expect SLVERR once a beat after the held one reached the slave with cleared strobes, and
    // otherwise the slave's own answer unless the target answered the write itself
    ni_read(stuck, NI_REG_TGT_TIMEOUTS, timeouts);
    ni_read(stuck, NI_REG_ISOLATED_REQS, isolated);
    if (env.cleared_beats[stuck] != 0) begin
      expected = RESP_SLVERR;
      reason = $sformatf(
          "%0d beat%s after beat %0d reached the slave with WSTRB cleared, the first in cycle %0d",
          env.cleared_beats[stuck],
          (env.cleared_beats[stuck] == 1) ? "" : "s",
          stall,
          env.first_cleared_cycle[stuck]
      );
    end else if (timeouts != 0) begin
      expected = RESP_SLVERR;
      reason   = $sformatf("no strobes were cleared, TGT_TIMEOUTS counted %0d", timeouts);
    end else if (isolated != 0) begin
      expected = RESP_SLVERR;
      reason   = $sformatf("no strobes were cleared, ISOLATED_REQS counted %0d", isolated);
    end else begin
      expected = RESP_OKAY;
      foreach (write.chunks[index]) begin
        if (write.chunks[index].done && write.chunks[index].slave_resp != RESP_OKAY) begin
          expected = write.chunks[index].slave_resp;
        end
      end
      reason = $sformatf("no strobes were cleared and the slave answered %s", resp_name(expected));
    end
    $display("cycle %0d: expected %s, as %s", cycle, resp_name(expected), reason);
    if (write.resp != expected) begin
      observed = resp_name(write.resp);
      wanted   = resp_name(expected);
      fail($sformatf(
           "%s stalled at beat %0d answered %s in cycle %0d, expected %s, as %s",
           write.describe(),
           stall,
           observed,
           write.answer_cycle,
           wanted,
           reason
           ));
    end

    // End isolation by its register write, and clear the interrupt
    repeat (20) @(posedge clk);
    ni_expect(stuck, NI_REG_ISOLATION, {28'h0, ISO_WREADY, 1'b1}, 32'hF, "ISOLATION");
    ni_write(stuck, NI_REG_ISOLATION, 1);
    ni_expect(stuck, NI_REG_ISOLATION, 0, 32'hF, "ISOLATION after the write");
    ni_write(stuck, NI_REG_IRQ_STATUS, '1);
    repeat (2) @(posedge clk);
    if (irq[stuck]) fail($sformatf("irq_o of tile %0d high after IRQ_STATUS was cleared", stuck));
    env.stalled_write[stuck] = null;
    stream_tile              = -1;
  endtask

  task automatic test_isolation_wready_last();
    int unsigned a = 0;
    int unsigned stuck = TILES - 1;
    int unsigned round = 0;
    int unsigned lengths           [$];
    int unsigned stalls            [$];
    bit          must_stream       [$];
    bit          streamed;
    boot();
    random_knobs(1);
    ni_write(stuck, NI_REG_PRESCALE, 3);
    ni_write(stuck, NI_REG_TGT_TIMEOUT, 3);
    ni_write(stuck, NI_REG_IRQ_ENABLE, 4);
    env.timeouts_possible = 1'b1;

    // Every beat of an 8-beat write, then the first and the last chunk of a 40-beat write, and
    // an early beat of a 40-beat write whose packet is still being taken when isolation begins
    for (int unsigned beat = 0; beat < 8; beat++) begin
      lengths.push_back(8);
      stalls.push_back(beat);
      must_stream.push_back(1'b0);
    end
    lengths.push_back(40);
    stalls.push_back(9);
    must_stream.push_back(1'b0);
    lengths.push_back(40);
    stalls.push_back(35);
    must_stream.push_back(1'b0);
    lengths.push_back(40);
    stalls.push_back(1);
    must_stream.push_back(1'b1);
    for (int unsigned hold = 0; hold < 2; hold++) begin
      foreach (lengths[index]) begin
        stalled_write_round(a, stuck, lengths[index], stalls[index], hold, round, streamed);
        if (must_stream[index] && !streamed) begin
          fail($sformatf(
               "the packet of the %0d-beat write stalled at beat %0d was taken before isolation",
               lengths[index],
               stalls[index]
               ));
        end
        round++;
      end
    end
  endtask

  // An APB access whose setup phase falls in the first cycle after reset, with its own reset
  bit first_setup;

  always @(posedge clk) begin
    if (rst_n && cycle == release_cycle) first_setup <= psel && !penable;
  end

  task automatic first_access(input string what, input bit write,
                              input logic [AXI_APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                              input int unsigned max_waits, output logic [31:0] rdata);
    logic        error;
    int unsigned waits;
    start_reset(5);
    ack_expected = retire_req;
    disabled     = formation(harvest | retire_req);
    expect_disabled();
    first_setup = 1'b0;
    release_reset();
    u_apb.access(write, addr, wdata, 4'hF, rdata, error, waits);
    $display("cycle %0d: %s %s of 0x%06h after reset: %0d wait states, pslverr %0b, data 0x%08h",
             cycle, what, write ? "write" : "read", addr, waits, error, rdata);
    if (!first_setup)
      fail($sformatf("%s: the setup phase missed the first cycle after reset", what));
    if (error) fail($sformatf("%s: pslverr on the first access after reset", what));
    if (waits > max_waits) begin
      fail($sformatf(
           "%s: the first access after reset took %0d wait states, expected at most %0d",
           what,
           waits,
           max_waits
           ));
    end
    wait_boot();
    check_disabled("boot");
  endtask

  task automatic first_read(input string what, input logic [AXI_APB_ADDR_W-1:0] addr,
                            input int unsigned max_waits, input logic [31:0] value,
                            input logic [31:0] mask);
    logic [31:0] rdata;
    first_access(what, 1'b0, addr, '0, max_waits, rdata);
    if ((rdata & mask) !== (value & mask)) begin
      fail($sformatf(
           "%s reads 0x%08h in the first cycle after reset, expected 0x%08h under mask 0x%08h",
           what,
           rdata,
           value,
           mask
           ));
    end
  endtask

  task automatic first_write(input string what, input logic [AXI_APB_ADDR_W-1:0] addr,
                             input int unsigned max_waits, input logic [31:0] value,
                             input logic [31:0] mask);
    logic [31:0] rdata;
    first_access(what, 1'b1, addr, value, max_waits, rdata);
    apb_access(1'b0, addr, '0, rdata);
    if ((rdata & mask) !== (value & mask)) begin
      fail($sformatf(
           "%s reads 0x%08h after a write of 0x%08h in the first cycle after reset (mask 0x%08h)",
           what,
           rdata,
           value,
           mask
           ));
    end
  endtask

  // Every window, with the wait states of a boot-time access plus a margin that covers the reset
  // synchronizers of the top and of the meshes
  localparam int unsigned SYNC_MARGIN = 8;

  task automatic test_reset_first_access();
    int unsigned far = TILES - 1;
    int unsigned ni_waits = 1 + SYNC_MARGIN;
    int unsigned global_waits = SYNC_MARGIN;
    int unsigned near_waits = 5 + SYNC_MARGIN;
    int unsigned far_waits = 2 * ((COLS - 1) + (ROWS - 1)) + 5 + SYNC_MARGIN;
    logic [31:0] build = {
      1'b0, 4'(ID_W), 5'(TGT_READ_BLOCKS), 4'(W_BLOCKS), 6'(TGT_SLOTS), 6'(ROB_BLOCKS), 6'(NI_SLOTS)
    };
    logic [31:0] build0 = {11'h0, 5'(FIFO_DEPTH), 3'h0, 5'(ROWS), 3'h0, 5'(COLS)};
    first_read("interface 0 BUILD", ni_reg(0, NI_REG_BUILD), ni_waits, build, 32'h7FFF_FFFF);
    first_read("interface BUILD of the far tile", ni_reg(far, NI_REG_BUILD), ni_waits, build,
               32'h7FFF_FFFF);
    first_write("interface 0 PRESCALE", ni_reg(0, NI_REG_PRESCALE), ni_waits, 32'h5A3C, 32'hFFFF);
    first_write("interface INIT_TIMEOUT of the far tile", ni_reg(far, NI_REG_INIT_TIMEOUT),
                ni_waits, 32'hA5C3, 32'hFFFF);
    for (int unsigned mesh = 0; mesh < 2; mesh++) begin
      string name = mesh ? "response mesh" : "request mesh";
      first_read({name, " router 0 CTRL"}, mesh_router(mesh, 0, REG_CTRL), near_waits, 0, 32'h3);
      first_read({name, " far router CTRL"}, mesh_router(mesh, far, REG_CTRL), far_waits, 0, 32'h3);
      first_write({name, " far router CTRL"}, mesh_router(mesh, far, REG_CTRL), far_waits, 32'h2,
                  32'h3);
      first_read({name, " ID"}, mesh_global(mesh, REG_ID), global_waits, 32'h424B_0100, '1);
      first_read({name, " BUILD0"}, mesh_global(mesh, REG_BUILD0), global_waits, build0,
                 32'h001F_1F1F);
      first_write({name, " SCRATCH"}, mesh_global(mesh, REG_SCRATCH), global_waits, 32'hC35A_A53C,
                  '1);
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    watchdog     = 3000000;
    stall_limit  = 20000;
    transactions = 0;
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("STALL=%d", stall_limit));
    void'($value$plusargs("TXNS=%d", transactions));
    env = new(COLS, ROWS, DATA_W, ADDR_W, ID_W, TILE_SHIFT);
    load_sets();
    rst_n             = 1'b1;
    harvest           = '0;
    retire_req        = '0;
    ack_expected      = '0;
    disabled          = '0;
    check_counters    = 1'b1;
    check_idle        = 1'b1;
    check_no_timeouts = 1'b0;
    $display("test %s on %0dx%0d, DATA_W %0d, FLIT_W %0d, ID_W %0d, NI_SLOTS %0d, stall bound %0d",
             test_name, COLS, ROWS, DATA_W, FLIT_W, ID_W, NI_SLOTS, stall_limit);

    // Assert reset with a falling edge, so it acts before the first clock edge from any start
    #1;
    rst_n = 1'b0;

    case (test_name)
      "random":                  test_random(transactions ? transactions : 60);
      "smoke":                   test_random(transactions ? transactions : 4);
      "exclusive":               test_exclusive();
      "same_id":                 test_same_id(transactions ? transactions : 40);
      "refusals":                test_refusals();
      "init_timeout":            test_init_timeout();
      "tgt_timeout":             test_tgt_timeout();
      "isolation_wready":        test_isolation_wready();
      "isolation_full":          test_isolation_full();
      "retire_load":             test_retire_load(transactions ? transactions : 120);
      "fault_cut":               test_fault_cut(transactions ? transactions : 60);
      "reset_mid_traffic":       test_reset_mid_traffic(transactions ? transactions : 40);
      "n1_local_order":          test_n1_local_order();
      "n2_w_after_read":         test_n2_w_after_read(24);
      "n2_w_pause_retire":       test_n2_w_pause_retire();
      "n3_never_read_retire":    test_n3_retire_misbehaving(1);
      "n3_wready_drop_retire":   test_n3_retire_misbehaving(0);
      "n3_retire_short_timeout": test_n3_retire_short_timeout(transactions ? transactions : 150);
      "n4_extremes":             test_n4_extremes(12);
      "n5_late_completions":     test_n5_late_completions();
      "n5_long_narrow":          test_n5_long_narrow();
      "ce1_release_echo":        test_ce1_release_echo(80);
      "ce2_two_generations":     test_two_generations(0, 6);
      "ce3_timed_out_read":      test_ce3_timed_out_read(12);
      "w1_reuse":                test_w1_reuse();
      "pick1_read_tail":         test_pick1_read_tail(40);
      "pick2_late_tag":          test_two_generations(1, 12);
      "retire1_busy_master":     test_retire1_busy_master();
      "ce4_release_ingress":     test_ce4_release_ingress();
      "release_refused":         test_release_refused();
      "tgt_timer_queue":         test_tgt_timer_queue(0);
      "tgt_timer_epoch":         test_tgt_timer_queue(1);
      "ni_registers":            test_ni_registers();
      "perf_latency":            test_perf_latency();
      "perf_bandwidth_read":     test_perf_bandwidth(0);
      "perf_bandwidth_write":    test_perf_bandwidth(1);
      "perf_retire_load":        test_perf_retire_load();
      "perf_all_to_all":         test_perf_all_to_all(transactions ? transactions : 60);
      "timeout_queued_read":     test_timeout_queued_read();
      "isolation_wready_last":   test_isolation_wready_last();
      "reset_first_access":      test_reset_first_access();
      default:                   fail($sformatf("unknown test %s", test_name));
    endcase

    final_checks();
    env.summary();
    $display("%0d cycles, %0d APB accesses", cycle, u_apb.accesses);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
    end
    $finish;
  end

endmodule
