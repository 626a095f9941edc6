// RAM wrapper unit testbench

module tb_ram;

  // Flop builds up to 4,096 bits, macro builds above
  localparam int unsigned SIZES = 13;
  localparam int unsigned WIDTHS[SIZES] = '{
      64,
      72,
      64,
      40,
      288,
      290,
      300,
      258,
      66,
      258,
      258,
      100,
      66
  };
  localparam int unsigned DEPTHS[SIZES] = '{
      16,
      32,
      64,
      100,
      32,
      32,
      16,
      64,
      100,
      256,
      512,
      48,
      300
  };
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MAX_REPORTS = 20;

  logic                    clk;
  logic                    rst_n;
  int unsigned             cycles;
  int unsigned             errors;
  logic        [SIZES-1:0] done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    $display("tb_ram: %0d sizes, %0d random cycles each", SIZES, cycles);
    errors = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  end

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int unsigned WIDTH = WIDTHS[size];
    localparam int unsigned DEPTH = DEPTHS[size];
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int unsigned WORDS_32 = (WIDTH + 31) / 32;

    logic              we;
    logic [ADDR_W-1:0] waddr;
    logic [ WIDTH-1:0] wdata;
    logic              re;
    logic [ADDR_W-1:0] raddr;
    logic [ WIDTH-1:0] rdata;

    bk_ram #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
    ) u_ram (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
    );

    logic        [WIDTH-1:0] model      [DEPTH];
    logic        [WIDTH-1:0] expected;
    int unsigned             reads;
    int unsigned             holds;
    int unsigned             collisions;

    function automatic logic [WIDTH-1:0] random_word();
      logic [WORDS_32*32-1:0] word;
      for (int i = 0; i < WORDS_32; i++) word[32*i+:32] = $urandom();
      return word[WIDTH-1:0];
    endfunction

    // Compare the read port with the word expected after the last edge
    function automatic void check(string phase);
      if (rdata !== expected) begin
        errors++;
        if (errors <= MAX_REPORTS) begin
          $display("FAIL %0dx%0d %s: read %h, expected %h", WIDTH, DEPTH, phase, rdata, expected);
        end
      end
    endfunction

    initial begin
      int unsigned collide_percent;

      we         = 1'b0;
      re         = 1'b0;
      waddr      = '0;
      raddr      = '0;
      wdata      = '0;
      reads      = 0;
      holds      = 0;
      collisions = 0;
      done[size] = 1'b0;
      @(posedge rst_n);

      // Fill every word, reading the word before it at the same time
      for (int unsigned address = 0; address < DEPTH; address++) begin
        @(negedge clk);
        we    = 1'b1;
        waddr = ADDR_W'(address);
        wdata = random_word();
        re    = address > 0;
        raddr = ADDR_W'(address - 1);
        @(posedge clk);
        model[address] = wdata;
        #1;
        if (re) begin
          expected = model[address-1];
          check("fill");
          reads++;
        end
      end

      // Read and write at random, sometimes the same word in one cycle
      for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
        @(negedge clk);
        collide_percent = (cycle / 1000) % 2 == 0 ? 20 : 0;
        we = $urandom_range(99, 0) < 50;
        re = $urandom_range(99, 0) < 60;
        waddr = ADDR_W'($urandom_range(DEPTH - 1, 0));
        wdata = random_word();
        raddr = $urandom_range(99, 0) < collide_percent ? waddr :
            ADDR_W'($urandom_range(DEPTH - 1, 0));
        if (re) expected = model[raddr];
        if (we && re && waddr == raddr) collisions++;
        if (re) reads++;
        else holds++;
        @(posedge clk);
        if (we) model[waddr] = wdata;
        #1;
        check(re ? "read" : "hold");
      end

      @(negedge clk);
      we = 1'b0;
      re = 1'b0;
      $display(
          "tb_ram: %0dx%0d (%s): %0d reads, %0d holds, %0d reads of the word written at the same edge",
          WIDTH, DEPTH, WIDTH * DEPTH <= FLOP_MAX_BITS ? "flops" : "macros", reads, holds,
          collisions);
      if (collisions == 0) begin
        errors++;
        $display("FAIL %0dx%0d: no read of the word written at the same edge", WIDTH, DEPTH);
      end
      done[size] = 1'b1;
    end
  end

  initial begin
    @(posedge rst_n);
    wait (&done);
    if (errors == 0) $display("PASS tb_ram");
    else $error("FAIL tb_ram: %0d errors", errors);
    $finish;
  end

endmodule
