// Mesh netlist reset check

module tb_gate_reset
  import bk_pkg::*;
#(
  parameter int unsigned COLS   = 3,
  parameter int unsigned ROWS   = 3,
  parameter int unsigned FLIT_W = 64
);

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 400;
  localparam int unsigned MAX_WAIT = 1000;
  localparam int unsigned READS = 4;
  localparam int unsigned ROUTER_WINDOW = 'h40000;
  localparam int unsigned UNMAPPED_WINDOW = 'h80000;

  logic                                        clk;
  logic                                        rst_n;
  logic         [       TILES-1:0]             inj_tvalid;
  logic         [       TILES-1:0]             inj_tready;
  logic         [       TILES-1:0][FLIT_W-1:0] inj_tdata;
  logic         [       TILES-1:0]             inj_tlast;
  logic         [       TILES-1:0]             ej_tvalid;
  logic         [       TILES-1:0]             ej_tready;
  logic         [       TILES-1:0][FLIT_W-1:0] ej_tdata;
  logic         [       TILES-1:0]             ej_tlast;
  logic         [       TILES-1:0]             err_valid;
  logic         [       TILES-1:0]             err_ready;
  err_resp_t    [       TILES-1:0]             err_data;
  logic         [       TILES-1:0]             harvest;
  logic         [       TILES-1:0]             retire_req;
  logic         [       TILES-1:0]             retire_ack;
  tile_status_t [       TILES-1:0]             tile_status;
  logic         [  APB_ADDR_W-1:0]             paddr;
  logic                                        psel;
  logic                                        penable;
  logic                                        pwrite;
  logic         [  APB_DATA_W-1:0]             pwdata;
  logic         [APB_DATA_W/8-1:0]             pstrb;
  logic         [             2:0]             pprot;
  logic         [  APB_DATA_W-1:0]             prdata;
  logic                                        pready;
  logic                                        pslverr;

  bit                                          checking;
  int unsigned                                 errors;
  int unsigned                                 checked_cycles;

  bk_noc dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .inj_tvalid_i (inj_tvalid),
    .inj_tready_o (inj_tready),
    .inj_tdata_i  (inj_tdata),
    .inj_tlast_i  (inj_tlast),
    .ej_tvalid_o  (ej_tvalid),
    .ej_tready_i  (ej_tready),
    .ej_tdata_o   (ej_tdata),
    .ej_tlast_o   (ej_tlast),
    .err_valid_o  (err_valid),
    .err_ready_i  (err_ready),
    .err_data_o   (err_data),
    .harvest_i    (harvest),
    .retire_req_i (retire_req),
    .retire_ack_o (retire_ack),
    .tile_status_o(tile_status),
    .paddr_i      (paddr),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr)
  );

  // Run the clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Report an unknown bit of an output
  function automatic void flag(string name, logic value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 20) $error("cycle %0d after reset: %s is unknown", checked_cycles, name);
    end
  endfunction

  // Check every control output, and data only where its valid is set
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        flag($sformatf("inj_tready_o[%0d]", tile), inj_tready[tile]);
        flag($sformatf("ej_tvalid_o[%0d]", tile), ej_tvalid[tile]);
        flag($sformatf("err_valid_o[%0d]", tile), err_valid[tile]);
        flag($sformatf("retire_ack_o[%0d]", tile), retire_ack[tile]);
        flag($sformatf("tile_status_o[%0d].busy", tile), tile_status[tile].busy);
        flag($sformatf("tile_status_o[%0d].paused", tile), tile_status[tile].paused);
        flag($sformatf("tile_status_o[%0d].disabled", tile), tile_status[tile].disabled);
        if (ej_tvalid[tile] === 1'b1) begin
          flag($sformatf("ej_tlast_o[%0d]", tile), ^ej_tlast[tile]);
          flag($sformatf("ej_tdata_o[%0d]", tile), ^ej_tdata[tile]);
        end
        if (err_valid[tile] === 1'b1) flag($sformatf("err_data_o[%0d]", tile), ^err_data[tile]);
      end
      flag("pready_o", pready);
      if (psel && penable && pready === 1'b1) begin
        flag("pslverr_o", pslverr);
        if (!pwrite) flag("prdata_o", ^prdata);
      end
    end
  end

  // Read one word over APB and wait for its completion
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr);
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
        $error("APB read of 0x%05h never completed", addr);
        break;
      end
    end
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    $display("cycle %0d after reset: APB read of 0x%05h gave 0x%08h, error %b", checked_cycles,
             addr, data, error);
  endtask

  initial begin
    // Hold every input at a known idle value from the start
    rst_n      = 1'b0;
    inj_tvalid = '0;
    inj_tdata  = '0;
    inj_tlast  = '0;
    ej_tready  = '1;
    err_ready  = '1;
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
    $display("tb_gate_reset: %0dx%0d mesh, reset for %0d cycles", COLS, ROWS, RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n    = 1'b1;
    checking = 1'b1;

    // Read the first global words and the first words of every router window
    repeat (CHECK_CYCLES / 2) @(negedge clk);
    for (int unsigned word = 0; word < READS; word++) apb_read(APB_ADDR_W'(word << 2));
    for (int unsigned y = 0; y < ROWS; y++) begin
      for (int unsigned x = 0; x < COLS; x++) begin
        for (int unsigned word = 0; word < READS; word++) begin
          apb_read(APB_ADDR_W'(ROUTER_WINDOW | (y << 14) | (x << 10) | (word << 2)));
        end
      end
    end
    apb_read(APB_ADDR_W'(UNMAPPED_WINDOW));
    repeat (CHECK_CYCLES / 2) @(negedge clk);

    if (errors != 0) $fatal(1, "FAIL tb_gate_reset: %0d unknown outputs", errors);
    $display("tb_gate_reset: %0d cycles checked after reset", checked_cycles);
    $display("PASS tb_gate_reset");
    $finish;
  end

endmodule
