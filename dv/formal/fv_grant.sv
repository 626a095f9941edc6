// Allocator grant bounds under the input port protocol

module fv_grant
  import bk_pkg::*;
(
  input logic                                clk_i,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] req_i,
  input logic [NUM_PORTS-1:0]                tail_pop_i
);

  logic                                started_q = 1'b0;
  logic                                rst_ni;
  logic [NUM_PORTS-1:0]                req_next;
  logic [NUM_PORTS-1:0]                grant;
  logic [NUM_PORTS-1:0]                in_locked;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] lock;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni   = started_q;

  // Offer the head behind the tail while locked, as the input port does
  assign req_next = in_locked;

  // Request one output at most, and pop a tail only on a locked input
  always_comb begin
    if (rst_ni) begin
      for (int in = 0; in < NUM_PORTS; in++) begin
        assume ((req_i[in] & (req_i[in] - 1'b1)) == '0);
        assume (!tail_pop_i[in] || in_locked[in]);
      end
    end
  end

  bk_alloc u_alloc (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .req_next_i (req_next),
    .tail_pop_i (tail_pop_i),
    .grant_o    (grant),
    .in_locked_o(in_locked),
    .lock_o     (lock)
  );

  fv_grant_check u_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .req_next_i (req_next),
    .tail_pop_i (tail_pop_i),
    .grant_o    (grant),
    .in_locked_o(in_locked)
  );

endmodule
