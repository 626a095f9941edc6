// Allocator grant bounds

module fv_grant_check
  import bk_pkg::*;
#(
  parameter int unsigned MESH_BOUND  = 4,
  parameter int unsigned LOCAL_BOUND = 36
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic [NUM_PORTS-1:0][NUM_PORTS-1:0] req_i,
  input logic [NUM_PORTS-1:0]                req_next_i,
  input logic [NUM_PORTS-1:0]                tail_pop_i,
  input logic [NUM_PORTS-1:0]                grant_o,
  input logic [NUM_PORTS-1:0]                in_locked_o
);

  localparam int unsigned LOCAL = int'(PORT_LOCAL);
  localparam int unsigned COUNT_W = $clog2(LOCAL_BOUND + 2);

  logic [NUM_PORTS-1:0]                ready;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] granted;

  // Find inputs whose request counts this cycle
  for (genvar in = 0; in < NUM_PORTS; in++) begin : g_ready
    assign ready[in] = req_next_i[in] ? tail_pop_i[in] : !in_locked_o[in];
  end

  // Name the output that each grant takes
  for (genvar in = 0; in < NUM_PORTS; in++) begin : g_granted
    assign granted[in] = grant_o[in] ? req_i[in] : '0;
  end

  // Count grants of an output to other inputs while one input keeps asking for it
  for (genvar in = 0; in < NUM_PORTS; in++) begin : g_in
    localparam int unsigned BOUND = (in == LOCAL) ? LOCAL_BOUND : MESH_BOUND;

    for (genvar out = 0; out < NUM_PORTS; out++) begin : g_out
      logic               lost;
      logic [COUNT_W-1:0] losses_q;

      always_comb begin
        lost = 1'b0;
        for (int other = 0; other < NUM_PORTS; other++) begin
          if (other != in) begin
            lost |= granted[other][out];
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          losses_q <= '0;
        end else if (!req_i[in][out] || grant_o[in]) begin
          losses_q <= '0;
        end else if (ready[in] && lost && losses_q <= COUNT_W'(BOUND)) begin
          losses_q <= losses_q + COUNT_W'(1);
        end
      end

      a_grant_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) losses_q <= COUNT_W'(BOUND));
    end
  end

endmodule
