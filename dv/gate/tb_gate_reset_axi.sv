// AXI top netlist reset check

module tb_gate_reset_axi
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter int unsigned COLS   = 2,
  parameter int unsigned ROWS   = 2,
  parameter int unsigned DATA_W = 64,
  parameter int unsigned FLIT_W = 72
);

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned ID_W = 6;
  localparam int unsigned EXT_ID_W = EXT_ID_PREFIX_W + ID_W;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 400;
  localparam int unsigned MAX_WAIT = 1000;
  localparam int unsigned READS = 4;
  localparam int unsigned WINDOW_SHIFT = AXI_APB_ADDR_W - 2;
  localparam logic [1:0] SEL_UNMAPPED = 2'd3;

  logic                                               clk;
  logic                                               rst_n;

  logic        [         TILES-1:0]                   s_awvalid;
  logic        [         TILES-1:0]                   s_awready;
  logic        [         TILES-1:0][        ID_W-1:0] s_awid;
  logic        [         TILES-1:0][      ADDR_W-1:0] s_awaddr;
  logic        [         TILES-1:0][   AXI_LEN_W-1:0] s_awlen;
  logic        [         TILES-1:0][  AXI_SIZE_W-1:0] s_awsize;
  logic        [         TILES-1:0][ AXI_BURST_W-1:0] s_awburst;
  logic        [         TILES-1:0]                   s_awlock;
  logic        [         TILES-1:0][ AXI_CACHE_W-1:0] s_awcache;
  logic        [         TILES-1:0][  AXI_PROT_W-1:0] s_awprot;
  logic        [         TILES-1:0][   AXI_QOS_W-1:0] s_awqos;
  logic        [         TILES-1:0][AXI_REGION_W-1:0] s_awregion;
  logic        [         TILES-1:0]                   s_wvalid;
  logic        [         TILES-1:0]                   s_wready;
  logic        [         TILES-1:0][      DATA_W-1:0] s_wdata;
  logic        [         TILES-1:0][    DATA_W/8-1:0] s_wstrb;
  logic        [         TILES-1:0]                   s_wlast;
  logic        [         TILES-1:0]                   s_bvalid;
  logic        [         TILES-1:0]                   s_bready;
  logic        [         TILES-1:0][        ID_W-1:0] s_bid;
  logic        [         TILES-1:0][  AXI_RESP_W-1:0] s_bresp;
  logic        [         TILES-1:0]                   s_arvalid;
  logic        [         TILES-1:0]                   s_arready;
  logic        [         TILES-1:0][        ID_W-1:0] s_arid;
  logic        [         TILES-1:0][      ADDR_W-1:0] s_araddr;
  logic        [         TILES-1:0][   AXI_LEN_W-1:0] s_arlen;
  logic        [         TILES-1:0][  AXI_SIZE_W-1:0] s_arsize;
  logic        [         TILES-1:0][ AXI_BURST_W-1:0] s_arburst;
  logic        [         TILES-1:0]                   s_arlock;
  logic        [         TILES-1:0][ AXI_CACHE_W-1:0] s_arcache;
  logic        [         TILES-1:0][  AXI_PROT_W-1:0] s_arprot;
  logic        [         TILES-1:0][   AXI_QOS_W-1:0] s_arqos;
  logic        [         TILES-1:0][AXI_REGION_W-1:0] s_arregion;
  logic        [         TILES-1:0]                   s_rvalid;
  logic        [         TILES-1:0]                   s_rready;
  logic        [         TILES-1:0][        ID_W-1:0] s_rid;
  logic        [         TILES-1:0][      DATA_W-1:0] s_rdata;
  logic        [         TILES-1:0][  AXI_RESP_W-1:0] s_rresp;
  logic        [         TILES-1:0]                   s_rlast;

  logic        [         TILES-1:0]                   m_awvalid;
  logic        [         TILES-1:0]                   m_awready;
  logic        [         TILES-1:0][    EXT_ID_W-1:0] m_awid;
  logic        [         TILES-1:0][      ADDR_W-1:0] m_awaddr;
  logic        [         TILES-1:0][   AXI_LEN_W-1:0] m_awlen;
  logic        [         TILES-1:0][  AXI_SIZE_W-1:0] m_awsize;
  logic        [         TILES-1:0][ AXI_BURST_W-1:0] m_awburst;
  logic        [         TILES-1:0]                   m_awlock;
  logic        [         TILES-1:0][ AXI_CACHE_W-1:0] m_awcache;
  logic        [         TILES-1:0][  AXI_PROT_W-1:0] m_awprot;
  logic        [         TILES-1:0][   AXI_QOS_W-1:0] m_awqos;
  logic        [         TILES-1:0][AXI_REGION_W-1:0] m_awregion;
  logic        [         TILES-1:0]                   m_wvalid;
  logic        [         TILES-1:0]                   m_wready;
  logic        [         TILES-1:0][      DATA_W-1:0] m_wdata;
  logic        [         TILES-1:0][    DATA_W/8-1:0] m_wstrb;
  logic        [         TILES-1:0]                   m_wlast;
  logic        [         TILES-1:0]                   m_bvalid;
  logic        [         TILES-1:0]                   m_bready;
  logic        [         TILES-1:0][    EXT_ID_W-1:0] m_bid;
  logic        [         TILES-1:0][  AXI_RESP_W-1:0] m_bresp;
  logic        [         TILES-1:0]                   m_arvalid;
  logic        [         TILES-1:0]                   m_arready;
  logic        [         TILES-1:0][    EXT_ID_W-1:0] m_arid;
  logic        [         TILES-1:0][      ADDR_W-1:0] m_araddr;
  logic        [         TILES-1:0][   AXI_LEN_W-1:0] m_arlen;
  logic        [         TILES-1:0][  AXI_SIZE_W-1:0] m_arsize;
  logic        [         TILES-1:0][ AXI_BURST_W-1:0] m_arburst;
  logic        [         TILES-1:0]                   m_arlock;
  logic        [         TILES-1:0][ AXI_CACHE_W-1:0] m_arcache;
  logic        [         TILES-1:0][  AXI_PROT_W-1:0] m_arprot;
  logic        [         TILES-1:0][   AXI_QOS_W-1:0] m_arqos;
  logic        [         TILES-1:0][AXI_REGION_W-1:0] m_arregion;
  logic        [         TILES-1:0]                   m_rvalid;
  logic        [         TILES-1:0]                   m_rready;
  logic        [         TILES-1:0][    EXT_ID_W-1:0] m_rid;
  logic        [         TILES-1:0][      DATA_W-1:0] m_rdata;
  logic        [         TILES-1:0][  AXI_RESP_W-1:0] m_rresp;
  logic        [         TILES-1:0]                   m_rlast;

  logic        [         TILES-1:0]                   harvest;
  logic        [         TILES-1:0]                   retire_req;
  logic        [         TILES-1:0]                   retire_ack;
  logic        [         TILES-1:0]                   irq;
  logic        [AXI_APB_ADDR_W-1:0]                   paddr;
  logic                                               psel;
  logic                                               penable;
  logic                                               pwrite;
  logic        [    APB_DATA_W-1:0]                   pwdata;
  logic        [  APB_DATA_W/8-1:0]                   pstrb;
  logic        [               2:0]                   pprot;
  logic        [    APB_DATA_W-1:0]                   prdata;
  logic                                               pready;
  logic                                               pslverr;

  bit                                                 checking;
  int unsigned                                        errors;
  int unsigned                                        checked_cycles;

  bk_axi_noc #(
    .COLS  (COLS),
    .ROWS  (ROWS),
    .DATA_W(DATA_W),
    .FLIT_W(FLIT_W)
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

  // Run the clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Report an unknown bit of an output
  function automatic void flag(string name, int unsigned tile, logic value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20)
        $error("cycle %0d after reset: %s[%0d] is unknown", checked_cycles, name, tile);
    end
  endfunction

  // Check every control output, and payloads only where their valid is set
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        flag("s_awready_o", tile, s_awready[tile]);
        flag("s_wready_o", tile, s_wready[tile]);
        flag("s_bvalid_o", tile, s_bvalid[tile]);
        flag("s_arready_o", tile, s_arready[tile]);
        flag("s_rvalid_o", tile, s_rvalid[tile]);
        flag("m_awvalid_o", tile, m_awvalid[tile]);
        flag("m_wvalid_o", tile, m_wvalid[tile]);
        flag("m_bready_o", tile, m_bready[tile]);
        flag("m_arvalid_o", tile, m_arvalid[tile]);
        flag("m_rready_o", tile, m_rready[tile]);
        flag("retire_ack_o", tile, retire_ack[tile]);
        flag("irq_o", tile, irq[tile]);
        if (s_bvalid[tile] === 1'b1) flag("s_b payload", tile, ^{s_bid[tile], s_bresp[tile]});
        if (s_rvalid[tile] === 1'b1) begin
          flag("s_r payload", tile, ^{s_rid[tile], s_rdata[tile], s_rresp[tile], s_rlast[tile]});
        end
        if (m_awvalid[tile] === 1'b1) flag("m_aw payload", tile, ^{m_awid[tile], m_awaddr[tile]});
        if (m_wvalid[tile] === 1'b1) flag("m_w payload", tile, ^{m_wdata[tile], m_wlast[tile]});
        if (m_arvalid[tile] === 1'b1) flag("m_ar payload", tile, ^{m_arid[tile], m_araddr[tile]});
      end
      flag("pready_o", 0, pready);
      if (psel && penable && pready === 1'b1) begin
        flag("pslverr_o", 0, pslverr);
        if (!pwrite) flag("prdata_o", 0, ^prdata);
      end
    end
  end

  // Read one word over APB and wait for its completion
  task automatic apb_read(input logic [AXI_APB_ADDR_W-1:0] addr);
    int unsigned                  waits;
    logic        [APB_DATA_W-1:0] data;
    logic                         error;
    @(negedge clk);
    paddr   = addr;
    pwrite  = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (pready !== 1'b1) begin
      @(negedge clk);
      if (++waits == MAX_WAIT) begin
        errors++;
        $error("APB read of 0x%06h never completed", addr);
        break;
      end
    end
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    $display("cycle %0d after reset: APB read of 0x%06h gave 0x%08h, error %b", checked_cycles,
             addr, data, error);
  endtask

  initial begin
    // Hold every input at a known idle value from the start
    rst_n      = 1'b0;
    s_awvalid  = '0;
    s_awid     = '0;
    s_awaddr   = '0;
    s_awlen    = '0;
    s_awsize   = '0;
    s_awburst  = '0;
    s_awlock   = '0;
    s_awcache  = '0;
    s_awprot   = '0;
    s_awqos    = '0;
    s_awregion = '0;
    s_wvalid   = '0;
    s_wdata    = '0;
    s_wstrb    = '0;
    s_wlast    = '0;
    s_bready   = '1;
    s_arvalid  = '0;
    s_arid     = '0;
    s_araddr   = '0;
    s_arlen    = '0;
    s_arsize   = '0;
    s_arburst  = '0;
    s_arlock   = '0;
    s_arcache  = '0;
    s_arprot   = '0;
    s_arqos    = '0;
    s_arregion = '0;
    s_rready   = '1;
    m_awready  = '1;
    m_wready   = '1;
    m_bvalid   = '0;
    m_bid      = '0;
    m_bresp    = '0;
    m_arready  = '1;
    m_rvalid   = '0;
    m_rid      = '0;
    m_rdata    = '0;
    m_rresp    = '0;
    m_rlast    = '0;
    harvest    = '0;
    retire_req = '0;
    paddr      = '0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    pwdata     = '0;
    pstrb      = '0;
    pprot      = '0;
    checking   = 1'b0;
    errors     = 0;

    // Release the reset and check from the next edge on
    $display("tb_gate_reset_axi: %0dx%0d AXI top, reset for %0d cycles", COLS, ROWS, RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n    = 1'b1;
    checking = 1'b1;

    // Read the first words of both mesh windows and of every interface window
    repeat (CHECK_CYCLES / 2) @(negedge clk);
    for (int unsigned word = 0; word < READS; word++) begin
      apb_read(AXI_APB_ADDR_W'((AXI_SEL_REQ_MESH << WINDOW_SHIFT) | (word << 2)));
      apb_read(AXI_APB_ADDR_W'((AXI_SEL_RSP_MESH << WINDOW_SHIFT) | (word << 2)));
    end
    for (int unsigned y = 0; y < ROWS; y++) begin
      for (int unsigned x = 0; x < COLS; x++) begin
        for (int unsigned word = 0; word < READS; word++) begin
          apb_read(
              AXI_APB_ADDR_W'((AXI_SEL_NI << WINDOW_SHIFT) |
                                   (y << (NI_OFFSET_W + COORD_W)) | (x << NI_OFFSET_W) |
                                   (word << 2)));
        end
      end
    end
    apb_read(AXI_APB_ADDR_W'(SEL_UNMAPPED << WINDOW_SHIFT));
    repeat (CHECK_CYCLES / 2) @(negedge clk);

    if (errors != 0) $fatal(1, "FAIL tb_gate_reset_axi: %0d unknown outputs", errors);
    $display("tb_gate_reset_axi: %0d cycles checked after reset", checked_cycles);
    $display("PASS tb_gate_reset_axi");
    $finish;
  end

endmodule
