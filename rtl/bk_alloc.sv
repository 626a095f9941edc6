// Switch allocator

module bk_alloc
  import bk_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] req_i,
  input  logic [NUM_PORTS-1:0]                req_next_i,
  input  logic [NUM_PORTS-1:0]                tail_pop_i,
  output logic [NUM_PORTS-1:0]                grant_o,
  output logic [NUM_PORTS-1:0]                in_locked_o,
  output logic [NUM_PORTS-1:0][NUM_PORTS-1:0] lock_o
);

  typedef logic [NUM_PORTS-1:0] port_set_t;

  localparam int unsigned LOCAL = int'(PORT_LOCAL);
  localparam port_set_t LOCAL_PORT = port_bit(PORT_LOCAL);
  localparam port_set_t MESH_PORTS = ~LOCAL_PORT;

  // Cycles the local input yields to mesh requests before it joins the round robin
  localparam int unsigned LOCAL_WAIT = 32;
  localparam int unsigned WAIT_W = $clog2(LOCAL_WAIT + 1);

  // Grants of one output to other inputs that a waiting request can see
  localparam int unsigned MESH_BOUND = NUM_PORTS - 1;
  localparam int unsigned LOCAL_BOUND = LOCAL_WAIT + MESH_BOUND;
  localparam int unsigned LOSS_W = $clog2(LOCAL_BOUND + 2);

  // Matrices ending in _col and the pointer masks are [out][in], the rest [in][out]
  port_set_t [NUM_PORTS-1:0] lock_d;
  port_set_t [NUM_PORTS-1:0] lock_q;
  port_set_t [NUM_PORTS-1:0] lock_col;
  port_set_t [NUM_PORTS-1:0] req_col;
  port_set_t [NUM_PORTS-1:0] grant_col;
  port_set_t [NUM_PORTS-1:0] grant_row;
  // Inputs after the last winner of each output
  port_set_t [NUM_PORTS-1:0] ahead_d;
  port_set_t [NUM_PORTS-1:0] ahead_q;
  port_set_t                 in_locked;
  port_set_t                 in_ready;
  port_set_t                 out_free;
  logic                      local_request;
  logic                      local_urgent;
  logic      [   WAIT_W-1:0] wait_d;
  logic      [   WAIT_W-1:0] wait_q;

  // Lowest set bit
  function automatic port_set_t first_one(input port_set_t bits);
    return bits & ~(bits - port_set_t'(1));
  endfunction

  // Bits above the single set bit
  function automatic port_set_t past(input port_set_t onehot);
    return ~(onehot | (onehot - port_set_t'(1)));
  endfunction

  // Transpose the lock matrix
  always_comb begin
    for (int unsigned in = 0; in < NUM_PORTS; in++) begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        lock_col[out][in] = lock_q[in][out];
      end
    end
  end

  // Find inputs that may request this cycle
  for (genvar in = 0; in < NUM_PORTS; in++) begin : g_in
    assign in_locked[in] = |lock_q[in];
    assign in_ready[in]  = req_next_i[in] ? tail_pop_i[in] : !in_locked[in];
  end

  // Find outputs that are unlocked or being released
  for (genvar out = 0; out < NUM_PORTS; out++) begin : g_out
    assign out_free[out] = !(|lock_col[out]) || |(lock_col[out] & tail_pop_i);
  end

  // Gather effective requests per output
  always_comb begin
    for (int unsigned in = 0; in < NUM_PORTS; in++) begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        req_col[out][in] = req_i[in][out] && in_ready[in] && out_free[out];
      end
    end
  end

  // Arbitrate each output from the input past the last winner
  for (genvar out = 0; out < NUM_PORTS; out++) begin : g_arb
    port_set_t req_mesh;
    port_set_t ahead_all;
    port_set_t ahead_mesh;
    port_set_t grant_all;
    port_set_t grant_mesh;
    logic      local_yields;

    assign req_mesh       = req_col[out] & MESH_PORTS;
    assign ahead_all      = req_col[out] & ahead_q[out];
    assign ahead_mesh     = req_mesh & ahead_q[out];

    // Arbitrate with and without the local input in parallel to keep the yield off the chain
    assign grant_all      = (ahead_all != '0) ? first_one(ahead_all) : first_one(req_col[out]);
    assign grant_mesh     = (ahead_mesh != '0) ? first_one(ahead_mesh) : first_one(req_mesh);

    // Hold back the local input while a mesh input wants the same output
    assign local_yields   = !local_urgent && (req_mesh != '0);
    assign grant_col[out] = local_yields ? grant_mesh : grant_all;
    assign ahead_d[out]   = (grant_col[out] != '0) ? past(grant_col[out]) : ahead_q[out];
  end

  always_comb begin
    for (int unsigned in = 0; in < NUM_PORTS; in++) begin
      for (int unsigned out = 0; out < NUM_PORTS; out++) begin
        grant_row[in][out] = grant_col[out][in];
      end
    end
  end

  // Set locks on grant, clear the holder's on its tail pop
  for (genvar in = 0; in < NUM_PORTS; in++) begin : g_lock
    assign grant_o[in] = |grant_row[in];
    assign lock_d[in]  = grant_row[in] | (tail_pop_i[in] ? '0 : lock_q[in]);
  end

  // Count the local input's cycles without a grant
  assign local_request = in_ready[LOCAL] && ((req_i[LOCAL] & out_free) != '0);
  assign local_urgent  = (wait_q == WAIT_W'(LOCAL_WAIT));

  always_comb begin
    wait_d = wait_q;
    if (grant_o[LOCAL]) begin
      wait_d = '0;
    end else if (local_request && !local_urgent) begin
      wait_d = wait_q + WAIT_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q  <= '0;
      ahead_q <= '1;
      wait_q  <= '0;
    end else begin
      lock_q  <= lock_d;
      ahead_q <= ahead_d;
      wait_q  <= wait_d;
    end
  end

  assign lock_o      = lock_q;
  assign in_locked_o = in_locked;

  // Request and lock shape
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    a_req_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_i[port]))
    else $error("bk_alloc: input %0d requests %b", port, req_i[port]);

    a_lock_row_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lock_q[port]))
    else $error("bk_alloc: input %0d holds locks %b", port, lock_q[port]);

    a_lock_col_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lock_col[port]))
    else $error("bk_alloc: output %0d locked by %b", port, lock_col[port]);

    a_in_locked_or :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_locked_o[port] == |lock_o[port])
    else $error("bk_alloc: in_locked_o[%0d] disagrees with lock row %b", port, lock_o[port]);

    // Inputs from the port protocol
    a_next_locked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_next_i[port] |-> in_locked[port])
    else $error("bk_alloc: input %0d offers a next head while unlocked", port);

    a_tail_pop_locked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tail_pop_i[port] |-> in_locked[port])
    else $error("bk_alloc: tail pop on unlocked input %0d", port);

    // Grants go to a ready, requesting input on a free output
    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o[port] |-> (req_i[port] != '0) && in_ready[port])
    else $error("bk_alloc: grant to input %0d that may not request", port);

    a_grant_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_col[port] != '0) |-> ((lock_col[port] & ~tail_pop_i) == '0))
    else $error("bk_alloc: output %0d granted while held by %b", port, lock_col[port]);

    a_grant_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_o[port] |-> (grant_row[port] == req_i[port]))
    else
      $error("bk_alloc: input %0d granted %b but requested %b", port, grant_row[port], req_i[port]);

    a_grant_col_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_col[port]))
    else $error("bk_alloc: output %0d granted to %b", port, grant_col[port]);

    // A free output with a ready request is never left idle
    a_work_conserving :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (req_col[port] != '0) |-> (grant_col[port] != '0))
    else $error("bk_alloc: output %0d idle with requests %b", port, req_col[port]);

    // The local input wins over a mesh request only once it is urgent
    a_local_yields :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_col[port][LOCAL] && !local_urgent |-> ((req_col[port] & MESH_PORTS) == '0))
    else
      $error(
          "bk_alloc: output %0d granted to the local input over mesh requests %b",
          port,
          $sampled(
              req_col[port]
          ) & MESH_PORTS
      );
  end

  a_wait_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q <= WAIT_W'(LOCAL_WAIT))
  else $error("bk_alloc: local wait count %0d above %0d", $sampled(wait_q), LOCAL_WAIT);

  // Bound of the ordering table: grants of the requested output to other inputs before the grant
  for (genvar in = 0; in < NUM_PORTS; in++) begin : g_bound
    localparam int unsigned BOUND = (in == LOCAL) ? LOCAL_BOUND : MESH_BOUND;

    port_set_t              choice_q;
    logic                   effective;
    logic      [LOSS_W-1:0] losses;
    logic      [LOSS_W-1:0] losses_d;
    logic      [LOSS_W-1:0] losses_q;

    // Count the cycles with an effective request and no grant, since the grant or the last new choice
    assign effective = in_ready[in] && ((req_i[in] & out_free) != '0);
    assign losses    = (req_i[in] == choice_q) ? losses_q : '0;

    always_comb begin
      losses_d = losses;
      if (grant_o[in]) begin
        losses_d = '0;
      end else if (effective && losses != LOSS_W'(BOUND + 1)) begin
        losses_d = losses + LOSS_W'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        choice_q <= '0;
        losses_q <= '0;
      end else begin
        choice_q <= req_i[in];
        losses_q <= losses_d;
      end
    end

    a_grant_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      effective && losses >= LOSS_W'(BOUND) |-> grant_o[in])
    else
      $error(
          "bk_alloc: input %0d lost output %b to other inputs %0d times, bound %0d",
          in,
          $sampled(
              req_i[in]
          ),
          $sampled(
              losses
          ) + 1,
          BOUND
      );
  end

endmodule
