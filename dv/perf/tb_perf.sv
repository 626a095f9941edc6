// Performance testbench

module tb_perf
  import bk_pkg::*;
  import tb_pattern_pkg::fault_pattern_t;
#(
  parameter int unsigned COLS              = 8,
  parameter int unsigned ROWS              = 2,
  parameter int unsigned FLIT_W            = 64,
  parameter int unsigned FIFO_DEPTH        = 4,
  parameter int unsigned MAX_LEN           = DEFAULT_MAX_LEN,
  parameter bit          BEAD_MIGRATION    = 1'b1,
  parameter int unsigned BEAD_REQUEST_HOLD = DEFAULT_BEAD_REQUEST_HOLD,
  parameter int unsigned BEAD_REST         = DEFAULT_BEAD_REST,
  parameter int unsigned BEAD_FENCE_LIMIT  = DEFAULT_BEAD_FENCE_LIMIT
);

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned WORDS = FLIT_W / 32;
  localparam int unsigned MAX_HOPS = (COLS - 1) + (ROWS - 1);
  localparam longint unsigned HEAD_OFFSET = 5;
  localparam longint unsigned HOP_CYCLES = 3;
  localparam longint unsigned STUCK_CYCLES = 1000;
  localparam int unsigned SWEEP_LEN = 4;
  localparam real SWEEP_START = 0.05;
  localparam real SWEEP_STEP = 0.025;
  localparam real SWEEP_SLACK = 0.05;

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
  logic         [     TILES-1:0]             inj_tvalid;
  logic         [     TILES-1:0]             inj_tready;
  logic         [     TILES-1:0][FLIT_W-1:0] inj_tdata;
  logic         [     TILES-1:0]             inj_tlast;
  logic         [     TILES-1:0]             ej_tvalid;
  logic         [     TILES-1:0]             ej_tready;
  logic         [     TILES-1:0][FLIT_W-1:0] ej_tdata;
  logic         [     TILES-1:0]             ej_tlast;
  logic         [     TILES-1:0]             err_valid;
  err_resp_t    [     TILES-1:0]             err_data;
  logic         [     TILES-1:0]             harvest;
  logic         [     TILES-1:0]             retire_req;
  logic         [     TILES-1:0]             retire_ack;
  tile_status_t [     TILES-1:0]             tile_status;
  logic         [APB_DATA_W-1:0]             prdata;
  logic                                      pready;
  logic                                      pslverr;

  bk_noc #(
    .COLS             (COLS),
    .ROWS             (ROWS),
    .FLIT_W           (FLIT_W),
    .FIFO_DEPTH       (FIFO_DEPTH),
    .MAX_LEN          (MAX_LEN),
    .BEAD_MIGRATION   (BEAD_MIGRATION),
    .BEAD_REQUEST_HOLD(BEAD_REQUEST_HOLD),
    .BEAD_REST        (BEAD_REST),
    .BEAD_FENCE_LIMIT (BEAD_FENCE_LIMIT)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .inj_tvalid_i (inj_tvalid),
    .inj_tready_o (inj_tready),
    .inj_tdata_i  (inj_tdata),
    .inj_tlast_i  (inj_tlast),
    .ej_tvalid_o  (ej_tvalid),
    .ej_tready_i  (ej_tready),
    .ej_tdata_o   (ej_tdata),
    .ej_tlast_o   (ej_tlast),
    .err_valid_o  (err_valid),
    .err_ready_i  ({TILES{1'b1}}),
    .err_data_o   (err_data),
    .harvest_i    (harvest),
    .retire_req_i (retire_req),
    .retire_ack_o (retire_ack),
    .tile_status_o(tile_status),
    .paddr_i      ('0),
    .psel_i       (1'b0),
    .penable_i    (1'b0),
    .pwrite_i     (1'b0),
    .pwdata_i     ('0),
    .pstrb_i      ('0),
    .pprot_i      ('0),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr)
  );

  // Test state
  string                       test_name;
  string                       perf_kind;
  string                       pattern_name;
  fault_pattern_t              pattern;
  logic            [TILES-1:0] enabled;
  int unsigned                 enabled_list       [    $];
  int unsigned                 errors;
  int unsigned                 shortfalls;
  longint unsigned             watchdog;

  packet_t                     source_queue       [TILES]        [$];
  bit                          saturate           [TILES];
  packet_t                     current            [TILES];
  bit                          source_busy        [TILES];
  int unsigned                 source_beat        [TILES];
  int unsigned                 next_id;

  packet_t                     pending            [int unsigned];
  longint unsigned             accept_cycle       [int unsigned];
  longint unsigned             create_cycle       [int unsigned];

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

  string                       traffic;
  int unsigned                 senders            [    $];
  int unsigned                 partner            [TILES];
  bit                          offering;
  int unsigned                 offer_threshold;
  longint unsigned             offered_in_window;
  longint unsigned             moves_in_window;
  logic            [TILES-1:0] bead_moved;
  longint unsigned             latency_sum;
  longint unsigned             network_sum;
  longint unsigned             latency_count;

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
    pending[packet.id]      = packet;
    create_cycle[packet.id] = cycle;
    return packet;
  endfunction

  // Draw an enabled destination other than the source
  function automatic int unsigned random_destination(int unsigned src);
    int unsigned dst;
    if (traffic == "transpose") return partner[src];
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
      if (cycle >= window_start && cycle < window_end) begin
        latency_sum += sink_head_cycle[t] - create_cycle[id];
        network_sum += sink_head_cycle[t] - accept_cycle[id];
        latency_count++;
      end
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
      create_cycle.delete(sink_packet[t].id);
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

  // Report a missed target on a line of its own rather than by $error, so that a known-issue mark
  // can excuse the missed figure and nothing else
  task automatic report(string name, real value, string unit, real target, bit met);
    string verdict;
    if (value != value || value > 1.0e300 || value < -1.0e300) begin
      $error("%s measured %s %s, not a number", name, fixed3(value), unit);
      errors++;
      return;
    end
    if (met) verdict = "met";
    else verdict = "MISSED";
    $display("MEASURED %s %s %s target %s %s", name, fixed3(value), unit, fixed3(target), verdict);
    if (!met) begin
      $display("SHORTFALL %s %s measured %s target %s", test_name, name, fixed3(value), fixed3(
               target));
      shortfalls++;
    end
  endtask

  task automatic finish_test();
    if (pending.num() != 0) begin
      $error("%0d packets were accepted but not delivered", pending.num());
      errors++;
    end
    if (errors != 0) $display("FAIL %s (%0d errors)", test_name, errors);
    else if (shortfalls != 0) $display("MISSED %s (%0d below target)", test_name, shortfalls);
    else $display("PASS %s", test_name);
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

  // Count bead moves over the mesh
  for (genvar y = 0; y < ROWS; y++) begin : g_move_row
    for (genvar x = 0; x < COLS; x++) begin : g_move_col
      assign bead_moved[y*COLS+x] = dut.g_row[y].g_col[x].u_router.bead_move;
    end
  end

  always @(negedge clk) begin
    if (cycle >= window_start && cycle < window_end) moves_in_window += $countones(bead_moved);
  end

  // Bernoulli sources: each sender starts a packet with probability load / SWEEP_LEN per cycle
  always @(negedge clk) begin
    if (offering) begin
      foreach (senders[index]) begin
        if ($urandom < offer_threshold) begin
          source_queue[senders[index]].push_back(
              make_packet(senders[index], random_destination(senders[index]), SWEEP_LEN));
          if (cycle >= window_start && cycle < window_end) offered_in_window += SWEEP_LEN;
        end
      end
    end
  end

  function automatic void open_window(longint unsigned window);
    window_start       = cycle + 1;
    window_end         = window_start + window;
    ejected_in_window  = 0;
    injected_in_window = 0;
    offered_in_window  = 0;
    moves_in_window    = 0;
    latency_sum        = 0;
    network_sum        = 0;
    latency_count      = 0;
  endfunction

  function automatic string mean_text(longint unsigned sum, longint unsigned count);
    return count == 0 ? "n/a" : $sformatf("%0.1f", real'(sum) / real'(count));
  endfunction

  task automatic wait_window();
    while (cycle < window_end + 1) wait_moving();
  endtask

  // Pick the senders and, for transpose traffic, each one's partner
  task automatic choose_senders();
    int unsigned x;
    int unsigned y;
    senders.delete();
    for (int t = 0; t < TILES; t++) begin
      partner[t] = t;
      if (!enabled[t]) continue;
      if (traffic == "transpose") begin
        x = t % COLS;
        y = t / COLS;
        if (x >= ROWS || y >= COLS) continue;
        partner[t] = x * COLS + y;
        if (partner[t] == t || !enabled[partner[t]]) continue;
      end
      senders.push_back(t);
    end
  endtask

  // Show where packets wait: the longest source queue and how many senders hold a backlog
  function automatic void report_queues();
    int unsigned longest;
    int unsigned backlogged;
    longest    = senders[0];
    backlogged = 0;
    foreach (senders[index]) begin
      if (source_queue[senders[index]].size() > source_queue[longest].size())
        longest = senders[index];
      if (source_queue[senders[index]].size() > 4) backlogged++;
    end
    $display(
        "sweep: %0d of %0d senders hold more than 4 queued packets, the most at tile (%0d,%0d) with %0d",
        backlogged, senders.size(), longest % COLS, longest / COLS, source_queue[longest].size());
  endfunction

  // Raise the offered load until the accepted throughput falls behind it, then offer always
  task automatic run_sweep(string figure, real target, bit has_target);
    longint unsigned warmup;
    longint unsigned window;
    real             load;
    real             offered;
    real             accepted;
    real             peak;
    real             peak_load;
    int unsigned     points;
    int unsigned     sources;

    warmup = 500;
    window = 2000;
    void'($value$plusargs("WARMUP=%d", warmup));
    void'($value$plusargs("WINDOW=%d", window));
    choose_senders();
    sources = senders.size();
    $display(
        "sweep: %0dx%0d, FLIT_W %0d, FIFO_DEPTH %0d, BEAD_MIGRATION %0d, %s traffic, %0d-flit packets",
        COLS, ROWS, FLIT_W, FIFO_DEPTH, BEAD_MIGRATION, traffic, SWEEP_LEN);
    $display("sweep: %0d sending tiles, %0d enabled, warm-up %0d and window %0d cycles per point",
             sources, enabled_list.size(), warmup, window);
    if (BEAD_MIGRATION) begin
      $display("sweep: BEAD_REQUEST_HOLD %0d, BEAD_REST %0d, BEAD_FENCE_LIMIT %0d",
               BEAD_REQUEST_HOLD, BEAD_REST, BEAD_FENCE_LIMIT);
    end
    if (pattern_name != "") begin
      $display("MODEL %s enabled %0d bisection %s channel_load %s", pattern_name,
               enabled_list.size(), bound_text(pattern.bisection), bound_text(pattern.channel_load
               ));
    end
    if (sources < 2) begin
      $error("%0d sending tiles, no traffic possible", sources);
      errors++;
      return;
    end
    while (cycle < 64 || (inj_tready & enabled) == '0) @(posedge clk);
    last_eject = cycle;

    // Step the Bernoulli load from SWEEP_START
    peak       = 0.0;
    peak_load  = 0.0;
    points     = 0;
    load       = SWEEP_START;
    forever begin
      offer_threshold = int'(load / real'(SWEEP_LEN) * 4294967296.0);
      offering        = 1'b1;
      repeat (warmup) wait_moving();
      open_window(window);
      wait_window();
      offered  = real'(offered_in_window) / real'(window) / real'(sources);
      accepted = real'(ejected_in_window) / real'(window) / real'(sources);
      points++;
      $display("SWEEP %s load %s offered %s accepted %s head_latency %s network_latency %s cycles",
               figure, fixed3(load), fixed3(offered), fixed3(accepted), mean_text(
               latency_sum, latency_count), mean_text(network_sum, latency_count));
      $display("sweep: %0d bead moves in the window", moves_in_window);
      if (accepted > peak) begin
        peak      = accepted;
        peak_load = load;
      end
      if (accepted < offered * (1.0 - SWEEP_SLACK)) break;
      load += SWEEP_STEP;
      if (load > 1.0 + SWEEP_STEP / 2.0) begin
        $error("accepted throughput kept up with an offered load of 1.0");
        errors++;
        break;
      end
    end
    offering = 1'b0;
    $display("sweep: accepted fell more than %0d %% behind offered at load %s after %0d points",
             int'(SWEEP_SLACK * 100.0), fixed3(load), points);
    report_queues();

    // Offer at every sender in every cycle, for comparison with earlier releases
    foreach (senders[index]) saturate[senders[index]] = 1'b1;
    repeat (warmup) wait_moving();
    open_window(window);
    wait_window();
    foreach (senders[index]) saturate[senders[index]] = 1'b0;
    accepted = real'(ejected_in_window) / real'(window) / real'(sources);
    $display("SWEEP %s always offering, accepted %s head_latency %s network_latency %s cycles",
             figure, fixed3(accepted), mean_text(latency_sum, latency_count), mean_text(
             network_sum, latency_count));
    window_start = '1;
    window_end   = '1;

    // Report the peak of the sweep
    if (has_target) begin
      report(figure, peak, "flit/node/cycle", target, peak >= target);
    end else begin
      $display("MEASURED %s %s flit/node/cycle figure", figure, fixed3(peak));
    end
    $display("sweep: peak at offered load %s", fixed3(peak_load));
    $display("sweep: draining %0d packets", pending.num());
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
    shortfalls = 0;
    next_id = 1;
    window_start = '1;
    window_end = '1;
    ejected_in_window = 0;
    injected_in_window = 0;
    delivered_packets = 0;
    check_gapless = 1'b0;
    line_source_open = 1'b0;
    offering = 1'b0;
    offered_in_window = 0;
    latency_sum = 0;
    network_sum = 0;
    latency_count = 0;
    watchdog = 200000;
    for (int t = 0; t < TILES; t++) begin
      saturate[t]          = 1'b0;
      sink_beat[t]         = 0;
      sink_head_offered[t] = 1'b0;
    end

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "perf";
    if (!$value$plusargs("PERF=%s", perf_kind)) perf_kind = test_name;
    if (!$value$plusargs("PATTERN=%s", pattern_name)) pattern_name = "";
    traffic = (perf_kind == "transpose") ? "transpose" : "uniform";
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
      "long_packet":       run_zero_load(MAX_LEN);
      "saturation": begin
        if ($test$plusargs("FIGURE")) begin
          run_sweep($sformatf(
                    "saturation_throughput_depth%0d_migration%0d", FIFO_DEPTH, BEAD_MIGRATION), 0.0,
                    1'b0);
        end else begin
          run_sweep("saturation_throughput", 0.30, 1'b1);
        end
      end
      "harvest":           run_sweep($sformatf("harvest_throughput_%s", pattern_name), 0.20, 1'b1);
      "transpose": begin
        run_sweep($sformatf("transpose_throughput_migration%0d", BEAD_MIGRATION), 0.0, 1'b0);
      end
      default: begin
        $error("unknown performance test %s", perf_kind);
        errors++;
      end
    endcase
    finish_test();
  end

endmodule
