// RAM wrapper, one read and one write port

module bk_ram #(
  parameter  int unsigned WIDTH  = 64,
  parameter  int unsigned DEPTH  = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [ WIDTH-1:0] wdata_i,
  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [ WIDTH-1:0] rdata_o
);

  // Synthesis refuses inferred memories above this size
  localparam int unsigned FLOP_MAX_BITS = 4096;

  if (WIDTH < 1 || DEPTH < 1) begin : g_bad_size
    $error("bk_ram: WIDTH and DEPTH must be at least 1");
  end

  // A read of the address written at the same edge returns the old word in
  // both builds.
  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write the array
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Register the read word
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rdata_q <= '0;
      end else if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro
    // Tile the array from the 1R1W register files of the PDK: 32 words up to
    // DEPTH 32, and rows of 64 words beyond it. The one-port RAMs are left out
    // because a read and a write to one bank in the same cycle would need a
    // stall, which this port list lacks. The 128-word register file is left
    // out too, because its abstract puts the supply straps on M4 within
    // 24 nm of the data pins, and the router cannot reach those pins without
    // spacing violations.
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : 64;
    localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;

    logic [       PAD_W-1:0]            wdata_pad;
    logic [MACRO_ADDR_W-1:0]            macro_waddr;
    logic [MACRO_ADDR_W-1:0]            macro_raddr;
    logic [       ROW_W-1:0]            write_row;
    logic [       ROW_W-1:0]            read_row;
    logic [       ROW_W-1:0]            read_row_q;
    logic [   ROW_SLOTS-1:0][PAD_W-1:0] row_rdata;
    logic [       PAD_W-1:0]            read_word;

    assign wdata_pad = PAD_W'(wdata_i);

    // Split the addresses into row and word
    if (ROWS > 1) begin : g_rows
      assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
      assign write_row   = waddr_i[ADDR_W-1:MACRO_ADDR_W];
      assign read_row    = raddr_i[ADDR_W-1:MACRO_ADDR_W];
    end else if (ADDR_W == MACRO_ADDR_W) begin : g_one_row
      assign macro_waddr = waddr_i;
      assign macro_raddr = raddr_i;
      assign write_row   = '0;
      assign read_row    = '0;
    end else begin : g_short_addr
      assign macro_waddr = {(MACRO_ADDR_W - ADDR_W)'(0), waddr_i};
      assign macro_raddr = {(MACRO_ADDR_W - ADDR_W)'(0), raddr_i};
      assign write_row   = '0;
      assign read_row    = '0;
    end

    // Remember the row of the last read for the output mux
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (write_row == ROW_W'(row));
      assign row_re = re_i && (read_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        localparam int unsigned LSB = column * MACRO_WIDTH;

        if (MACRO_DEPTH == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[row][LSB+:MACRO_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[LSB+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_rf64
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[row][LSB+:MACRO_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[LSB+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Fill the row slots past the last row, so the mux stays within the array
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_no_row
      assign row_rdata[row] = '0;
    end

    // Each macro holds its output between reads, so the word of the last
    // read stays selected without a holding register.
    assign read_word = row_rdata[read_row_q];
    assign rdata_o   = read_word[WIDTH-1:0];

    if (PAD_W > WIDTH) begin : g_pad
      logic unused;
      assign unused = ^read_word[PAD_W-1:WIDTH];
    end
  end

  // Assertions
  a_we_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(we_i))
  else $error("bk_ram: unknown write enable");

  a_re_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(re_i))
  else $error("bk_ram: unknown read enable");

  a_waddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < DEPTH)
  else $error("bk_ram: write address %0d outside %0d words", waddr_i, DEPTH);

  a_raddr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < DEPTH)
  else $error("bk_ram: read address %0d outside %0d words", raddr_i, DEPTH);

endmodule
