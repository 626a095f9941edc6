// Simulation model of the ASAP7 register file fakeregfile_32x46

module fakeregfile_32x46 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 4:0] raddr_in,
  output logic [45:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 4:0] waddr_in,
  input  logic [45:0] wdata_in,
  input  logic [45:0] wmask_in
);

  localparam int unsigned WORDS = 32;
  localparam int unsigned BITS = 46;

  logic [BITS-1:0] mem_q[WORDS];

  // Write the bits whose mask is high
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  // Read at the clock edge and hold until the next read. A read of the
  // address written at the same edge returns the old word.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

  // Assertions
  a_ren_known :
  assert property (@(posedge rclk) !$isunknown(ren_in))
  else $error("fakeregfile_32x46: unknown read enable");

  a_wen_known :
  assert property (@(posedge wclk) !$isunknown(wen_in))
  else $error("fakeregfile_32x46: unknown write enable");

  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("fakeregfile_32x46: unknown read address");

  a_waddr_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in))
  else $error("fakeregfile_32x46: unknown write address");

endmodule
