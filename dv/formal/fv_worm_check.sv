// Worm contiguity at the crossbar

module fv_worm_check
  import bk_pkg::*;
(
  input logic                                     clk_i,
  input logic                                     rst_ni,
  input logic      [NUM_PORTS-1:0][NUM_PORTS-1:0] lock_i,
  input link_ctl_t [NUM_PORTS-1:0]                in_ctl_i,
  input logic      [NUM_PORTS-1:0]                pop_o,
  input logic      [NUM_PORTS-1:0]                st_o
);

  for (genvar out = 0; out < NUM_PORTS; out++) begin : g_out
    logic [NUM_PORTS-1:0] source;
    logic [NUM_PORTS-1:0] heads;
    logic [NUM_PORTS-1:0] tails;
    logic                 head;
    logic                 tail;
    logic                 open_q;
    logic [NUM_PORTS-1:0] owner_q;

    // Find the input that feeds this output and the framing of its front flit
    for (genvar in = 0; in < NUM_PORTS; in++) begin : g_in
      assign source[in] = lock_i[in][out];
      assign heads[in]  = in_ctl_i[in].head;
      assign tails[in]  = in_ctl_i[in].tail;
    end

    assign head = |(source & heads);
    assign tail = |(source & tails);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q  <= 1'b0;
        owner_q <= '0;
      end else if (st_o[out]) begin
        open_q  <= !tail;
        owner_q <= source;
      end
    end

    a_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !st_o[out] || ((source != '0) && ((source & (source - 1'b1)) == '0)));

    a_source_pops :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !st_o[out] || ((source & pop_o) == source));

    a_head_outside_worm :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !st_o[out] || !head || !open_q);

    a_body_same_input :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !st_o[out] || head || (open_q && (source == owner_q)));
  end

endmodule
