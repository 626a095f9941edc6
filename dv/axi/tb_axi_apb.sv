// APB4 master model of the AXI top

module tb_axi_apb
  import bk_pkg::*;
  import bk_axi_pkg::*;
  import tb_axi_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  output logic [AXI_APB_ADDR_W-1:0] paddr_o,
  output logic                      psel_o,
  output logic                      penable_o,
  output logic                      pwrite_o,
  output logic [    APB_DATA_W-1:0] pwdata_o,
  output logic [  APB_DATA_W/8-1:0] pstrb_o,
  output logic [               2:0] pprot_o,
  input  logic [    APB_DATA_W-1:0] prdata_i,
  input  logic                      pready_i,
  input  logic                      pslverr_i
);

  localparam int unsigned MAX_WAIT = 20000;

  int unsigned accesses;
  bit          busy;
  bit          trace;
  int unsigned reset_edges;

  initial begin
    paddr_o   = '0;
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
    trace     = $test$plusargs("APB_TRACE");
  end

  // Run one transfer, driven at falling edges
  task automatic access (input logic write, input logic [AXI_APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, input logic [APB_DATA_W/8-1:0] strb,
                         output logic [APB_DATA_W-1:0] rdata, output logic error,
                         output int unsigned waits);
    busy = 1'b1;
    @(negedge clk_i);
    paddr_o   = addr;
    pwrite_o  = write;
    pwdata_o  = write ? wdata : $urandom;
    pstrb_o   = write ? strb : '0;
    pprot_o   = 3'($urandom);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    @(posedge clk_i);
    @(negedge clk_i);
    penable_o = 1'b1;
    waits     = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i) break;
      waits++;
      if (waits == MAX_WAIT) begin
        fail($sformatf("APB access to 0x%06h never completed", addr));
        break;
      end
    end
    rdata = prdata_i;
    error = pslverr_i;
    busy  = 1'b0;
    accesses++;
  endtask

  // Idle the bus unless the next transfer follows at once
  always @(negedge clk_i) begin
    if (!busy) begin
      psel_o    = 1'b0;
      penable_o = 1'b0;
    end
  end

  // Check the slave side
  always @(posedge clk_i) begin
    reset_edges <= rst_ni ? 0 : reset_edges + 1;
    if (trace) begin
      $display("%0t apb: psel %0b penable %0b pwrite %0b paddr 0x%06h pready %0b pslverr %0b",
               $time, psel_o, penable_o, pwrite_o, paddr_o, pready_i, pslverr_i);
    end
    if (!rst_ni) begin
      if (reset_edges != 0 && (pready_i !== 1'b0 || pslverr_i !== 1'b0)) begin
        fail($sformatf("APB outputs during reset: pready %0b pslverr %0b", pready_i, pslverr_i));
      end
    end else if (pslverr_i && !(psel_o && penable_o && pready_i)) begin
      fail("pslverr outside the completing cycle of a transfer");
    end
  end

endmodule
