// APB4 master model

module tb_apb
  import bk_pkg::*;
  import tb_noc_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  output logic [  APB_ADDR_W-1:0] paddr_o,
  output logic                    psel_o,
  output logic                    penable_o,
  output logic                    pwrite_o,
  output logic [  APB_DATA_W-1:0] pwdata_o,
  output logic [APB_DATA_W/8-1:0] pstrb_o,
  output logic [             2:0] pprot_o,
  input  logic [  APB_DATA_W-1:0] prdata_i,
  input  logic                    pready_i,
  input  logic                    pslverr_i
);

  localparam int unsigned MAX_WAIT = 1000;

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

  // Run one transfer, driven at falling edges to keep every simulator in step
  task automatic access (input logic write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, input logic [APB_DATA_W/8-1:0] strb,
                         output logic [APB_DATA_W-1:0] rdata, output logic error,
                         output int unsigned waits);
    busy = 1'b1;

    // End an access left open when the caller waited for a falling edge before this one, after
    // the checks of this edge have seen it
    psel_o    <= 1'b0;
    penable_o <= 1'b0;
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
        env.fail($sformatf("APB access to 0x%05h never completed", addr));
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

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata,
                      output logic error, output int unsigned waits);
    access (1'b0, addr, '0, '0, rdata, error, waits);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                       input logic [APB_DATA_W/8-1:0] strb, output logic error,
                       output int unsigned waits);
    logic [APB_DATA_W-1:0] unused;
    access (1'b1, addr, wdata, strb, unused, error, waits);
  endtask

  // Address a register of a router window
  function automatic logic [APB_ADDR_W-1:0] router_addr(int unsigned x, int unsigned y,
                                                        logic [9:0] offset);
    return {APB_SEL_ROUTER, 4'(y), 4'(x), offset};
  endfunction

  task automatic read_router(input int unsigned x, input int unsigned y, input logic [9:0] offset,
                             output logic [APB_DATA_W-1:0] rdata, output logic error,
                             output int unsigned waits);
    read(router_addr(x, y, offset), rdata, error, waits);
  endtask

  task automatic write_router(input int unsigned x, input int unsigned y, input logic [9:0] offset,
                              input logic [APB_DATA_W-1:0] wdata, output logic error,
                              output int unsigned waits);
    write(router_addr(x, y, offset), wdata, 4'hF, error, waits);
  endtask

  // Check the slave side
  always @(posedge clk_i) begin
    reset_edges <= rst_ni ? 0 : reset_edges + 1;
    if (trace) begin
      $display("%0t apb: psel %0b penable %0b pwrite %0b paddr 0x%05h pready %0b pslverr %0b",
               $time, psel_o, penable_o, pwrite_o, paddr_o, pready_i, pslverr_i);
    end
    if (!rst_ni) begin
      if (reset_edges != 0 && (pready_i !== 1'b0 || pslverr_i !== 1'b0 || prdata_i !== '0)) begin
        env.fail($sformatf(
                 "APB outputs during reset: pready %0b pslverr %0b prdata 0x%08h",
                 pready_i,
                 pslverr_i,
                 prdata_i
                 ));
      end
    end else begin
      if (!(psel_o && penable_o && pready_i && !pwrite_o) && prdata_i != '0) begin
        env.fail($sformatf("prdata 0x%08h outside the completing cycle of a read", prdata_i));
      end
      if (pslverr_i && !(psel_o && penable_o && pready_i)) begin
        env.fail("pslverr outside the completing cycle of a transfer");
      end
    end
  end

endmodule
