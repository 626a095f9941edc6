// Performance testbench

module tb_perf
  import bk_pkg::*;
  import tb_pattern_pkg::fault_pattern_t;
#(
  parameter int unsigned COLS       = 8,
  parameter int unsigned ROWS       = 2,
  parameter int unsigned FLIT_W     = 64,
  parameter int unsigned FIFO_DEPTH = 4
);

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned WORDS = FLIT_W / 32;
  localparam int unsigned MAX_HOPS = (COLS - 1) + (ROWS - 1);
  localparam longint unsigned HEAD_OFFSET = 5;
  localparam longint unsigned HOP_CYCLES = 3;
  localparam longint unsigned STUCK_CYCLES = 1000;

  typedef struct packed {
    logic [31:0] id;
    logic [31:0] src;
    logic [31:0] dst;
    logic [31:0] len;
  } packet_t;

  // Clock and reset
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Tile side of the block
  logic      [     TILES-1:0]             inj_tvalid;
  logic      [     TILES-1:0]             inj_tready;
  logic      [     TILES-1:0][FLIT_W-1:0] inj_tdata;
  logic      [     TILES-1:0]             inj_tlast;
  logic      [     TILES-1:0]             ej_tvalid;
  logic      [     TILES-1:0]             ej_tready;
  logic      [     TILES-1:0][FLIT_W-1:0] ej_tdata;
  logic      [     TILES-1:0]             ej_tlast;
  logic      [     TILES-1:0]             err_valid;
  err_resp_t [     TILES-1:0]             err_data;
  logic      [     TILES-1:0]             harvest;
  logic      [     TILES-1:0]             retire_req;
  logic      [     TILES-1:0]             retire_ack;
  logic      [APB_DATA_W-1:0]             prdata;
  logic                                   pready;
  logic                                   pslverr;

  bk_noc #(
    .COLS      (COLS),
    .ROWS      (ROWS),
    .FLIT_W    (FLIT_W),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .inj_tvalid_i(inj_tvalid),
    .inj_tready_o(inj_tready),
    .inj_tdata_i (inj_tdata),
    .inj_tlast_i (inj_tlast),
    .ej_tvalid_o (ej_tvalid),
    .ej_tready_i (ej_tready),
    .ej_tdata_o  (ej_tdata),
    .ej_tlast_o  (ej_tlast),
    .err_valid_o (err_valid),
    .err_ready_i ({TILES{1'b1}}),
    .err_data_o  (err_data),
    .harvest_i   (harvest),
    .retire_req_i(retire_req),
    .retire_ack_o(retire_ack),
    .paddr_i     ('0),
    .psel_i      (1'b0),
    .penable_i   (1'b0),
    .pwrite_i    (1'b0),
    .pwdata_i    ('0),
    .pstrb_i     ('0),
    .pprot_i     ('0),
    .prdata_o    (prdata),
    .pready_o    (pready),
    .pslverr_o   (pslverr)
  );

  // Test state
  string                       test_name;
  string                       perf_kind;
  string                       pattern_name;
  fault_pattern_t              pattern;
  logic            [TILES-1:0] enabled;
  int unsigned                 enabled_list       [    $];
  int unsigned                 errors;
  longint unsigned             watchdog;

  packet_t                     source_queue       [TILES]        [$];
  bit                          saturate           [TILES];
  packet_t                     current            [TILES];
  bit                          source_busy        [TILES];
  int unsigned                 source_beat        [TILES];
  int unsigned                 next_id;

  packet_t                     pending            [int unsigned];
  longint unsigned             accept_cycle       [int unsigned];

  int unsigned                 sink_beat          [TILES];
  packet_t                     sink_packet        [TILES];
  bit                          sink_head_offered  [TILES];
  longint unsigned             sink_head_cycle    [TILES];
  bit                          check_gapless;

  longint unsigned             window_start;
  longint unsigned             window_end;
  longint unsigned             ejected_in_window;
  longint unsigned             injected_in_window;
  longint unsigned             delivered_packets;
  longint unsigned             last_latency;
  longint unsigned             last_eject;
  longint unsigned             last_span;

  bit                          line_source_open;
  int unsigned                 line_src;
  int unsigned                 line_dst;

  // Coordinates and distance
  function automatic coord_t tile_coord(int unsigned tile);
    coord_t coord;
    coord.x = COORD_W'(tile % COLS);
    coord.y = COORD_W'(tile / COLS);
    return coord;
  endfunction

  function automatic int unsigned hops(int unsigned src, int unsigned dst);
    int dx;
    int dy;
    dx = int'(src % COLS) - int'(dst % COLS);
    dy = int'(src / COLS) - int'(dst / COLS);
    return int'(dx < 0 ? -dx : dx) + int'(dy < 0 ? -dy : dy);
  endfunction

  // Flit contents
  // The tile writes the inverted source coordinates, so the network must replace them.
  function automatic logic [FLIT_W-1:0] flit_of(packet_t packet, int unsigned beat, bit delivered);
    logic  [FLIT_W-1:0] flit;
    head_t              head;
    for (int w = 0; w < WORDS; w++) begin
      flit[w*32+:32] = packet.id ^ (32'(beat) << 24) ^ (32'(w) * 32'h9E37_79B9);
    end
    if (beat == 0) begin
      head.dst      = tile_coord(packet.dst);
      head.src      = delivered ? tile_coord(packet.src) : ~tile_coord(packet.src);
      head.cls      = packet.id[3:0];
      head.len      = LEN_W'(packet.len);
      head.reserved = packet.id[HEAD_RESERVED_W+3:4];
      flit[31:0]    = head;
      flit[63:32]   = packet.id;
    end
    return flit;
  endfunction

  // Queue a packet
  function automatic packet_t make_packet(int unsigned src, int unsigned dst, int unsigned len);
    packet_t packet;
    packet.id  = next_id;
    packet.src = src;
    packet.dst = dst;
    packet.len = len;
    next_id++;
    pending[packet.id] = packet;
    return packet;
  endfunction

  // Draw an enabled destination other than the source
  function automatic int unsigned random_destination(int unsigned src);
    int unsigned dst;
    do dst = enabled_list[$urandom_range(enabled_list.size()-1, 0)]; while (dst == src);
    return dst;
  endfunction

  // Sources
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_tvalid <= '0;
      inj_tdata  <= '0;
      inj_tlast  <= '0;
      for (int t = 0; t < TILES; t++) begin
        source_busy[t] = 1'b0;
        source_beat[t] = 0;
      end
    end else begin
      for (int t = 0; t < TILES; t++) begin
        // Advance on a transfer
        if (inj_tvalid[t] && inj_tready[t]) begin
          if (source_beat[t] == 0) accept_cycle[current[t].id] = cycle;
          if (cycle >= window_start && cycle < window_end) injected_in_window++;
          if (source_beat[t] + 1 == current[t].len) begin
            source_busy[t] = 1'b0;
            source_beat[t] = 0;
          end else begin
            source_beat[t]++;
          end
        end

        // Load the next packet
        if (!source_busy[t]) begin
          if (saturate[t]) begin
            current[t]     = make_packet(t, random_destination(t), 4);
            source_busy[t] = 1'b1;
          end else if (source_queue[t].size() != 0) begin
            current[t]     = source_queue[t].pop_front();
            source_busy[t] = 1'b1;
          end
        end

        // Drive the stream
        inj_tvalid[t] <= source_busy[t];
        inj_tdata[t]  <= source_busy[t] ? flit_of(current[t], source_beat[t], 1'b0) : '0;
        inj_tlast[t]  <= source_busy[t] && (source_beat[t] + 1 == current[t].len);
      end
    end
  end

  // Sinks
  assign ej_tready = '1;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < TILES; t++) begin
        if (ej_tvalid[t] && sink_beat[t] == 0 && !sink_head_offered[t]) begin
          sink_head_offered[t] = 1'b1;
          sink_head_cycle[t]   = cycle;
        end
        if (ej_tvalid[t] && ej_tready[t]) begin
          check_flit(t);
        end
        if (err_valid[t]) begin
          $error("cycle %0d tile %0d: unexpected error response, code %0d", cycle, t,
                 err_data[t].code);
          errors++;
        end
      end
    end
  end

  task automatic check_flit(int unsigned t);
    logic            [FLIT_W-1:0] expected;
    int unsigned                  id;
    int unsigned                  beat;
    longint unsigned              latency;

    if (cycle >= window_start && cycle < window_end) ejected_in_window++;
    last_eject = cycle;
    beat       = sink_beat[t];

    // Look up the packet at its head
    if (beat == 0) begin
      id = ej_tdata[t][63:32];
      if (!pending.exists(id)) begin
        $error("cycle %0d tile %0d: head with unknown or repeated packet id %0d", cycle, t, id);
        errors++;
        sink_head_offered[t] = 1'b0;
        return;
      end
      sink_packet[t] = pending[id];
    end

    // Compare the flit with what was sent
    expected = flit_of(sink_packet[t], beat, 1'b1);
    if (sink_packet[t].dst != t) begin
      $error("cycle %0d tile %0d: packet %0d for tile %0d ejected here", cycle, t,
             sink_packet[t].id, sink_packet[t].dst);
      errors++;
    end
    if (ej_tdata[t] !== expected) begin
      $error("cycle %0d tile %0d: packet %0d beat %0d data %h, expected %h", cycle, t,
             sink_packet[t].id, beat, ej_tdata[t], expected);
      errors++;
    end
    if (ej_tlast[t] !== (beat + 1 == sink_packet[t].len)) begin
      $error("cycle %0d tile %0d: packet %0d beat %0d of %0d has tlast %b", cycle, t,
             sink_packet[t].id, beat, sink_packet[t].len, ej_tlast[t]);
      errors++;
    end

    // Check zero-load timing
    if (check_gapless) begin
      latency = sink_head_cycle[t] - accept_cycle[sink_packet[t].id];
      if (beat == 0) last_latency = latency;
      last_span = cycle - sink_head_cycle[t];
      if (cycle != sink_head_cycle[t] + 64'(beat)) begin
        $error(
            "cycle %0d tile %0d: packet %0d beat %0d ejected %0d cycles after its head, expected %0d",
            cycle, t, sink_packet[t].id, beat, cycle - sink_head_cycle[t], beat);
        errors++;
      end
    end

    // Retire the packet at its tail
    if (ej_tlast[t] || beat + 1 >= sink_packet[t].len) begin
      pending.delete(sink_packet[t].id);
      accept_cycle.delete(sink_packet[t].id);
      delivered_packets++;
      sink_beat[t]         = 0;
      sink_head_offered[t] = 1'b0;
    end else begin
      sink_beat[t] = beat + 1;
    end
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $error("watchdog: %0d cycles passed, %0d packets outstanding", cycle, pending.num());
      errors++;
      finish_test();
    end
  end

  // Helpers for the test sequences
  task automatic wait_cycles(longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) @(posedge clk);
  endtask

  // Wait one cycle of saturated traffic, which must keep ejecting flits
  task automatic wait_moving();
    @(posedge clk);
    if (cycle > last_eject + STUCK_CYCLES) begin
      $error("cycle %0d: no flit ejected for %0d cycles under saturated traffic", cycle,
             STUCK_CYCLES);
      errors++;
      finish_test();
    end
  endtask

  // A packet that is not delivered within the limit ends the test, which keeps hangs short
  task automatic wait_drained(longint unsigned idle_cycles, longint unsigned limit);
    longint unsigned deadline;
    deadline = cycle + limit;
    while (pending.num() != 0) begin
      if (cycle >= deadline) begin
        $error("cycle %0d: %0d packets still undelivered after %0d cycles", cycle, pending.num(),
               limit);
        errors++;
        finish_test();
      end
      @(posedge clk);
    end
    wait_cycles(idle_cycles);
  endtask

  function automatic string fixed3(real value);
    return $sformatf("%0.3f", value);
  endfunction

  function automatic string bound_text(real value);
    return value < 0.0 ? "n/a" : fixed3(value);
  endfunction

  // Hold the faults of a model pattern through reset and keep traffic among its enabled tiles
  task automatic load_pattern();
    string folder;
    string problem;
    if (!$value$plusargs("REGIONS=%s", folder)) begin
      $error("pattern %s needs the region tables (+REGIONS)", pattern_name);
      errors++;
      return;
    end
    problem = tb_pattern_pkg::load(folder, pattern_name, COLS, ROWS, pattern);
    if (problem != "") begin
      $error("%s", problem);
      errors++;
      return;
    end
    for (int t = 0; t < TILES; t++) begin
      harvest[t]    = pattern.harvest[t];
      retire_req[t] = pattern.retire[t];
      enabled[t]    = pattern.enabled[t];
    end
    $display("%s: pattern %s, %0d of %0d tiles enabled", test_name, pattern_name,
             pattern.enabled_count, TILES);
    tb_pattern_pkg::print_map(pattern);
  endtask

  task automatic report(string name, real value, string unit, real target, bit met);
    string verdict;
    if (met) verdict = "met";
    else verdict = "MISSED";
    $display("MEASURED %s %s %s target %s %s", name, fixed3(value), unit, fixed3(target), verdict);
  endtask

  task automatic finish_test();
    if (pending.num() != 0) begin
      $error("%0d packets were accepted but not delivered", pending.num());
      errors++;
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, errors);
    $finish;
  endtask

  // Back-to-back worms along one row
  task automatic run_line_rate();
    int unsigned     src;
    int unsigned     dst;
    longint unsigned warmup;
    longint unsigned window;
    real             rate;
    real             injected_rate;
    real             target;

    src    = 0;
    dst    = COLS - 2;
    warmup = 100;
    window = 1000;
    void'($value$plusargs("WARMUP=%d", warmup));
    void'($value$plusargs("WINDOW=%d", window));
    target = FIFO_DEPTH >= 4 ? 1.0 : 0.5;
    $display("line_rate: %0dx%0d, FLIT_W %0d, FIFO_DEPTH %0d, tile %0d to tile %0d (%0d hops)",
             COLS, ROWS, FLIT_W, FIFO_DEPTH, src, dst, hops(src, dst));

    // Stream back-to-back 4-flit packets
    saturate_line(src, dst);
    while (delivered_packets == 0) begin
      if (cycle > 2000) begin
        $error("no packet delivered by cycle %0d", cycle);
        errors++;
        finish_test();
      end
      @(posedge clk);
    end
    wait_cycles(warmup);
    window_start = cycle + 1;
    window_end   = window_start + window;
    $display("line_rate: measuring cycles %0d to %0d", window_start, window_end - 1);
    wait_cycles(window + 1);
    line_source_open = 1'b0;

    // Report the ejection rate
    rate             = real'(ejected_in_window) / real'(window);
    injected_rate    = real'(injected_in_window) / real'(window);
    $display("line_rate: %0d flits ejected and %0d accepted (%s flit/cycle) in %0d cycles",
             ejected_in_window, injected_in_window, fixed3(injected_rate), window);
    report($sformatf("line_rate_depth%0d", FIFO_DEPTH), rate, "flit/cycle", target, rate >= target);
    if (rate < target) begin
      $error("line rate %s flit/cycle is below %s", fixed3(rate), fixed3(target));
      errors++;
    end
    wait_drained(20, 2000);
  endtask

  task automatic saturate_line(int unsigned src, int unsigned dst);
    line_src         = src;
    line_dst         = dst;
    line_source_open = 1'b1;
  endtask

  // Keep two packets queued at the line source while it is open
  always @(negedge clk) begin
    if (line_source_open && source_queue[line_src].size() < 2) begin
      source_queue[line_src].push_back(make_packet(line_src, line_dst, 4));
    end
  end

  // Single packets at zero load
  task automatic run_zero_load(int unsigned len);
    int unsigned     pairs_src  [$];
    int unsigned     pairs_dst  [$];
    int unsigned     src;
    int unsigned     dst;
    int unsigned     h;
    longint unsigned expected;
    longint unsigned hop_sum;
    longint unsigned cycle_sum;
    longint unsigned offset_max;
    real             per_hop;
    real             rate;
    real             min_rate;
    bit              exact;
    packet_t         packet;

    $display("zero_load: %0dx%0d, FLIT_W %0d, FIFO_DEPTH %0d, %0d-flit packets", COLS, ROWS,
             FLIT_W, FIFO_DEPTH, len);
    check_gapless = 1'b1;

    // Pick pairs at every distance and in every direction
    for (h = 0; h <= MAX_HOPS; h++) begin
      do begin
        src = $urandom_range(TILES - 1, 0);
        dst = $urandom_range(TILES - 1, 0);
      end while (hops(
          src, dst
      ) != h);
      pairs_src.push_back(src);
      pairs_dst.push_back(dst);
    end
    pairs_src.push_back(0);
    pairs_dst.push_back(TILES - 1);
    pairs_src.push_back(TILES - 1);
    pairs_dst.push_back(0);
    pairs_src.push_back(COLS - 1);
    pairs_dst.push_back(TILES - COLS);
    pairs_src.push_back(TILES - COLS);
    pairs_dst.push_back(COLS - 1);

    // Send each packet alone and check its head latency
    exact      = 1'b1;
    offset_max = 0;
    min_rate   = 1.0;
    hop_sum    = 0;
    cycle_sum  = 0;
    foreach (pairs_src[i]) begin
      src      = pairs_src[i];
      dst      = pairs_dst[i];
      h        = hops(src, dst);
      expected = HEAD_OFFSET + HOP_CYCLES * 64'(h);
      @(negedge clk);
      packet = make_packet(src, dst, len);
      source_queue[src].push_back(packet);
      wait_drained(8, HEAD_OFFSET + HOP_CYCLES * 64'(h) + 64'(len) + 200);
      $display("zero_load: tile %0d to tile %0d, %0d hops, head latency %0d, expected %0d", src,
               dst, h, last_latency, expected);
      if (last_latency != expected) begin
        $error(
            "packet %0d from tile %0d to tile %0d over %0d hops: head offered %0d cycles after acceptance, expected %0d",
            packet.id, src, dst, h, last_latency, expected);
        errors++;
        exact = 1'b0;
      end
      if (h != 0) begin
        hop_sum += 64'(h);
        cycle_sum += last_latency - HEAD_OFFSET;
      end else if (last_latency > offset_max) begin
        offset_max = last_latency;
      end
      if (len > 1) begin
        rate = real'(len - 1) / real'(last_span);
        if (rate < min_rate) min_rate = rate;
      end
    end

    // Report the figures
    if (len < MAX_LEN) begin
      per_hop = real'(cycle_sum) / real'(hop_sum);
      report("zero_load_per_hop", per_hop, "cycle/hop", real'(HOP_CYCLES), exact);
      report("zero_load_head_offset", real'(offset_max), "cycle", real'(HEAD_OFFSET),
             offset_max == HEAD_OFFSET);
    end else begin
      report($sformatf("zero_load_body_rate_len%0d", len), min_rate, "flit/cycle", 1.0,
             min_rate >= 1.0);
    end
  endtask

  // Uniform random traffic at saturation among the enabled tiles
  task automatic run_saturation(string figure, real target);
    longint unsigned warmup;
    longint unsigned window;
    real             throughput;
    real             injected_rate;
    int unsigned     sources;

    warmup  = 2000;
    window  = 10000;
    sources = enabled_list.size();
    void'($value$plusargs("WARMUP=%d", warmup));
    void'($value$plusargs("WINDOW=%d", window));
    $display("saturation: %0dx%0d, FLIT_W %0d, FIFO_DEPTH %0d, uniform random 4-flit packets",
             COLS, ROWS, FLIT_W, FIFO_DEPTH);
    if (pattern_name != "") begin
      $display("saturation: pattern %s, %0d of %0d tiles enabled", pattern_name, sources, TILES);
    end
    if (sources < 2) begin
      $error("%0d enabled tiles, no traffic possible", sources);
      errors++;
      return;
    end

    // Offer at every enabled source
    for (int t = 0; t < TILES; t++) saturate[t] = enabled[t];
    while (cycle < 64 || (inj_tready & enabled) == '0) @(posedge clk);
    last_eject   = cycle;
    window_start = cycle + warmup + 1;
    window_end   = window_start + window;
    $display("saturation: warm-up %0d cycles, measuring cycles %0d to %0d", warmup, window_start,
             window_end - 1);
    while (cycle < window_start) wait_moving();
    for (int quarter = 1; quarter <= 4; quarter++) begin
      while (cycle < window_start + window * quarter / 4) wait_moving();
      $display("saturation: cycle %0d, %0d flits ejected so far in the window", cycle,
               ejected_in_window);
    end
    wait_cycles(2);

    // Stop the sources and drain
    for (int t = 0; t < TILES; t++) saturate[t] = 1'b0;
    throughput    = real'(ejected_in_window) / real'(window) / real'(sources);
    injected_rate = real'(injected_in_window) / real'(window) / real'(sources);
    $display("saturation: %0d flits ejected and %0d accepted in %0d cycles at %0d tiles",
             ejected_in_window, injected_in_window, window, sources);
    report(figure, throughput, "flit/node/cycle", target, throughput >= target);
    $display(
        "saturation: accepted injection %s flit/node/cycle, window %0d cycles after %0d warm-up",
        fixed3(injected_rate), window, warmup);
    if (pattern_name != "") begin
      $display("MODEL %s enabled %0d bisection %s channel_load %s", pattern_name, sources,
               bound_text(pattern.bisection), bound_text(pattern.channel_load));
    end
    if (throughput < target) begin
      $error("%s %s flit/node/cycle is below %s", figure, fixed3(throughput), fixed3(target));
      errors++;
    end
    $display("saturation: draining %0d packets", pending.num());
    wait_drained(20, 20000);
  endtask

  // Main sequence
  initial begin
    longint unsigned boot_limit;
    boot_limit = 12 * TILES + 77 * (2 * ((COLS - 1) + (ROWS - 1)) + 4)
               + ((TILES + 31) / 32) * (2 * ((COLS - 1) + (ROWS - 1)) + 3)
               + ((COLS - 1) + (ROWS - 1)) + 7;
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    next_id = 1;
    window_start = '1;
    window_end = '1;
    ejected_in_window = 0;
    injected_in_window = 0;
    delivered_packets = 0;
    check_gapless = 1'b0;
    line_source_open = 1'b0;
    watchdog = 200000;
    for (int t = 0; t < TILES; t++) begin
      saturate[t]          = 1'b0;
      sink_beat[t]         = 0;
      sink_head_offered[t] = 1'b0;
    end

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "perf";
    if (!$value$plusargs("PERF=%s", perf_kind)) perf_kind = test_name;
    if (!$value$plusargs("PATTERN=%s", pattern_name)) pattern_name = "";
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    $display("%s: %s on %0dx%0d, FLIT_W %0d, FIFO_DEPTH %0d, watchdog %0d cycles", test_name,
             perf_kind, COLS, ROWS, FLIT_W, FIFO_DEPTH, watchdog);

    // Take the boot faults, every tile enabled without a pattern
    harvest    = '0;
    retire_req = '0;
    enabled    = '1;
    if (pattern_name != "") load_pattern();
    for (int t = 0; t < TILES; t++) begin
      if (enabled[t]) enabled_list.push_back(t);
    end

    // Reset the block and the tiles together
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Wait for every enabled ingress to open at the end of boot
    while ((inj_tready & enabled) != enabled) begin
      @(posedge clk);
      if (cycle > boot_limit) begin
        $error("boot not done %0d cycles after reset", boot_limit);
        errors++;
        break;
      end
    end
    $display("%s: boot done at cycle %0d", test_name, cycle);

    case (perf_kind)
      "line_rate":         run_line_rate();
      "zero_load_latency": run_zero_load(4);
      "long_packet":       run_zero_load(16);
      "saturation":        run_saturation("saturation_throughput", 0.30);
      "harvest":           run_saturation($sformatf("harvest_throughput_%s", pattern_name), 0.20);
      default: begin
        $error("unknown performance test %s", perf_kind);
        errors++;
      end
    endcase
    finish_test();
  end

endmodule
