// AXI4 top smoke testbench

module tb_axi_smoke;
  import bk_pkg::*;
  import bk_axi_pkg::*;

  localparam int unsigned COLS = 2;
  localparam int unsigned ROWS = 2;
  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned FLIT_W = 72;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned ID_W = 6;
  localparam int unsigned TILE_SHIFT = 28;
  localparam int unsigned EXT_ID_W = EXT_ID_PREFIX_W + ID_W;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEATS = 2;
  localparam int unsigned SOURCE = 0;
  localparam int unsigned TARGET = 3;
  localparam int unsigned TIMEOUT = 20000;

  // Mesh global ID register and the interface build register at the defaults
  localparam logic [APB_DATA_W-1:0] MESH_ID = 32'h424B_0100;
  localparam logic [APB_DATA_W-1:0] NI_BUILD = 32'(16 | (16 << 6) | (16 << 12) | (2 << 18) |
                                                  (4 << 22) | (ID_W << 27));

  logic                                        clk;
  logic                                        rst_n;

  // Slave ports
  logic [         TILES-1:0]                   s_awvalid;
  logic [         TILES-1:0]                   s_awready;
  logic [         TILES-1:0][        ID_W-1:0] s_awid;
  logic [         TILES-1:0][      ADDR_W-1:0] s_awaddr;
  logic [         TILES-1:0][   AXI_LEN_W-1:0] s_awlen;
  logic [         TILES-1:0][  AXI_SIZE_W-1:0] s_awsize;
  logic [         TILES-1:0][ AXI_BURST_W-1:0] s_awburst;
  logic [         TILES-1:0]                   s_awlock;
  logic [         TILES-1:0][ AXI_CACHE_W-1:0] s_awcache;
  logic [         TILES-1:0][  AXI_PROT_W-1:0] s_awprot;
  logic [         TILES-1:0][   AXI_QOS_W-1:0] s_awqos;
  logic [         TILES-1:0][AXI_REGION_W-1:0] s_awregion;
  logic [         TILES-1:0]                   s_wvalid;
  logic [         TILES-1:0]                   s_wready;
  logic [         TILES-1:0][      DATA_W-1:0] s_wdata;
  logic [         TILES-1:0][      STRB_W-1:0] s_wstrb;
  logic [         TILES-1:0]                   s_wlast;
  logic [         TILES-1:0]                   s_bvalid;
  logic [         TILES-1:0]                   s_bready;
  logic [         TILES-1:0][        ID_W-1:0] s_bid;
  logic [         TILES-1:0][  AXI_RESP_W-1:0] s_bresp;
  logic [         TILES-1:0]                   s_arvalid;
  logic [         TILES-1:0]                   s_arready;
  logic [         TILES-1:0][        ID_W-1:0] s_arid;
  logic [         TILES-1:0][      ADDR_W-1:0] s_araddr;
  logic [         TILES-1:0][   AXI_LEN_W-1:0] s_arlen;
  logic [         TILES-1:0][  AXI_SIZE_W-1:0] s_arsize;
  logic [         TILES-1:0][ AXI_BURST_W-1:0] s_arburst;
  logic [         TILES-1:0]                   s_arlock;
  logic [         TILES-1:0][ AXI_CACHE_W-1:0] s_arcache;
  logic [         TILES-1:0][  AXI_PROT_W-1:0] s_arprot;
  logic [         TILES-1:0][   AXI_QOS_W-1:0] s_arqos;
  logic [         TILES-1:0][AXI_REGION_W-1:0] s_arregion;
  logic [         TILES-1:0]                   s_rvalid;
  logic [         TILES-1:0]                   s_rready;
  logic [         TILES-1:0][        ID_W-1:0] s_rid;
  logic [         TILES-1:0][      DATA_W-1:0] s_rdata;
  logic [         TILES-1:0][  AXI_RESP_W-1:0] s_rresp;
  logic [         TILES-1:0]                   s_rlast;

  // Master ports
  logic [         TILES-1:0]                   m_awvalid;
  logic [         TILES-1:0]                   m_awready;
  logic [         TILES-1:0][    EXT_ID_W-1:0] m_awid;
  logic [         TILES-1:0][      ADDR_W-1:0] m_awaddr;
  logic [         TILES-1:0][   AXI_LEN_W-1:0] m_awlen;
  logic [         TILES-1:0][  AXI_SIZE_W-1:0] m_awsize;
  logic [         TILES-1:0][ AXI_BURST_W-1:0] m_awburst;
  logic [         TILES-1:0]                   m_awlock;
  logic [         TILES-1:0][ AXI_CACHE_W-1:0] m_awcache;
  logic [         TILES-1:0][  AXI_PROT_W-1:0] m_awprot;
  logic [         TILES-1:0][   AXI_QOS_W-1:0] m_awqos;
  logic [         TILES-1:0][AXI_REGION_W-1:0] m_awregion;
  logic [         TILES-1:0]                   m_wvalid;
  logic [         TILES-1:0]                   m_wready;
  logic [         TILES-1:0][      DATA_W-1:0] m_wdata;
  logic [         TILES-1:0][      STRB_W-1:0] m_wstrb;
  logic [         TILES-1:0]                   m_wlast;
  logic [         TILES-1:0]                   m_bvalid;
  logic [         TILES-1:0]                   m_bready;
  logic [         TILES-1:0][    EXT_ID_W-1:0] m_bid;
  logic [         TILES-1:0][  AXI_RESP_W-1:0] m_bresp;
  logic [         TILES-1:0]                   m_arvalid;
  logic [         TILES-1:0]                   m_arready;
  logic [         TILES-1:0][    EXT_ID_W-1:0] m_arid;
  logic [         TILES-1:0][      ADDR_W-1:0] m_araddr;
  logic [         TILES-1:0][   AXI_LEN_W-1:0] m_arlen;
  logic [         TILES-1:0][  AXI_SIZE_W-1:0] m_arsize;
  logic [         TILES-1:0][ AXI_BURST_W-1:0] m_arburst;
  logic [         TILES-1:0]                   m_arlock;
  logic [         TILES-1:0][ AXI_CACHE_W-1:0] m_arcache;
  logic [         TILES-1:0][  AXI_PROT_W-1:0] m_arprot;
  logic [         TILES-1:0][   AXI_QOS_W-1:0] m_arqos;
  logic [         TILES-1:0][AXI_REGION_W-1:0] m_arregion;
  logic [         TILES-1:0]                   m_rvalid;
  logic [         TILES-1:0]                   m_rready;
  logic [         TILES-1:0][    EXT_ID_W-1:0] m_rid;
  logic [         TILES-1:0][      DATA_W-1:0] m_rdata;
  logic [         TILES-1:0][  AXI_RESP_W-1:0] m_rresp;
  logic [         TILES-1:0]                   m_rlast;

  logic [         TILES-1:0]                   harvest;
  logic [         TILES-1:0]                   retire_req;
  logic [         TILES-1:0]                   retire_ack;
  logic [         TILES-1:0]                   irq;

  logic [AXI_APB_ADDR_W-1:0]                   paddr;
  logic                                        psel;
  logic                                        penable;
  logic                                        pwrite;
  logic [    APB_DATA_W-1:0]                   pwdata;
  logic [  APB_DATA_W/8-1:0]                   pstrb;
  logic [               2:0]                   pprot;
  logic [    APB_DATA_W-1:0]                   prdata;
  logic                                        pready;
  logic                                        pslverr;

  bk_axi_noc #(
    .COLS      (COLS),
    .ROWS      (ROWS),
    .DATA_W    (DATA_W),
    .FLIT_W    (FLIT_W),
    .ADDR_W    (ADDR_W),
    .ID_W      (ID_W),
    .TILE_SHIFT(TILE_SHIFT)
  ) u_dut (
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

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors;
  int unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Give up on a hang
  initial begin
    cycle = 0;
    wait (cycle == TIMEOUT);
    $error("FAIL tb_axi_smoke: no end after %0d cycles", TIMEOUT);
    $finish;
  end

  // Memory slave on the target tile, one burst at a time
  logic [DATA_W-1:0] memory[logic [ADDR_W-1:0]];

  initial begin
    logic        [  ADDR_W-1:0] address;
    logic        [EXT_ID_W-1:0] id;
    int unsigned                beats;

    m_awready = '0;
    m_wready  = '0;
    m_bvalid  = '0;
    m_bid     = '0;
    m_bresp   = '0;
    m_arready = '0;
    m_rvalid  = '0;
    m_rid     = '0;
    m_rdata   = '0;
    m_rresp   = '0;
    m_rlast   = '0;
    @(posedge rst_n);

    forever begin
      @(negedge clk);
      m_awready[TARGET] = 1'b1;
      m_arready[TARGET] = 1'b1;
      @(posedge clk);
      if (m_awvalid[TARGET]) begin
        address = m_awaddr[TARGET];
        id      = m_awid[TARGET];
        beats   = int'(m_awlen[TARGET]) + 1;
        $display("tb_axi_smoke: slave AW id %h address %h, %0d beats", id, address, beats);
        if (id != {8'h00, ID_W'(5)} || m_awsize[TARGET] != AXI_SIZE_W'($clog2(
                STRB_W
            )) || m_awburst[TARGET] != BURST_INCR || m_awcache[TARGET] != 4'b0011) begin
          errors++;
          $display("FAIL slave AW id %h size %0d burst %0d cache %b", id, m_awsize[TARGET],
                   m_awburst[TARGET], m_awcache[TARGET]);
        end
        @(negedge clk);
        m_awready[TARGET] = 1'b0;
        m_arready[TARGET] = 1'b0;
        m_wready[TARGET]  = 1'b1;
        for (int beat = 0; beat < beats; beat++) begin
          do @(posedge clk); while (!m_wvalid[TARGET]);
          if (m_wstrb[TARGET] != '1) begin
            errors++;
            $display("FAIL slave W beat %0d strobes %b", beat, m_wstrb[TARGET]);
          end
          if (m_wlast[TARGET] != (beat == beats - 1)) begin
            errors++;
            $display("FAIL slave W beat %0d WLAST %b", beat, m_wlast[TARGET]);
          end
          memory[address+ADDR_W'(beat*STRB_W)] = m_wdata[TARGET];
        end
        @(negedge clk);
        m_wready[TARGET] = 1'b0;
        m_bvalid[TARGET] = 1'b1;
        m_bid[TARGET]    = id;
        m_bresp[TARGET]  = RESP_OKAY;
        do @(posedge clk); while (!m_bready[TARGET]);
        @(negedge clk);
        m_bvalid[TARGET] = 1'b0;
      end else if (m_arvalid[TARGET]) begin
        address = m_araddr[TARGET];
        id      = m_arid[TARGET];
        beats   = int'(m_arlen[TARGET]) + 1;
        $display("tb_axi_smoke: slave AR id %h address %h, %0d beats", id, address, beats);
        if (id != {8'h00, ID_W'(9)} || m_arsize[TARGET] != AXI_SIZE_W'($clog2(
                STRB_W
            )) || m_arburst[TARGET] != BURST_INCR || m_arcache[TARGET] != 4'b0011) begin
          errors++;
          $display("FAIL slave AR id %h size %0d burst %0d cache %b", id, m_arsize[TARGET],
                   m_arburst[TARGET], m_arcache[TARGET]);
        end
        @(negedge clk);
        m_awready[TARGET] = 1'b0;
        m_arready[TARGET] = 1'b0;
        for (int beat = 0; beat < beats; beat++) begin
          m_rvalid[TARGET] = 1'b1;
          m_rid[TARGET] = id;
          m_rdata[TARGET] = memory.exists(address + ADDR_W'(beat * STRB_W)) ?
              memory[address+ADDR_W'(beat*STRB_W)] : '0;
          m_rresp[TARGET] = RESP_OKAY;
          m_rlast[TARGET] = beat == beats - 1;
          do @(posedge clk); while (!m_rready[TARGET]);
          @(negedge clk);
        end
        m_rvalid[TARGET] = 1'b0;
        m_rlast[TARGET]  = 1'b0;
      end
    end
  end

  // No other tile's slave sees a request
  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < TILES; t++) begin
        if (t != TARGET && (m_awvalid[t] || m_wvalid[t] || m_arvalid[t])) begin
          errors++;
          $display("FAIL tile %0d slave port offered a request", t);
        end
      end
    end
  end

  // One APB transfer, returning the data and the error flag
  task automatic apb(input logic write, input logic [AXI_APB_ADDR_W-1:0] address,
                     input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] read_data,
                     output logic error, output int unsigned waits);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      waits++;
    end
    read_data = prdata;
    error     = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  function automatic logic [ADDR_W-1:0] tile_address(int unsigned tile, int unsigned offset);
    logic [ADDR_W-1:0] address;
    address                              = ADDR_W'(offset);
    address[TILE_SHIFT+:COORD_W]         = COORD_W'(tile % COLS);
    address[TILE_SHIFT+COORD_W+:COORD_W] = COORD_W'(tile / COLS);
    return address;
  endfunction

  logic [DATA_W-1:0] written[BEATS];

  initial begin
    logic        [APB_DATA_W-1:0] read_data;
    logic                         error;
    int unsigned                  waits;
    logic        [    ADDR_W-1:0] address;
    int unsigned                  start;

    errors     = 0;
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
    s_bready   = '0;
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
    s_rready   = '0;
    harvest    = '0;
    retire_req = '0;
    paddr      = '0;
    psel       = 1'b0;
    penable    = 1'b0;
    pwrite     = 1'b0;
    pwdata     = '0;
    pstrb      = '1;
    pprot      = '0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    $display("tb_axi_smoke: reset released at cycle %0d", cycle);

    // Read the windows while the meshes boot
    apb(1'b0, 22'h00_0000, '0, read_data, error, waits);
    $display("tb_axi_smoke: request mesh ID %h, %0d wait states", read_data, waits);
    if (error || read_data != MESH_ID) begin
      errors++;
      $display("FAIL request mesh ID read %h error %b", read_data, error);
    end
    apb(1'b0, 22'h10_0000, '0, read_data, error, waits);
    $display("tb_axi_smoke: response mesh ID %h, %0d wait states", read_data, waits);
    if (error || read_data != MESH_ID) begin
      errors++;
      $display("FAIL response mesh ID read %h error %b", read_data, error);
    end
    apb(1'b0,
        22'h20_0000 | 22'((TARGET / COLS) << 14) | 22'((TARGET % COLS) << 10) | 22'(NI_REG_BUILD),
        '0, read_data, error, waits);
    $display("tb_axi_smoke: tile %0d BUILD %h, %0d wait states", TARGET, read_data, waits);
    if (error || read_data != NI_BUILD || waits != 1) begin
      errors++;
      $display("FAIL tile %0d BUILD read %h error %b, expected %h with one wait state", TARGET,
               read_data, error, NI_BUILD);
    end
    apb(1'b0, 22'h20_0000 | 22'(COLS << 10), '0, read_data, error, waits);
    if (!error || waits != 1) begin
      errors++;
      $display("FAIL window of a tile outside the mesh: error %b, %0d wait states", error, waits);
    end
    apb(1'b0, 22'h30_0000, '0, read_data, error, waits);
    if (!error) begin
      errors++;
      $display("FAIL unmapped window answered without an error");
    end

    // Write 16 bytes from the source tile to the target tile
    address = tile_address(TARGET, 'h40);
    for (int beat = 0; beat < BEATS; beat++) begin
      written[beat] = {$urandom(), $urandom()};
    end
    start = cycle;
    @(negedge clk);
    s_awvalid[SOURCE] = 1'b1;
    s_awid[SOURCE]    = ID_W'(5);
    s_awaddr[SOURCE]  = address;
    s_awlen[SOURCE]   = AXI_LEN_W'(BEATS - 1);
    s_awsize[SOURCE]  = AXI_SIZE_W'($clog2(STRB_W));
    s_awburst[SOURCE] = BURST_INCR;
    s_awcache[SOURCE] = 4'b0011;
    do @(posedge clk); while (!s_awready[SOURCE]);
    @(negedge clk);
    s_awvalid[SOURCE] = 1'b0;
    for (int beat = 0; beat < BEATS; beat++) begin
      s_wvalid[SOURCE] = 1'b1;
      s_wdata[SOURCE]  = written[beat];
      s_wstrb[SOURCE]  = '1;
      s_wlast[SOURCE]  = beat == BEATS - 1;
      do @(posedge clk); while (!s_wready[SOURCE]);
      @(negedge clk);
    end
    s_wvalid[SOURCE] = 1'b0;
    s_wlast[SOURCE]  = 1'b0;
    s_bready[SOURCE] = 1'b1;
    do @(posedge clk); while (!s_bvalid[SOURCE]);
    $display("tb_axi_smoke: B id %0d resp %0d after %0d cycles", s_bid[SOURCE], s_bresp[SOURCE],
             cycle - start);
    if (s_bid[SOURCE] != ID_W'(5) || s_bresp[SOURCE] != RESP_OKAY) begin
      errors++;
      $display("FAIL B id %0d resp %0d", s_bid[SOURCE], s_bresp[SOURCE]);
    end
    @(negedge clk);
    s_bready[SOURCE]  = 1'b0;

    // Read the same 16 bytes back
    start             = cycle;
    s_arvalid[SOURCE] = 1'b1;
    s_arid[SOURCE]    = ID_W'(9);
    s_araddr[SOURCE]  = address;
    s_arlen[SOURCE]   = AXI_LEN_W'(BEATS - 1);
    s_arsize[SOURCE]  = AXI_SIZE_W'($clog2(STRB_W));
    s_arburst[SOURCE] = BURST_INCR;
    s_arcache[SOURCE] = 4'b0011;
    do @(posedge clk); while (!s_arready[SOURCE]);
    @(negedge clk);
    s_arvalid[SOURCE] = 1'b0;
    s_rready[SOURCE]  = 1'b1;
    for (int beat = 0; beat < BEATS; beat++) begin
      do @(posedge clk); while (!s_rvalid[SOURCE]);
      $display("tb_axi_smoke: R beat %0d data %h resp %0d last %b", beat, s_rdata[SOURCE],
               s_rresp[SOURCE], s_rlast[SOURCE]);
      if (s_rdata[SOURCE] != written[beat] || s_rid[SOURCE] != ID_W'(9) ||
          s_rresp[SOURCE] != RESP_OKAY || s_rlast[SOURCE] != (beat == BEATS - 1)) begin
        errors++;
        $display("FAIL R beat %0d: data %h id %0d resp %0d last %b, expected data %h", beat,
                 s_rdata[SOURCE], s_rid[SOURCE], s_rresp[SOURCE], s_rlast[SOURCE], written[beat]);
      end
    end
    @(negedge clk);
    s_rready[SOURCE] = 1'b0;
    $display("tb_axi_smoke: read done after %0d cycles", cycle - start);

    // The memory holds the data the slave was given
    for (int beat = 0; beat < BEATS; beat++) begin
      if (!memory.exists(
              address + ADDR_W'(beat * STRB_W)
          ) || memory[address+ADDR_W'(beat*STRB_W)] != written[beat]) begin
        errors++;
        $display("FAIL slave memory beat %0d does not hold the written data", beat);
      end
    end

    repeat (20) @(posedge clk);
    if (retire_ack != '0 || irq != '0) begin
      errors++;
      $display("FAIL retire_ack %b irq %b without a cause", retire_ack, irq);
    end

    // Retire the target tile through both meshes
    start = cycle;
    @(negedge clk);
    retire_req[TARGET] = 1'b1;
    do @(posedge clk); while (!retire_ack[TARGET]);
    $display("tb_axi_smoke: tile %0d retired after %0d cycles", TARGET, cycle - start);
    @(negedge clk);
    retire_req[TARGET] = 1'b0;

    // A write to the retired tile is refused by the request mesh
    s_awvalid[SOURCE]  = 1'b1;
    s_awid[SOURCE]     = ID_W'(7);
    do @(posedge clk); while (!s_awready[SOURCE]);
    @(negedge clk);
    s_awvalid[SOURCE] = 1'b0;
    for (int beat = 0; beat < BEATS; beat++) begin
      s_wvalid[SOURCE] = 1'b1;
      s_wlast[SOURCE]  = beat == BEATS - 1;
      do @(posedge clk); while (!s_wready[SOURCE]);
      @(negedge clk);
    end
    s_wvalid[SOURCE] = 1'b0;
    s_wlast[SOURCE]  = 1'b0;
    s_bready[SOURCE] = 1'b1;
    do @(posedge clk); while (!s_bvalid[SOURCE]);
    $display("tb_axi_smoke: B id %0d resp %0d from the retired tile", s_bid[SOURCE],
             s_bresp[SOURCE]);
    if (s_bid[SOURCE] != ID_W'(7) || s_bresp[SOURCE] != RESP_DECERR) begin
      errors++;
      $display("FAIL B id %0d resp %0d, expected DECERR", s_bid[SOURCE], s_bresp[SOURCE]);
    end
    @(negedge clk);
    s_bready[SOURCE] = 1'b0;
    repeat (20) @(posedge clk);
    if (retire_ack != TILES'(1 << TARGET)) begin
      errors++;
      $display("FAIL retire_ack %b after the retirement of tile %0d", retire_ack, TARGET);
    end

    if (errors == 0) $display("PASS tb_axi_smoke");
    else $error("FAIL tb_axi_smoke: %0d errors", errors);
    $finish;
  end

endmodule
