// Credit conservation on one link

module fv_credit_check #(
  parameter  int unsigned FIFO_DEPTH = 4,
  localparam int unsigned CREDIT_W   = $clog2(FIFO_DEPTH + 1),
  localparam int unsigned OCC_W      = $clog2(FIFO_DEPTH + 2)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [CREDIT_W-1:0] count_i,
  input  logic                link_valid_i,
  input  logic                write_i,
  input  logic                pop_i,
  input  logic                credit_i,
  output logic [   OCC_W-1:0] occupancy_o
);

  localparam int unsigned SUM_W = OCC_W + 2;

  logic [OCC_W-1:0] occupancy_q;
  logic [SUM_W-1:0] total;

  // Follow the receiver's occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OCC_W'(write_i) - OCC_W'(pop_i);
    end
  end

  assign occupancy_o = occupancy_q;

  assign total = SUM_W'(count_i) + SUM_W'(link_valid_i) + SUM_W'(occupancy_q) + SUM_W'(credit_i);

  a_credit_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) total == SUM_W'(FIFO_DEPTH));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_i || (occupancy_q < OCC_W'(FIFO_DEPTH)));

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || (occupancy_q != '0));

endmodule
