// Allocator unit testbench

module tb_alloc;
  import bk_pkg::*;

  // Grant bounds of the interface specification (ordering table)
  localparam int unsigned MESH_BOUND = 4;
  localparam int unsigned LOCAL_BOUND = 36;
  localparam int unsigned LOCAL = int'(PORT_LOCAL);
  localparam int unsigned MAX_REPORTS = 20;

  typedef logic [NUM_PORTS-1:0] port_set_t;

  logic                      clk;
  logic                      rst_n;
  port_set_t [NUM_PORTS-1:0] req;
  port_set_t                 req_next;
  port_set_t                 tail_pop;
  port_set_t                 grant;
  port_set_t                 granted;
  port_set_t                 in_locked;
  port_set_t [NUM_PORTS-1:0] lock;

  bk_alloc u_alloc (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .req_i      (req),
    .req_next_i (req_next),
    .tail_pop_i (tail_pop),
    .grant_o    (grant),
    .in_locked_o(in_locked),
    .lock_o     (lock)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Input model: a head that wants one output, the worm it has been granted and
  // the head behind that worm
  int          want          [NUM_PORTS];
  int unsigned flits_left    [NUM_PORTS];
  logic        pop           [NUM_PORTS];
  port_set_t   previous_req  [NUM_PORTS];
  int          holder        [NUM_PORTS];
  int unsigned losses        [NUM_PORTS];
  int unsigned most_losses   [NUM_PORTS];
  int unsigned errors;
  int unsigned grants;
  int unsigned behind_grants;
  int unsigned cycle;
  int unsigned hot_percent;
  int unsigned stall_percent;
  string       test_name;

  function automatic int unsigned bound_of(int unsigned port);
    return port == LOCAL ? LOCAL_BOUND : MESH_BOUND;
  endfunction

  function automatic int draw_output();
    if ($urandom_range(99, 0) < hot_percent) return 0;
    return $urandom_range(NUM_PORTS - 1, 0);
  endfunction

  // Drive one cycle: requests, heads behind tails and tail pops
  function automatic void drive();
    for (int port = 0; port < NUM_PORTS; port++) begin
      req[port]      = '0;
      req_next[port] = 1'b0;
      tail_pop[port] = 1'b0;

      // Let a waiting head pick another output now and then, which restarts its count
      if (want[port] >= 0 && $urandom_range(99, 0) < 2) want[port] = draw_output();
      if (want[port] < 0 && $urandom_range(99, 0) < 60) want[port] = draw_output();
      if (want[port] >= 0) req[port] = port_bit(port_e'(want[port]));

      // Pop the held worm at the pace of its credits
      pop[port] = 1'b0;
      if (in_locked[port]) begin
        req_next[port] = want[port] >= 0;
        pop[port]      = $urandom_range(99, 0) >= stall_percent;
        tail_pop[port] = pop[port] && flits_left[port] == 1;
      end
    end
  endfunction

  // The output is free or its holder's tail pops this cycle
  function automatic logic output_free(int unsigned out);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (lock[port][out] && !tail_pop[port]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic ready(int unsigned port);
    return req_next[port] ? tail_pop[port] : !in_locked[port];
  endfunction

  // Count the grants of each wanted output to other inputs and check the bound
  function automatic void check();
    int unsigned winner;
    granted = grant;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (req[port] != previous_req[port]) losses[port] = 0;
      previous_req[port] = req[port];
      if (want[port] < 0 || !ready(port) || !output_free(want[port])) continue;
      if (grant[port]) continue;
      winner = NUM_PORTS;
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (grant[other] && req[other][want[port]]) winner = other;
      end
      if (winner == NUM_PORTS) begin
        errors++;
        if (errors <= MAX_REPORTS)
          $display(
              "FAIL cycle %0d: output %0d free and requested by input %0d, granted to nobody",
              cycle,
              want[port],
              port
          );
        continue;
      end
      losses[port]++;
      if (losses[port] > most_losses[port]) most_losses[port] = losses[port];
      if (losses[port] > bound_of(port)) begin
        errors++;
        if (errors <= MAX_REPORTS)
          $display(
              "FAIL cycle %0d: input %0d lost output %0d %0d times, bound %0d",
              cycle,
              port,
              want[port],
              losses[port],
              bound_of(
                  port
              )
          );
      end
    end
  endfunction

  // Follow grants and pops into the next cycle
  function automatic void advance();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (pop[port] && flits_left[port] != 0) flits_left[port]--;
      if (granted[port]) begin
        grants++;
        if (req_next[port]) behind_grants++;
        flits_left[port] = $urandom_range(16, 1);
        want[port]       = -1;
        losses[port]     = 0;
      end
    end
  endfunction

  initial begin
    int unsigned cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "alloc";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("HOT=%d", hot_percent)) hot_percent = 80;
    if (!$value$plusargs("STALL=%d", stall_percent)) stall_percent = 30;
    $display("tb_alloc: test %s, %0d cycles, %0d %% of heads want output 0, %0d %% stalled pops",
             test_name, cycles, hot_percent, stall_percent);

    // Reset with nothing requested
    errors        = 0;
    grants        = 0;
    behind_grants = 0;
    cycle         = 0;
    rst_n         = 1'b0;
    req           = '0;
    req_next      = '0;
    tail_pop      = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      want[port]         = -1;
      flits_left[port]   = 0;
      pop[port]          = 1'b0;
      previous_req[port] = '0;
      losses[port]       = 0;
      most_losses[port]  = 0;
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Drive between edges and check once the grants have settled
    repeat (cycles) begin
      @(negedge clk);
      drive();
      #1;
      check();
      @(posedge clk);
      #1;
      advance();
      cycle++;
    end

    $display("tb_alloc: %0d grants, %0d of them to a head behind a tail", grants, behind_grants);
    for (int port = 0; port < NUM_PORTS; port++) begin
      $display("tb_alloc: input %0d lost one output at most %0d times in a row, bound %0d", port,
               most_losses[port], bound_of(port));
    end

    // The local input must reach urgency, and some mesh input the bound itself
    if (most_losses[LOCAL] <= 32) begin
      errors++;
      $display("FAIL the local input never waited past its yield");
    end
    if (most_losses[0] < MESH_BOUND && most_losses[1] < MESH_BOUND && most_losses[2] < MESH_BOUND &&
        most_losses[3] < MESH_BOUND) begin
      errors++;
      $display("FAIL no mesh input lost %0d times in a row", MESH_BOUND);
    end

    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
