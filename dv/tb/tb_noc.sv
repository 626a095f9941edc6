// Mesh testbench

module tb_noc
  import bk_pkg::*;
  import tb_noc_pkg::*;
  import tb_pattern_pkg::fault_pattern_t;
#(
  parameter int unsigned COLS           = 4,
  parameter int unsigned ROWS           = 4,
  parameter int unsigned FLIT_W         = 64,
  parameter int unsigned FIFO_DEPTH     = 4,
  parameter bit          BEAD_MIGRATION = 1'b1
);

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned TREE_DEPTH = (ROWS - 1) + (COLS - 1);
  localparam int unsigned MAP_WORDS = (TILES + 31) / 32;
  // Boot bound with one join round, which no pattern of the tests exceeds
  localparam longint unsigned BOOT_LIMIT = 12 * TILES + 77 * (2 * TREE_DEPTH + 4)
                                         + MAP_WORDS * (2 * TREE_DEPTH + 3);
  localparam int unsigned CLOCK_HALF = 5;

  // Name the global-window registers
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD0 = 12'h004;
  localparam logic [11:0] REG_BUILD1 = 12'h008;
  localparam logic [11:0] REG_EPOCH = 12'h00C;
  localparam logic [11:0] REG_SCRATCH = 12'h010;
  localparam logic [31:0] ID_VALUE = 32'h424B_0100;
  localparam logic [3:0] PHASE_BOOT_VALUE = 4'd0;
  localparam logic [3:0] PHASE_RESUME_VALUE = 4'd5;
  localparam logic [3:0] PHASE_RUN_VALUE = 4'd6;
  localparam logic [3:0] PHASE_CUT_VALUE = 4'd9;
  localparam logic [3:0] PHASE_JOIN_VALUE = 4'd10;

  logic                                           clk;
  logic                                           rst_n;

  logic            [       TILES-1:0]             inj_tvalid;
  logic            [       TILES-1:0]             inj_tready;
  logic            [       TILES-1:0][FLIT_W-1:0] inj_tdata;
  logic            [       TILES-1:0]             inj_tlast;
  logic            [       TILES-1:0]             ej_tvalid;
  logic            [       TILES-1:0]             ej_tready;
  logic            [       TILES-1:0][FLIT_W-1:0] ej_tdata;
  logic            [       TILES-1:0]             ej_tlast;
  logic            [       TILES-1:0]             err_valid;
  logic            [       TILES-1:0]             err_ready;
  err_resp_t       [       TILES-1:0]             err_data;
  logic            [       TILES-1:0]             harvest;
  logic            [       TILES-1:0]             retire_req;
  logic            [       TILES-1:0]             retire_ack;
  logic            [       TILES-1:0]             source_busy;

  logic            [  APB_ADDR_W-1:0]             paddr;
  logic                                           psel;
  logic                                           penable;
  logic                                           pwrite;
  logic            [  APB_DATA_W-1:0]             pwdata;
  logic            [APB_DATA_W/8-1:0]             pstrb;
  logic            [             2:0]             pprot;
  logic            [  APB_DATA_W-1:0]             prdata;
  logic                                           pready;
  logic                                           pslverr;

  string                                          test_name;
  string                                          pattern_name;
  fault_pattern_t                                 pattern;
  longint unsigned                                watchdog;
  int unsigned                                    stall_limit;
  longint unsigned                                release_cycle;
  longint unsigned                                first_accept;
  logic            [       TILES-1:0]             ack_expected;
  logic            [       TILES-1:0]             ack_seen;

  // Skip the first clock edge of a reset in output checks, because a flop whose reset net
  // starts low from a random initial state sees no falling edge and resets only at that edge.
  int unsigned                                    reset_edges;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // Count cycles at the falling edge, so every rising-edge process sees one number
  always @(negedge clk) begin
    env.cycle++;
  end

  bk_noc #(
    .COLS          (COLS),
    .ROWS          (ROWS),
    .FLIT_W        (FLIT_W),
    .FIFO_DEPTH    (FIFO_DEPTH),
    .BEAD_MIGRATION(BEAD_MIGRATION)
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
    .err_ready_i (err_ready),
    .err_data_o  (err_data),
    .harvest_i   (harvest),
    .retire_req_i(retire_req),
    .retire_ack_o(retire_ack),
    .paddr_i     (paddr),
    .psel_i      (psel),
    .penable_i   (penable),
    .pwrite_i    (pwrite),
    .pwdata_i    (pwdata),
    .pstrb_i     (pstrb),
    .pprot_i     (pprot),
    .prdata_o    (prdata),
    .pready_o    (pready),
    .pslverr_o   (pslverr)
  );

  // Tap every turn controller and allocator for the bead monitor
  wire  [TILES-1:0]                                       alive_tap;
  wire  [TILES-1:0][        NUM_TURNS-1:0]                perm_tap;
  wire  [TILES-1:0][$bits(bead_pos_e)-1:0]                cw_tap;
  wire  [TILES-1:0][$bits(bead_pos_e)-1:0]                ccw_tap;
  wire  [TILES-1:0][        NUM_PORTS-1:0][NUM_PORTS-1:0] lock_tap;
  logic                                                   bead_check;

  for (genvar tile = 0; tile < TILES; tile++) begin : g_bead_tap
    assign alive_tap[tile] = dut.side_out[tile][NORTH].alive;
    assign perm_tap[tile]  = dut.g_row[tile/COLS].g_col[tile%COLS].u_router.u_turn_ctl.perm_o;
    assign cw_tap[tile]    = dut.g_row[tile/COLS].g_col[tile%COLS].u_router.u_turn_ctl.cw_o;
    assign ccw_tap[tile]   = dut.g_row[tile/COLS].g_col[tile%COLS].u_router.u_turn_ctl.ccw_o;
    assign lock_tap[tile]  = dut.g_row[tile/COLS].g_col[tile%COLS].u_router.u_alloc.lock_o;
  end

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    tb_tile #(
      .TILE  (tile),
      .FLIT_W(FLIT_W)
    ) u_tile (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .inj_tvalid_o(inj_tvalid[tile]),
      .inj_tready_i(inj_tready[tile]),
      .inj_tdata_o (inj_tdata[tile]),
      .inj_tlast_o (inj_tlast[tile]),
      .ej_tvalid_i (ej_tvalid[tile]),
      .ej_tready_o (ej_tready[tile]),
      .ej_tdata_i  (ej_tdata[tile]),
      .ej_tlast_i  (ej_tlast[tile]),
      .err_valid_i (err_valid[tile]),
      .err_ready_o (err_ready[tile]),
      .err_data_i  (err_data[tile]),
      .busy_o      (source_busy[tile])
    );
  end

  tb_apb u_apb (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .paddr_o  (paddr),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .prdata_i (prdata),
    .pready_i (pready),
    .pslverr_i(pslverr)
  );

  tb_link_monitor #(
    .COLS          (COLS),
    .ROWS          (ROWS),
    .FLIT_W        (FLIT_W),
    .BEAD_MIGRATION(BEAD_MIGRATION)
  ) u_monitor (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .link_ctl_i (dut.link_out_ctl),
    .link_data_i(dut.link_out_data),
    .ej_tvalid_i(ej_tvalid),
    .ej_tready_i(ej_tready),
    .ej_tdata_i (ej_tdata),
    .ej_tlast_i (ej_tlast),
    .perm_i     (perm_tap)
  );

  // Arm the bead monitor once the first ingress opens, when every bead is loaded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bead_check <= 1'b0;
    else if (inj_tready != '0) bead_check <= 1'b1;
  end

  tb_bead_monitor #(
    .COLS          (COLS),
    .ROWS          (ROWS),
    .BEAD_MIGRATION(BEAD_MIGRATION)
  ) u_bead_monitor (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .check_i(bead_check),
    .alive_i(alive_tap),
    .perm_i (perm_tap),
    .cw_i   (cw_tap),
    .ccw_i  (ccw_tap),
    .lock_i (lock_tap)
  );

  // Check outputs during reset and unrequested acknowledges
  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n) begin
      if (reset_edges != 0 &&
          (inj_tready !== '0 || ej_tvalid !== '0 || err_valid !== '0 || retire_ack !== '0)) begin
        env.fail(
            $sformatf(
            "outputs high during reset: inj_tready 0x%0h ej_tvalid 0x%0h", inj_tready, ej_tvalid));
        env.fail($sformatf("  err_valid 0x%0h retire_ack 0x%0h", err_valid, retire_ack));
      end
    end else if ((retire_ack & ~ack_expected) != '0) begin
      env.fail(
          $sformatf(
          "retire_ack 0x%0h raised for a tile that did not request it", retire_ack & ~ack_expected
          ));
    end
  end

  // Report acknowledge changes
  always @(posedge clk) begin
    if (rst_n && retire_ack != ack_seen) begin
      $display("cycle %0d: retire_ack 0x%0h", env.cycle, retire_ack);
    end
    ack_seen <= rst_n ? retire_ack : '0;
  end

  // Note the first stream beat taken after a reset
  always @(posedge clk) begin
    if (rst_n && first_accept == 0 && (inj_tvalid & inj_tready) != '0) begin
      first_accept = env.cycle;
    end
  end

  // Stop a hung test
  always @(posedge clk) begin
    if (env.cycle == watchdog) begin
      env.fail($sformatf("watchdog expired after %0d cycles", watchdog));
      env.report_outstanding();
      $display("FAIL %s: watchdog", test_name);
      $finish;
    end
  end

  function automatic logic [APB_ADDR_W-1:0] global_addr(logic [11:0] offset);
    return {APB_SEL_GLOBAL, 6'b0, offset};
  endfunction

  // Access the APB port and check the response
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] rdata,
                          input bit expect_error = 0, input bit expect_no_wait = 1);
    logic        error;
    int unsigned waits;
    u_apb.read(addr, rdata, error, waits);
    if (error != expect_error) begin
      env.fail($sformatf("APB read of 0x%05h: pslverr %0b, expected %0b", addr, error, expect_error
               ));
    end
    if (expect_no_wait && waits != 0) begin
      env.fail($sformatf("APB read of 0x%05h took %0d wait states", addr, waits));
    end
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF, input bit expect_error = 0,
                           input bit expect_no_wait = 1);
    logic        error;
    int unsigned waits;
    u_apb.write(addr, wdata, strb, error, waits);
    if (error != expect_error) begin
      env.fail($sformatf("APB write of 0x%05h: pslverr %0b, expected %0b", addr, error, expect_error
               ));
    end
    if (expect_no_wait && waits != 0) begin
      env.fail($sformatf("APB write of 0x%05h took %0d wait states", addr, waits));
    end
  endtask

  task automatic apb_expect(input logic [11:0] offset, input logic [31:0] value, string what);
    logic [31:0] rdata;
    apb_read(global_addr(offset), rdata);
    if (rdata !== value) begin
      env.fail($sformatf("%s reads 0x%08h, expected 0x%08h", what, rdata, value));
    end
  endtask

  // Reset the block, every tile model and the scoreboard
  task automatic assert_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    env.forget();
    repeat (cycles) @(posedge clk);
  endtask

  // Release at a falling edge, so the next rising edge starts the first cycle
  task automatic release_reset();
    @(negedge clk);
    rst_n        = 1'b1;
    first_accept = 0;
    @(posedge clk);
    release_cycle = env.cycle;
  endtask

  // Poll the epoch register until the run phase
  task automatic wait_boot();
    logic            [31:0] epoch;
    int unsigned            reads = 0;
    longint unsigned        last_boot_read = 0;
    forever begin
      apb_read(global_addr(REG_EPOCH), epoch, 0, reads != 0);
      if (reads++ == 0 && epoch[3:0] != PHASE_BOOT_VALUE) begin
        env.fail($sformatf("first access after reset reads phase %0d, expected boot", epoch[3:0]));
      end
      if (epoch[3:0] == PHASE_RUN_VALUE) break;
      if (epoch[3:0] > PHASE_RESUME_VALUE
          && !(epoch[3:0] inside {PHASE_CUT_VALUE, PHASE_JOIN_VALUE})) begin
        env.fail($sformatf("phase %0d during boot", epoch[3:0]));
      end
      last_boot_read = env.cycle;
      if (env.cycle - release_cycle > BOOT_LIMIT) begin
        env.fail($sformatf("boot not done %0d cycles after reset", BOOT_LIMIT));
        break;
      end
    end
    $display("cycle %0d: boot done %0d cycles after reset, %0d epoch reads", env.cycle,
             env.cycle - release_cycle, reads);
    if (first_accept != 0 && first_accept <= last_boot_read) begin
      env.fail($sformatf(
               "stream beat taken in cycle %0d, epoch register read boot in cycle %0d",
               first_accept,
               last_boot_read
               ));
    end

    // The resume command reaches the far corner of the tree within D + 2 cycles of the run phase
    repeat (COLS + ROWS) @(posedge clk);
    if ((retire_ack & ack_expected) != ack_expected) begin
      env.fail($sformatf(
               "retire_ack 0x%0h %0d cycles after the run phase, expected 0x%0h",
               retire_ack,
               COLS + ROWS,
               ack_expected
               ));
    end
  endtask

  task automatic boot();
    repeat (5) @(posedge clk);
    release_reset();
    wait_boot();
  endtask

  // Hold the faults of a model pattern through reset and expect its disabled tiles
  task automatic load_pattern();
    string folder;
    string problem;
    if (tb_pattern_pkg::is_fixed(pattern_name)) begin
      problem = tb_pattern_pkg::fixed(pattern_name, COLS, ROWS, pattern);
    end else if (!$value$plusargs("REGIONS=%s", folder)) begin
      env.fail($sformatf("pattern %s needs the region tables (+REGIONS)", pattern_name));
      return;
    end else begin
      problem = tb_pattern_pkg::load(folder, pattern_name, COLS, ROWS, pattern);
    end
    if (problem != "") begin
      env.fail(problem);
      return;
    end
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      harvest[tile]           = pattern.harvest[tile];
      retire_req[tile]        = pattern.retire[tile];
      ack_expected[tile]      = pattern.retire[tile];
      env.tile_disabled[tile] = !pattern.enabled[tile];
    end
    env.route_around = 1'b1;
    $display("pattern %s: %0d of %0d tiles enabled, fuses 0x%0h, retire requests 0x%0h",
             pattern_name, pattern.enabled_count, TILES, harvest, retire_req);
    tb_pattern_pkg::print_map(pattern);
  endtask

  // Run until every packet and error response is accounted for
  task automatic drain(string phase);
    int unsigned     progress;
    int unsigned     last_progress = 0;
    int unsigned     quiet = 0;
    longint unsigned start = env.cycle;
    int unsigned     delivered_before = env.delivered_count;
    bit              saw_busy = 1'b0;
    $display("cycle %0d: %s: %0d packets to send", env.cycle, phase,
             env.queued_packets() + $countones(source_busy));
    forever begin
      @(posedge clk);
      if (!dut.tree_up_out[0].idle) saw_busy = 1'b1;
      if (env.sources_empty() && source_busy == '0 && env.outstanding() == 0) break;
      progress = env.accepted_count + env.refused_count + env.delivered_count + env.err_count;
      if (progress != last_progress) begin
        last_progress = progress;
        quiet         = 0;
      end else if (++quiet == stall_limit) begin
        env.fail($sformatf("%s: no progress for %0d cycles", phase, stall_limit));
        env.report_outstanding();
        return;
      end
      if ((env.cycle - start) % 5000 == 0) begin
        $display("cycle %0d: %s: %0d delivered, %0d error responses, %0d outstanding", env.cycle,
                 phase, env.delivered_count, env.err_count, env.outstanding());
      end
    end

    // Wait for late or duplicate traffic
    repeat (64) begin
      @(posedge clk);
      if (!dut.tree_up_out[0].idle) saw_busy = 1'b1;
    end
    if (u_monitor.in_flight() != 0) begin
      env.fail($sformatf(
               "%s: %0d heads still inside the network after delivery", phase, u_monitor.in_flight()
               ));
    end

    // The drain report reaching the root follows the traffic
    if (!dut.tree_up_out[0].idle) begin
      env.fail($sformatf("%s: the control tree reports the mesh busy after delivery", phase));
    end
    if (env.delivered_count != delivered_before && !saw_busy) begin
      env.fail($sformatf("%s: the control tree never reported the mesh busy during traffic", phase
               ));
    end
    $display("cycle %0d: %s done: %0d delivered, %0d refused, %0d error responses in total",
             env.cycle, phase, env.delivered_count, env.refused_count, env.err_count);
  endtask

  // Run every pair at four lengths
  task automatic test_all_pairs();
    int unsigned lengths   [4] = '{1, 2, 4, 16};
    int unsigned total = 0;
    foreach (lengths[index]) begin
      for (int unsigned src = 0; src < TILES; src++) begin
        for (int unsigned dst = 0; dst < TILES; dst++) begin
          void'(env.send_to(src, dst, lengths[index]));
          total++;
        end
      end
    end
    env.shuffle_sources();
    drain("all pairs");
    if (env.delivered_count != total) begin
      env.fail($sformatf("%0d packets delivered, expected %0d", env.delivered_count, total));
    end
  endtask

  task automatic test_uniform_random(int unsigned default_count);
    int unsigned count = default_count;
    void'($value$plusargs("PACKETS=%d", count));
    env.random_knobs(1, 1);
    env.queue_uniform(count, 4, 1);
    drain("uniform random");
    if (env.delivered_count + env.refused_count != count) begin
      env.fail($sformatf(
               "%0d delivered and %0d refused of %0d packets",
               env.delivered_count,
               env.refused_count,
               count
               ));
    end
  endtask

  task automatic test_refusals();
    env.random_knobs(1, 1);

    // Send every refusal code from every tile, between good packets
    for (int unsigned src = 0; src < TILES; src++) begin
      void'(env.send(src, $urandom_range(15, COLS), $urandom_range(ROWS - 1, 0), 4));
      void'(env.send(src, $urandom_range(COLS - 1, 0), $urandom_range(15, ROWS), 1));
      void'(env.send(src, 15, 15, 16, 16));
      void'(env.send_to(src, env.pick_destination(src), $urandom_range(PACKET_MAX_LEN, 1)));
      void'(env.send(src, src % COLS, src / COLS, 0, 1));
      void'(env.send(src, 15, 15, 0, 3));
      void'(env.send(src, src % COLS, src / COLS, 17, 17));
      void'(env.send(src, 0, 0, 31, 2));
      void'(env.send(src, 15, 0, $urandom_range(31, 17), $urandom_range(5, 1)));
      void'(env.send_to(src, env.pick_destination(src), $urandom_range(PACKET_MAX_LEN, 1)));
    end
    drain("refusal codes");
    if (env.refused_count != 8 * TILES || env.err_count != 8 * TILES) begin
      env.fail($sformatf(
               "%0d refused and %0d error responses, expected %0d each",
               env.refused_count,
               env.err_count,
               8 * TILES
               ));
    end
  endtask

  task automatic test_refusals_stall();
    int unsigned stalled_tile = $urandom_range(TILES - 1, 0);
    int unsigned taken;
    env.random_knobs(1, 1);

    // Queue refusals behind an error channel that is never ready
    $display("cycle %0d: holding err_ready low at tile %0d", env.cycle, stalled_tile);
    env.err_ready_pct[stalled_tile] = 0;
    env.gap_pct[stalled_tile]       = 0;
    repeat (2) @(posedge clk);
    for (int unsigned index = 0; index < 6; index++) begin
      void'(env.send(stalled_tile, COLS + index % 4, 0, 1));
    end
    void'(env.send_to(stalled_tile, env.pick_destination(stalled_tile), 4));
    env.check_err_stall = 1;
    repeat (300) @(posedge clk);

    // Check the ingress holds with one response waiting, one due and at most one more beat
    taken = env.refused_count + env.accepted_count;
    $display("cycle %0d: %0d packets taken during the stall", env.cycle, taken);
    if (!err_valid[stalled_tile]) env.fail("no error response waiting at the stalled tile");
    if (taken < 2 || taken > 3) begin
      env.fail($sformatf(
               "%0d packets taken while the error channel was full, expected 2 or 3", taken));
    end
    if (inj_tready[stalled_tile]) begin
      env.fail("inj_tready high while the error channel is full and a response is due");
    end

    // Release the channel and take every response in order
    env.check_err_stall             = 0;
    env.err_ready_pct[stalled_tile] = 100;
    drain("error channel stall");
  endtask

  task automatic test_tlast_mismatch();
    int unsigned cases[][2] = '{
        '{16, 1},
        '{16, 8},
        '{4, 3},
        '{2, 1},
        '{16, 15},
        '{1, 2},
        '{1, 40},
        '{4, 5},
        '{16, 17},
        '{16, 48},
        '{3, 30}
    };
    env.random_knobs(0, 1);
    for (int unsigned src = 0; src < TILES; src++) begin
      foreach (cases[index]) begin
        int unsigned dst = env.pick_destination(src);
        void'(env.send(src, dst % COLS, dst / COLS, cases[index][0], cases[index][1]));
        dst = env.pick_destination(src);
        void'(env.send_to(src, dst, $urandom_range(PACKET_MAX_LEN, 1)));
      end
      void'(env.send(src, src % COLS, src / COLS, 0, 5));
      void'(env.send(src, src % COLS, src / COLS, 20, 2));
      void'(env.send(src, 15, 15, 4, 9));
    end
    env.shuffle_sources();
    drain("gapless mismatches");
    if (env.delivered_count != 22 * TILES || env.err_count != 14 * TILES) begin
      env.fail($sformatf(
               "%0d delivered and %0d error responses, expected %0d and %0d",
               env.delivered_count,
               env.err_count,
               22 * TILES,
               14 * TILES
               ));
    end
    env.random_knobs(1, 1);
    env.queue_uniform(50 * TILES / 4, 40, 1);
    drain("mismatches with gaps");
  endtask

  // Send length mismatches while every error channel is held full
  task automatic test_tlast_stall();
    int unsigned cases[][2] = '{'{4, 2}, '{16, 3}, '{8, 2}, '{4, 9}, '{2, 1}, '{16, 20}};
    env.random_knobs(0, 0);
    for (int unsigned src = 0; src < TILES; src++) begin
      env.err_ready_pct[src] = 0;
      void'(env.send(src, COLS, 0, 1));
      foreach (cases[index]) begin
        int unsigned dst = env.pick_destination(src);
        void'(env.send(src, dst % COLS, dst / COLS, cases[index][0], cases[index][1]));
      end
    end
    repeat (400) @(posedge clk);
    $display("cycle %0d: releasing the error channels with %0d responses waiting", env.cycle,
             $countones(err_valid));
    for (int unsigned src = 0; src < TILES; src++) env.err_ready_pct[src] = 40;
    drain("mismatches behind a full error channel");
    if (env.delivered_count != 6 * TILES || env.err_count != 7 * TILES) begin
      env.fail($sformatf(
               "%0d delivered and %0d error responses, expected %0d and %0d",
               env.delivered_count,
               env.err_count,
               6 * TILES,
               7 * TILES
               ));
    end
  endtask

  // Reset in traffic, then access and offer a beat in the first cycle after it
  task automatic reset_in_traffic();
    logic        [31:0] scratch;
    int unsigned        run_cycles = $urandom_range(1500, 300);
    int unsigned        reset_cycles = $urandom_range(8, 1);

    scratch = $urandom | 32'h1;
    apb_write(global_addr(REG_SCRATCH), scratch);
    apb_expect(REG_SCRATCH, scratch, "SCRATCH before reset");
    env.random_knobs(1, 1);
    env.queue_uniform(40 * TILES, 4, 1);
    repeat (run_cycles) @(posedge clk);
    $display("cycle %0d: reset for %0d cycles with %0d packets outstanding and %0d queued",
             env.cycle, reset_cycles, env.outstanding(), env.queued_packets());

    assert_reset(reset_cycles);
    env.random_knobs(0, 0);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      void'(env.send_to(tile, env.pick_destination(tile), $urandom_range(PACKET_MAX_LEN, 1)));
    end
    release_reset();
    #1;
    if (inj_tvalid != '1) begin
      env.fail("stream beats not offered in the first cycle after reset");
    end
    wait_boot();
    apb_expect(REG_SCRATCH, 32'h0, "SCRATCH after reset");
    drain("first packets after reset");

    env.random_knobs(1, 1);
    env.queue_uniform(20 * TILES, 4, 1);
    drain("traffic after reset");
  endtask

  task automatic test_reset_mid_traffic();
    int unsigned boot_cycles = $urandom_range(2 * TREE_DEPTH, 2);
    reset_in_traffic();
    reset_in_traffic();

    // Reset again while the block boots
    assert_reset($urandom_range(4, 1));
    release_reset();
    repeat (boot_cycles) @(posedge clk);
    $display("cycle %0d: reset %0d cycles into boot", env.cycle, boot_cycles);
    assert_reset($urandom_range(4, 1));
    release_reset();
    wait_boot();
    env.random_knobs(1, 1);
    env.queue_uniform(20 * TILES, 4, 1);
    drain("traffic after a reset during boot");
  endtask

  task automatic test_apb_global();
    logic [31:0] scratch;
    logic [31:0] rdata;
    logic [31:0] epoch;
    logic [31:0] build0;
    logic [31:0] build1;
    build0 = 32'(COLS) | (32'(ROWS) << 8) | (32'(FIFO_DEPTH) << 16);
    build1 = 32'(FLIT_W % 1024) | (32'(PACKET_MAX_LEN) << 16) | (32'(REGION_RECORDS) << 24);

    // Read identity and build
    apb_expect(REG_ID, ID_VALUE, "ID");
    apb_expect(REG_BUILD0, build0, "BUILD0");
    apb_expect(REG_BUILD1, build1, "BUILD1");
    apb_read(global_addr(REG_EPOCH), epoch);
    if (epoch[3:0] != PHASE_RUN_VALUE) env.fail($sformatf("EPOCH reads 0x%08h", epoch));

    // Write the read-only registers
    apb_write(global_addr(REG_ID), $urandom);
    apb_write(global_addr(REG_BUILD0), $urandom, 4'hF);
    apb_write(global_addr(REG_BUILD1), $urandom, 4'h5);
    apb_write(global_addr(REG_EPOCH), $urandom);
    apb_expect(REG_ID, ID_VALUE, "ID after a write");
    apb_expect(REG_BUILD0, build0, "BUILD0 after a write");
    apb_expect(REG_BUILD1, build1, "BUILD1 after a write");
    apb_expect(REG_EPOCH, epoch, "EPOCH after a write");

    // Write scratch with byte strobes
    apb_expect(REG_SCRATCH, 32'h0, "SCRATCH after reset");
    scratch = 32'h0;
    for (int unsigned index = 0; index < 40; index++) begin
      logic [31:0] value = $urandom;
      logic [ 3:0] strb = (index == 0) ? 4'hF : 4'($urandom);
      for (int unsigned lane = 0; lane < 4; lane++) begin
        if (strb[lane]) scratch[lane*8+:8] = value[lane*8+:8];
      end
      apb_write(global_addr(REG_SCRATCH | 12'($urandom_range(3, 0))), value, strb);
      apb_expect(REG_SCRATCH | 12'($urandom_range(3, 0)), scratch, "SCRATCH");
    end

    // Access unmapped global offsets
    for (int unsigned index = 0; index < 24; index++) begin
      logic [11:0] offset = (index < 4) ? 12'h014 + 12'(index * 4) : 12'($urandom_range(4095, 20));
      apb_read(global_addr(offset), rdata, 1, 0);
      apb_write(global_addr(offset), $urandom, 4'($urandom), 1, 0);
    end
    for (int unsigned index = 0; index < 8; index++) begin
      logic [19:0] addr = {2'b00, 6'($urandom_range(63, 1)), REG_SCRATCH};
      apb_read(addr, rdata, 1, 0);
      apb_write(addr, $urandom, 4'hF, 1, 0);
    end

    // Access router and unmapped windows
    for (int unsigned index = 0; index < 24; index++) begin
      logic [19:0] addr = {2'(index % 3 + 1), 18'($urandom)};
      apb_read(addr, rdata, 1, 0);
      apb_write(addr, $urandom, 4'hF, 1, 0);
    end
    apb_expect(REG_SCRATCH, scratch, "SCRATCH after refused writes");

    // Check the epoch count stays put
    repeat (100) @(posedge clk);
    apb_expect(REG_EPOCH, epoch, "EPOCH later");
    if (u_apb.accesses < 200) env.fail("too few APB accesses ran");
  endtask

  // Run every pair of a fault pattern, disabled tiles included
  task automatic test_region_pairs();
    int unsigned lengths       [3] = '{1, 4, 16};
    int unsigned delivered = 0;
    int unsigned refused = 0;
    foreach (lengths[index]) begin
      for (int unsigned src = 0; src < TILES; src++) begin
        for (int unsigned dst = 0; dst < TILES; dst++) begin
          void'(env.send_to(src, dst, lengths[index]));
          if (env.tile_disabled[src] || env.tile_disabled[dst]) refused++;
          else delivered++;
        end
      end
    end
    env.shuffle_sources();
    drain("region pairs");
    if (env.delivered_count != delivered || env.refused_count != refused ||
        env.err_count != refused) begin
      env.fail($sformatf(
               "%0d delivered, %0d refused, %0d error responses, expected %0d, %0d, %0d",
               env.delivered_count,
               env.refused_count,
               env.err_count,
               delivered,
               refused,
               refused
               ));
    end
  endtask

  // Send random traffic around the regions, some of it from or to disabled tiles
  task automatic test_region_random(int unsigned default_count);
    int unsigned count = default_count;
    void'($value$plusargs("PACKETS=%d", count));
    env.random_knobs(1, 1);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned src;
      if (env.chance(8)) begin
        src = $urandom_range(TILES - 1, 0);
        void'(env.send_to(src, $urandom_range(TILES - 1, 0), $urandom_range(PACKET_MAX_LEN, 1)));
      end else if (env.chance(3)) begin
        env.send_bad(env.pick_source());
      end else begin
        src = env.pick_source();
        void'(env.send_to(src, env.pick_destination(src), $urandom_range(PACKET_MAX_LEN, 1), 1));
      end
    end
    drain("random traffic around regions");
    if (env.delivered_count + env.refused_count != count) begin
      env.fail($sformatf(
               "%0d delivered and %0d refused of %0d packets",
               env.delivered_count,
               env.refused_count,
               count
               ));
    end
  endtask

  // Split text at every separator
  function automatic void split(string text, byte separator, ref string parts[$]);
    int start = 0;
    for (int index = 0; index <= text.len(); index++) begin
      if (index == text.len() || text[index] == separator) begin
        if (index > start) parts.push_back(text.substr(start, index - 1));
        start = index + 1;
      end
    end
  endfunction

  // Start fixed flows together and repeat them, so a ring of waits shows up as a stall
  task automatic test_flows();
    string       flow_text;
    string       length_text;
    string       flows        [$];
    string       lengths      [$];
    int unsigned sources      [$];
    int unsigned targets      [$];
    int unsigned repeats = 40;
    int unsigned total = 0;
    if (!$value$plusargs("FLOWS=%s", flow_text)) begin
      env.fail("no flows given (+FLOWS=SX,SY>DX,DY;...)");
      return;
    end
    if (!$value$plusargs("FLOW_LEN=%s", length_text)) length_text = "8";
    void'($value$plusargs("FLOW_REPEAT=%d", repeats));
    split(flow_text, ";", flows);
    split(length_text, ",", lengths);

    // Read the flows
    foreach (flows[index]) begin
      int unsigned src_x;
      int unsigned src_y;
      int unsigned dst_x;
      int unsigned dst_y;
      if ($sscanf(
              flows[index], "%d,%d>%d,%d", src_x, src_y, dst_x, dst_y
          ) != 4 || src_x >= COLS || src_y >= ROWS || dst_x >= COLS || dst_y >= ROWS) begin
        env.fail($sformatf("cannot read flow '%s'", flows[index]));
        return;
      end
      sources.push_back(src_y * COLS + src_x);
      targets.push_back(dst_y * COLS + dst_x);
      if (env.tile_disabled[sources[$]] || env.tile_disabled[targets[$]]) begin
        env.fail($sformatf("flow %s starts or ends at a disabled tile", flows[index]));
      end
      $display("flow %0d: (%0d,%0d) to (%0d,%0d)", index, src_x, src_y, dst_x, dst_y);
    end
    if (flows.size() == 0 || lengths.size() == 0) begin
      env.fail($sformatf("no flows in '%s' or no lengths in '%s'", flow_text, length_text));
      return;
    end

    // Queue every repeat at once, so all sources start in one cycle and send gapless
    for (int unsigned round = 0; round < repeats; round++) begin
      int unsigned len = lengths[round%lengths.size()].atoi();
      foreach (sources[index]) begin
        void'(env.send_to(sources[index], targets[index], len));
        total++;
      end
    end
    $display("cycle %0d: %0d flows, %0d rounds, lengths %s, stall limit %0d cycles", env.cycle,
             flows.size(), repeats, length_text, stall_limit);
    drain("flows");
    if (env.delivered_count != total) begin
      env.fail($sformatf("%0d packets delivered, expected %0d", env.delivered_count, total));
    end
  endtask

  // Check what the bead monitor reports for one planted fault, then clear it
  function automatic void expect_planted(string fault, string expected);
    string seen;
    seen = u_bead_monitor.kinds_seen();
    if (seen != expected) begin
      env.fail($sformatf("bead monitor on %s: reported '%s', expected '%s'", fault, seen, expected
               ));
    end else begin
      $display("cycle %0d: bead monitor on %s: reported '%s' as expected", env.cycle, fault, seen);
    end
    u_bead_monitor.clear_violations();
  endfunction

  // Plant faults on the taps of column 1 and check that the bead monitor names each one
  task automatic test_bead_monitor();
    localparam int unsigned ROW0 = 1;
    localparam int unsigned ROW1 = COLS + 1;
    localparam int unsigned ROW2 = (ROWS > 2) ? 2 * COLS + 1 : COLS + 1;
    string moved = BEAD_MIGRATION ? "" : "bead moved without migration";
    if (ROWS < 3) begin
      env.fail("the bead monitor self-test needs three rows");
      return;
    end
    u_bead_monitor.expect_violations = 1'b1;
    u_bead_monitor.clear_violations();
    repeat (4) @(posedge clk);
    expect_planted("the booted mesh", "");

    // Open a right boundary of each kind
    force perm_tap[ROW1][TURN_ES] = 1'b1;
    repeat (3) @(posedge clk);
    release perm_tap[ROW1][TURN_ES];
    repeat (3) @(posedge clk);
    expect_planted("ES at (1,1) above SW at (1,0)", "clockwise right boundary");
    force perm_tap[ROW0][TURN_EN] = 1'b1;
    repeat (3) @(posedge clk);
    release perm_tap[ROW0][TURN_EN];
    repeat (3) @(posedge clk);
    expect_planted("EN at (1,0) below NW at (1,1)", "counter-clockwise right boundary");

    // Drop every permission of one node, which is always safe
    force perm_tap[ROW0] = '0;
    repeat (3) @(posedge clk);
    release perm_tap[ROW0];
    repeat (3) @(posedge clk);
    expect_planted("no permission at (1,0)", "");

    // Break the bead views
    force cw_tap[ROW1] = BEAD_HERE;
    repeat (3) @(posedge clk);
    release cw_tap[ROW1];
    repeat (3) @(posedge clk);
    expect_planted("a second cw bead at (1,1)", "bead view");
    force cw_tap[ROW0] = BEAD_BELOW;
    repeat (3) @(posedge clk);
    release cw_tap[ROW0];
    repeat (3) @(posedge clk);
    expect_planted("the cw bead below the segment", "bead view");

    // Commit a move that never settles, one that settles after a cycle, and a jump
    force cw_tap[ROW0] = BEAD_ABOVE;
    repeat (6) @(posedge clk);
    release cw_tap[ROW0];
    repeat (3) @(posedge clk);
    expect_planted("a cw bead between rows 0 and 1 for six cycles",
                   BEAD_MIGRATION ? "bead transit" : "bead transit, bead moved without migration");
    force cw_tap[ROW0] = BEAD_ABOVE;
    @(posedge clk);
    force cw_tap[ROW1] = BEAD_HERE;
    repeat (3) @(posedge clk);
    release cw_tap[ROW0];
    release cw_tap[ROW1];
    repeat (3) @(posedge clk);
    expect_planted("a cw move from row 0 to row 1 and back", moved);
    force cw_tap[ROW0] = BEAD_ABOVE;
    force cw_tap[ROW1] = BEAD_ABOVE;
    force cw_tap[ROW2] = BEAD_HERE;
    repeat (3) @(posedge clk);
    release cw_tap[ROW0];
    release cw_tap[ROW1];
    release cw_tap[ROW2];
    repeat (3) @(posedge clk);
    expect_planted("a cw bead jumping two rows",
                   BEAD_MIGRATION ? "bead step" : "bead step, bead moved without migration");

    // Withdraw a turn under a worm, and one without
    force lock_tap[ROW0][WEST][SOUTH] = 1'b1;
    repeat (2) @(posedge clk);
    force perm_tap[ROW0][TURN_ES] = 1'b0;
    repeat (2) @(posedge clk);
    release lock_tap[ROW0][WEST][SOUTH];
    release perm_tap[ROW0][TURN_ES];
    repeat (3) @(posedge clk);
    expect_planted("ES at (1,0) withdrawn under a worm", "turn withdrawn under a worm");
    force lock_tap[ROW0][WEST][SOUTH] = 1'b1;
    repeat (2) @(posedge clk);
    release lock_tap[ROW0][WEST][SOUTH];
    force perm_tap[ROW0][TURN_ES] = 1'b0;
    repeat (2) @(posedge clk);
    release perm_tap[ROW0][TURN_ES];
    repeat (3) @(posedge clk);
    expect_planted("ES at (1,0) withdrawn after the worm left", "");

    // Boot with the cw bead of column 1 one row up
    force cw_tap[ROW0] = BEAD_ABOVE;
    force cw_tap[ROW1] = BEAD_HERE;
    assert_reset(4);
    release_reset();
    fork
      begin
        @(posedge bead_check);
        repeat (2) @(posedge clk);
        release cw_tap[ROW0];
        release cw_tap[ROW1];
      end
      wait_boot();
    join
    repeat (3) @(posedge clk);
    expect_planted("a cw bead on row 1 at boot",
                   BEAD_MIGRATION ? "initial bead" : "initial bead, bead moved without migration");

    // Run traffic with the monitor failing again
    u_bead_monitor.expect_violations = 1'b0;
    env.random_knobs(1, 1);
    env.queue_uniform(20 * TILES, 0, 1);
    drain("traffic after the self-test");
  endtask

  // Plant bead moves past the limits of an FB-5 at (2,2) on 5x5, and one within them
  task automatic test_bead_limits();
    localparam int unsigned WEST_ROW0 = 1;
    localparam int unsigned WEST_ROW1 = COLS + 1;
    localparam int unsigned EAST_ROW0 = 3;
    localparam int unsigned EAST_ROW1 = COLS + 3;
    localparam int unsigned BELOW_ROW0 = 2;
    localparam int unsigned BELOW_ROW1 = COLS + 2;
    string limit = BEAD_MIGRATION ? "bead limit" : "bead moved without migration, bead limit";
    if (COLS != 5 || ROWS != 5 || pattern_name != "interior") begin
      env.fail("the bead limit self-test needs the interior pattern on 5x5");
      return;
    end
    u_bead_monitor.expect_violations = 1'b1;
    u_bead_monitor.clear_violations();

    // Move the cw bead of the west column above M at (1,0)
    force cw_tap[WEST_ROW0] = BEAD_ABOVE;
    force cw_tap[WEST_ROW1] = BEAD_HERE;
    repeat (3) @(posedge clk);
    release cw_tap[WEST_ROW0];
    release cw_tap[WEST_ROW1];
    repeat (3) @(posedge clk);
    expect_planted("a cw bead above M in column 1", limit);

    // Move the cw bead of the east column within its limit at row 2
    force cw_tap[EAST_ROW0] = BEAD_ABOVE;
    force cw_tap[EAST_ROW1] = BEAD_HERE;
    repeat (3) @(posedge clk);
    release cw_tap[EAST_ROW0];
    release cw_tap[EAST_ROW1];
    repeat (3) @(posedge clk);
    expect_planted("a cw bead on row 1 of column 3",
                   BEAD_MIGRATION ? "" : "bead moved without migration");

    // Move the ccw bead pinned on the south side node (2,1)
    force ccw_tap[BELOW_ROW1] = BEAD_BELOW;
    force ccw_tap[BELOW_ROW0] = BEAD_HERE;
    repeat (3) @(posedge clk);
    release ccw_tap[BELOW_ROW1];
    release ccw_tap[BELOW_ROW0];
    repeat (3) @(posedge clk);
    expect_planted("the pinned ccw bead moved off (2,1)", limit);

    u_bead_monitor.expect_violations = 1'b0;
    test_region_random(300);
  endtask

  function automatic int unsigned tile_at(int unsigned x, int unsigned y);
    return y * COLS + x;
  endfunction

  // Drain one phase of bead traffic and check that every packet of it arrived
  task automatic drain_counted(string phase, int unsigned sent);
    int unsigned delivered_before = env.delivered_count;
    drain(phase);
    if (env.delivered_count - delivered_before != sent) begin
      env.fail($sformatf(
               "%s: %0d packets delivered, expected %0d",
               phase,
               env.delivered_count - delivered_before,
               sent
               ));
    end
    $display("cycle %0d: %s: %0d cw and %0d ccw bead moves so far", env.cycle, phase,
             u_bead_monitor.cw_moves, u_bead_monitor.ccw_moves);
  endtask

  // Require that the traffic moved a bead when migration is built
  function automatic void expect_moves(string what, int unsigned moves);
    if (BEAD_MIGRATION && moves == 0) env.fail($sformatf("no %s moved under the traffic", what));
  endfunction

  // Send every enabled tile to its transpose in rounds, which asks for ES below the diagonal
  task automatic test_bead_transpose();
    int unsigned rounds = 40;
    int unsigned sent = 0;
    void'($value$plusargs("ROUNDS=%d", rounds));
    env.random_knobs(1, 1);
    for (int unsigned round = 0; round < rounds; round++) begin
      for (int unsigned src = 0; src < TILES; src++) begin
        int unsigned dst = tile_at((src / COLS) % COLS, (src % COLS) % ROWS);
        if (env.tile_disabled[src] || env.tile_disabled[dst]) continue;
        void'(env.send_to(src, dst, $urandom_range(PACKET_MAX_LEN, 1), 1));
        sent++;
      end
    end
    drain_counted("transpose", sent);
    expect_moves("bead", u_bead_monitor.cw_moves + u_bead_monitor.ccw_moves);
  endtask

  // Send a share of the traffic to one tile and the rest uniformly
  task automatic test_bead_hotspot();
    string       hot_text;
    int unsigned hot_x = COLS / 2;
    int unsigned hot_y = ROWS / 2;
    int unsigned hot_pct = 40;
    int unsigned count = 100 * TILES;
    int unsigned hot;
    if ($value$plusargs("HOTSPOT=%s", hot_text)) begin
      if ($sscanf(hot_text, "%d,%d", hot_x, hot_y) != 2 || hot_x >= COLS || hot_y >= ROWS) begin
        env.fail($sformatf("cannot read hotspot '%s'", hot_text));
        return;
      end
    end
    void'($value$plusargs("PACKETS=%d", count));
    hot = tile_at(hot_x, hot_y);
    if (env.tile_disabled[hot]) begin
      env.fail($sformatf("hotspot (%0d,%0d) is disabled", hot_x, hot_y));
      return;
    end
    $display("hotspot (%0d,%0d) takes %0d %% of %0d packets", hot_x, hot_y, hot_pct, count);
    env.random_knobs(1, 1);
    env.ej_ready_pct[hot] = 100;
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned src = env.pick_source();
      int unsigned dst = env.chance(hot_pct) ? hot : env.pick_destination(src);
      void'(env.send_to(src, dst, $urandom_range(PACKET_MAX_LEN, 1), 1));
    end
    drain_counted("hotspot", count);
    expect_moves("bead", u_bead_monitor.cw_moves + u_bead_monitor.ccw_moves);
  endtask

  // Send only to destinations that need a restricted turn, around any fault regions
  task automatic test_bead_turns();
    int unsigned count = 60 * TILES;
    int unsigned sent = 0;
    void'($value$plusargs("PACKETS=%d", count));
    env.random_knobs(1, 1);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned src = env.pick_source();
      int unsigned dst;
      int unsigned tries = 0;
      do begin
        dst = env.pick_destination(src);
        tries++;
      end while (tries < 20 && (dst % COLS == src % COLS || dst / COLS == src / COLS));
      void'(env.send_to(src, dst, $urandom_range(PACKET_MAX_LEN, 1), 1));
      sent++;
    end
    drain_counted("turning traffic", sent);
    expect_moves("bead", u_bead_monitor.cw_moves + u_bead_monitor.ccw_moves);
  endtask

  // Hold SW at (2,0) with slow 16-flit worms, then ask for ES at (2,1) with eastbound traffic, so
  // that the cw bead is asked to leave (2,0) while a worm holds SW there
  task automatic test_bead_held_turn();
    int unsigned corner = tile_at(2, 0);
    int unsigned sent = 0;
    int unsigned waited = 0;
    int unsigned held;
    if (COLS != 4 || ROWS != 4) begin
      env.fail("the held-turn test is written for a 4x4 mesh");
      return;
    end
    env.random_knobs(0, 0);
    env.ej_ready_pct[tile_at(0, 0)] = 4;
    env.ej_ready_pct[tile_at(1, 0)] = 4;

    // Start the slow worms and wait until one holds SW at (2,0)
    for (int unsigned round = 0; round < 6; round++) begin
      void'(env.send_to(tile_at(2, 1), tile_at(0, 0), PACKET_MAX_LEN));
      void'(env.send_to(tile_at(2, 2), tile_at(1, 0), PACKET_MAX_LEN));
      void'(env.send_to(tile_at(2, 3), tile_at(0, 0), PACKET_MAX_LEN));
      sent += 3;
    end
    while (!lock_tap[corner][NORTH][WEST] && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!lock_tap[corner][NORTH][WEST]) begin
      env.fail("no worm took SW at (2,0) within 4000 cycles");
    end
    $display("cycle %0d: a worm holds SW at (2,0), starting ES demand at (2,1)", env.cycle);

    // Ask for ES at (2,1) from the west
    for (int unsigned round = 0; round < 12; round++) begin
      void'(env.send_to(tile_at(0, 1), tile_at(3, 0), 4));
      void'(env.send_to(tile_at(1, 1), tile_at(3, 0), 4));
      void'(env.send_to(tile_at(0, 2), tile_at(3, 1), 4));
      void'(env.send_to(tile_at(1, 2), tile_at(2, 0), 2));
      sent += 4;
    end
    drain_counted("SW held at (2,0) under ES demand at (2,1)", sent);
    expect_moves("cw bead of column 2", u_bead_monitor.column_moves[2][0]);

    // Show that the worms held the turn the cw bead would give up
    held = u_bead_monitor.lock_cycles[corner][TURN_SW];
    $display("SW at (2,0) held by a worm for %0d cycles", held);
    if (held < 200) env.fail($sformatf("SW at (2,0) held for only %0d cycles", held));
  endtask

  // Replay the first review's second finding: a head from the north at (2,1) for (0,0) whose
  // south output is held by a slow worm, while ES demand at (2,1) pulls the cw bead up
  task automatic test_bead_finding2();
    int unsigned slow_tile = tile_at(2, 0);
    int unsigned junction = tile_at(2, 1);
    int unsigned sent = 0;
    int unsigned south_held = 0;
    bit          done = 1'b0;
    if (COLS != 4 || ROWS != 4) begin
      env.fail("the finding-2 test is written for a 4x4 mesh");
      return;
    end
    env.random_knobs(0, 0);
    env.ej_ready_pct[slow_tile] = 4;
    for (int unsigned round = 0; round < 10; round++) begin
      void'(env.send_to(tile_at(2, 3), slow_tile, PACKET_MAX_LEN));
      sent++;
      for (int unsigned repeat_index = 0; repeat_index < 3; repeat_index++) begin
        void'(env.send_to(tile_at(2, 2), tile_at(0, 0), 4));
        void'(env.send_to(tile_at(0, 1), tile_at(3, 0), 4));
        void'(env.send_to(tile_at(1, 1), tile_at(3, 0), 4));
        void'(env.send_to(tile_at(1, 1), slow_tile, 1));
        sent += 4;
      end
    end

    // Count the cycles in which the slow worm holds the south output of (2,1)
    fork
      begin
        drain_counted("finding 2 replay", sent);
        expect_moves("cw bead of column 2", u_bead_monitor.column_moves[2][0]);
        done = 1'b1;
      end
      while (!done) begin
        @(posedge clk);
        if (lock_tap[junction][NORTH][SOUTH]) south_held++;
      end
    join
    $display("south output of (2,1) held from the north for %0d cycles", south_held);
    if (south_held < 200)
      env.fail($sformatf("south output of (2,1) held for only %0d cycles", south_held));
  endtask

  // Send every source to every destination once at one length, or to one destination in
  // +PAIR_SHARE, stepping one column and one row between them so that each source reaches
  // every part of the mesh
  task automatic test_pairs_once();
    int unsigned len = 2;
    int unsigned share = 1;
    int unsigned delivered = 0;
    int unsigned refused = 0;
    void'($value$plusargs("PAIR_LEN=%d", len));
    void'($value$plusargs("PAIR_SHARE=%d", share));
    if (share == 0 || share > TILES) begin
      env.fail($sformatf("+PAIR_SHARE=%0d outside 1 to %0d", share, TILES));
      return;
    end
    for (int unsigned src = 0; src < TILES; src++) begin
      bit taken[int unsigned];
      for (int unsigned step = 0; step < TILES / share; step++) begin
        int unsigned dst = (share == 1) ? step : (src + 1 + step * (COLS + 1)) % TILES;
        if (taken.exists(dst)) continue;
        taken[dst] = 1'b1;
        void'(env.send_to(src, dst, len));
        if (env.tile_disabled[src] || env.tile_disabled[dst]) refused++;
        else delivered++;
      end
    end
    env.shuffle_sources();
    drain(share == 1 ? "every pair once" : $sformatf("one pair in %0d", share));
    if (env.delivered_count != delivered || env.refused_count != refused) begin
      env.fail($sformatf(
               "%0d delivered and %0d refused, expected %0d and %0d",
               env.delivered_count,
               env.refused_count,
               delivered,
               refused
               ));
    end
  endtask

  // Boot a mesh whose formation disables every tile: every packet is refused, none delivered
  task automatic test_all_disabled();
    int unsigned count = 0;
    if (env.enabled_tiles() != 0) begin
      env.fail($sformatf("pattern leaves %0d tiles enabled", env.enabled_tiles()));
      return;
    end
    env.random_knobs(1, 1);
    for (int unsigned src = 0; src < TILES; src++) begin
      for (int unsigned dst = 0; dst < TILES; dst++) begin
        void'(env.send_to(src, dst, $urandom_range(PACKET_MAX_LEN, 1)));
        count++;
      end
      void'(env.send(src, 15, 15, 0, 3));
      count++;
    end
    drain("every tile disabled");
    if (env.delivered_count != 0 || env.refused_count != count || env.err_count != count) begin
      env.fail($sformatf(
               "%0d delivered, %0d refused, %0d error responses, expected 0, %0d, %0d",
               env.delivered_count,
               env.refused_count,
               env.err_count,
               count,
               count
               ));
    end
    if (u_monitor.link_flits != 0) begin
      env.fail($sformatf(
               "%0d flits on the links of a mesh with no enabled tile", u_monitor.link_flits));
    end
  endtask

  // Disable one corner tile at boot, by fuse or by a held retire request
  task automatic test_disabled_tile(bit by_request, int unsigned count);
    int unsigned corner = $urandom_range(3, 0);
    int unsigned disabled = (corner % 2) * (COLS - 1) + (corner / 2) * (ROWS - 1) * COLS;

    // Take the corner deepest in the control tree for a request
    if (by_request) disabled = TILES - 1;
    env.check_grants = 0;
    $display("grant-legality monitor off: the mesh does not route around disabled tiles yet");
    $display("tile %0d disabled by its %s", disabled, by_request ? "retire request" : "fuse");
    harvest[disabled]           = !by_request;
    retire_req[disabled]        = by_request;
    ack_expected[disabled]      = by_request;
    env.tile_disabled[disabled] = 1'b1;
    repeat (3) @(posedge clk);
    release_reset();
    wait_boot();

    // Send from the disabled tile, one packet also malformed
    env.random_knobs(1, 1);
    for (int unsigned index = 0; index < 10; index++) begin
      void'(env.send(
          disabled,
          $urandom_range(
              COLS - 1, 0
          ),
          $urandom_range(
              ROWS - 1, 0
          ),
          $urandom_range(
              PACKET_MAX_LEN, 1)
      ));
    end
    void'(env.send(disabled, 15, 15, 0, 3));

    // Run traffic that stays clear of it
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned src = env.pick_source();
      void'(env.send_to(src, env.pick_destination(src), $urandom_range(PACKET_MAX_LEN, 1), 1));
    end
    drain("traffic around the disabled tile");
    if (env.refused_count != 11) begin
      env.fail($sformatf("%0d packets refused, expected 11", env.refused_count));
    end
    if (retire_ack != ack_expected) begin
      env.fail($sformatf("retire_ack 0x%0h at the end, expected 0x%0h", retire_ack, ack_expected));
    end
  endtask

  initial begin
    env          = new(COLS, ROWS, FLIT_W);
    rst_n        = 1'b1;
    harvest      = '0;
    retire_req   = '0;
    ack_expected = '0;
    watchdog     = 400000;
    stall_limit  = 20000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all_pairs";
    if (!$value$plusargs("PATTERN=%s", pattern_name)) pattern_name = "";
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("STALL=%d", stall_limit));
    $display("test %s on %0dx%0d, FLIT_W %0d, FIFO_DEPTH %0d, watchdog %0d cycles", test_name,
             COLS, ROWS, FLIT_W, FIFO_DEPTH, watchdog);
    if (pattern_name != "") load_pattern();

    // Assert reset with a falling edge, so it acts before the first clock edge from any start
    #1;
    rst_n = 1'b0;
    if (test_name != "harvest_source" && test_name != "retire_at_boot") begin
      if (!u_monitor.table_ready()) env.fail("grant-legality monitor has no table (+LEGAL)");
      boot();
    end

    case (test_name)
      "all_pairs":         test_all_pairs();
      "uniform_random":    test_uniform_random(3000);
      "smoke":             test_uniform_random(300);
      "refusals":          test_refusals();
      "refusals_stall":    test_refusals_stall();
      "tlast_mismatch":    test_tlast_mismatch();
      "tlast_stall":       test_tlast_stall();
      "reset_mid_traffic": test_reset_mid_traffic();
      "apb_global":        test_apb_global();
      "region_pairs":      test_region_pairs();
      "region_random":     test_region_random(1500);
      "flows":             test_flows();
      "harvest_source":    test_disabled_tile(0, 40 * TILES);
      "retire_at_boot":    test_disabled_tile(1, 40 * TILES);
      "bead_monitor":      test_bead_monitor();
      "bead_limits":       test_bead_limits();
      "bead_transpose":    test_bead_transpose();
      "bead_hotspot":      test_bead_hotspot();
      "bead_turns":        test_bead_turns();
      "bead_held_turn":    test_bead_held_turn();
      "bead_finding2":     test_bead_finding2();
      "all_disabled":      test_all_disabled();
      "pairs_once":        test_pairs_once();
      default:             env.fail($sformatf("unknown test %s", test_name));
    endcase

    if (env.outstanding() != 0) begin
      env.fail($sformatf("%0d packets or error responses outstanding at the end", env.outstanding()
               ));
      env.report_outstanding();
    end
    $display(
        "%0d grant checks, %0d of them legal only under moved beads, %0d link flits, %0d cycles",
        u_monitor.checked_hops, u_monitor.moved_bead_hops, u_monitor.link_flits, env.cycle);
    u_bead_monitor.summary();
    if (env.errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, env.errors);
    end
    $finish;
  end

endmodule
