// Mesh testbench

module tb_noc
  import bk_pkg::*;
  import tb_noc_pkg::*;
  import tb_pattern_pkg::fault_pattern_t;
#(
  parameter int unsigned COLS              = 4,
  parameter int unsigned ROWS              = 4,
  parameter int unsigned FLIT_W            = 64,
  parameter int unsigned FIFO_DEPTH        = 4,
  parameter int unsigned MAX_LEN           = DEFAULT_MAX_LEN,
  parameter bit          BEAD_MIGRATION    = 1'b1,
  parameter int unsigned BEAD_REQUEST_HOLD = DEFAULT_BEAD_REQUEST_HOLD,
  parameter int unsigned BEAD_REST         = DEFAULT_BEAD_REST,
  parameter int unsigned BEAD_FENCE_LIMIT  = DEFAULT_BEAD_FENCE_LIMIT,
  parameter bit          RUNTIME_RETIRE    = 1'b1
);

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned TREE_DEPTH = (ROWS - 1) + (COLS - 1);
  localparam int unsigned MAP_WORDS = (TILES + 31) / 32;
  // Boot bound with one join round, which no pattern of the tests exceeds
  localparam longint unsigned BOOT_LIMIT = 12 * TILES + 80 * (2 * TREE_DEPTH + 4)
                                         + MAP_WORDS * (2 * TREE_DEPTH + 3);
  localparam int unsigned CLOCK_HALF = 5;

  // Name the global-window registers
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD0 = 12'h004;
  localparam logic [11:0] REG_BUILD1 = 12'h008;
  localparam logic [11:0] REG_EPOCH = 12'h00C;
  localparam logic [11:0] REG_SCRATCH = 12'h010;
  localparam logic [11:0] REG_DRAIN = 12'h014;
  localparam logic [31:0] ID_VALUE = 32'h424B_0100;
  localparam logic [3:0] PHASE_BOOT_VALUE = 4'd0;
  localparam logic [3:0] PHASE_RESUME_VALUE = 4'd5;
  localparam logic [3:0] PHASE_RUN_VALUE = 4'd6;
  localparam logic [3:0] PHASE_PAUSE_VALUE = 4'd7;
  localparam logic [3:0] PHASE_DRAIN_VALUE = 4'd8;
  localparam longint unsigned RETIRE_LIMIT = 3000;
  localparam logic [3:0] PHASE_CUT_VALUE = 4'd9;
  localparam logic [3:0] PHASE_JOIN_VALUE = 4'd10;

  // Expect the disabled bit of a fault held through reset from the fourth edge after reset, and
  // that of a retired tile two cycles after its router enters the first form phase of the epoch
  localparam int unsigned BOOT_STATUS_EDGE = 4;
  localparam int unsigned RETIRE_STATUS_DELAY = 2;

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
  tile_status_t    [       TILES-1:0]             tile_status;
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

  // Follow the tables of the monitors through reset and epochs
  string                                          epoch_root;
  string                                          table_folder;
  int unsigned                                    tables_epoch;
  int unsigned                                    seen_epoch;
  logic            [       TILES-1:0]             epoch_joined;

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
    .COLS             (COLS),
    .ROWS             (ROWS),
    .FLIT_W           (FLIT_W),
    .FIFO_DEPTH       (FIFO_DEPTH),
    .MAX_LEN          (MAX_LEN),
    .BEAD_MIGRATION   (BEAD_MIGRATION),
    .BEAD_REQUEST_HOLD(BEAD_REQUEST_HOLD),
    .BEAD_REST        (BEAD_REST),
    .BEAD_FENCE_LIMIT (BEAD_FENCE_LIMIT),
    .RUNTIME_RETIRE   (RUNTIME_RETIRE)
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
    .err_ready_i  (err_ready),
    .err_data_o   (err_data),
    .harvest_i    (harvest),
    .retire_req_i (retire_req),
    .retire_ack_o (retire_ack),
    .tile_status_o(tile_status),
    .paddr_i      (paddr),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .prdata_o     (prdata),
    .pready_o     (pready),
    .pslverr_o    (pslverr)
  );

  // Tap every turn controller and allocator for the bead monitor
  wire  [TILES-1:0]                                          alive_tap;
  wire  [TILES-1:0][           NUM_TURNS-1:0]                perm_tap;
  wire  [TILES-1:0][   $bits(bead_pos_e)-1:0]                cw_tap;
  wire  [TILES-1:0][   $bits(bead_pos_e)-1:0]                ccw_tap;
  wire  [TILES-1:0][           NUM_PORTS-1:0][NUM_PORTS-1:0] lock_tap;
  logic                                                      bead_check;
  wire  [TILES-1:0][$bits(epoch_phase_e)-1:0]                phase_tap;
  logic                                                      region_phases;

  for (genvar tile = 0; tile < TILES; tile++) begin : g_bead_tap
    assign alive_tap[tile] = dut.side_out[tile][NORTH].alive;
    assign perm_tap[tile]  = dut.g_row[tile/COLS].g_col[tile%COLS].u_router.u_turn_ctl.perm_o;
    assign cw_tap[tile]    = dut.g_row[tile/COLS].g_col[tile%COLS].u_router.u_turn_ctl.cw_o;
    assign ccw_tap[tile]   = dut.g_row[tile/COLS].g_col[tile%COLS].u_router.u_turn_ctl.ccw_o;
    assign lock_tap[tile]  = dut.g_row[tile/COLS].g_col[tile%COLS].u_router.u_alloc.lock_o;
    assign phase_tap[tile] = dut.g_row[tile/COLS].g_col[tile%COLS].u_router.u_epoch.phase_o;
  end

  // Find the region phases of an epoch, in which the network is empty and the
  // beads are placed again. A router shows the map phase until the resume
  // command passes it, and every router has placed its beads before the first
  // one runs again.
  always_comb begin
    logic any_region;
    logic any_map;
    logic any_run;
    any_region = 1'b0;
    any_map    = 1'b0;
    any_run    = 1'b0;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (epoch_phase_e'(phase_tap[tile]) inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN,
                                                   PHASE_EXTEND}) begin
        any_region = 1'b1;
      end
      if (epoch_phase_e'(phase_tap[tile]) == PHASE_MAP) any_map = 1'b1;
      if (epoch_phase_e'(phase_tap[tile]) == PHASE_RUN) any_run = 1'b1;
    end
    region_phases = any_region || (any_map && !any_run);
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
      .retire_req_i(retire_req[tile]),
      .retire_ack_i(retire_ack[tile]),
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

  // Arm the bead monitor once the first ingress opens, when every bead is
  // loaded, and again after the region phases of each epoch
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bead_check <= 1'b0;
    end else begin
      if (region_phases) bead_check <= 1'b0;
      else if (inj_tready != '0) bead_check <= 1'b1;
    end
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

  tb_status_monitor #(
    .COLS     (COLS),
    .ROWS     (ROWS),
    .BOOT_EDGE(BOOT_STATUS_EDGE)
  ) u_status_monitor (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .status_i    (tile_status),
    .inj_tvalid_i(inj_tvalid),
    .inj_tready_i(inj_tready),
    .inj_tlast_i (inj_tlast),
    .err_valid_i (err_valid),
    .retire_ack_i(retire_ack),
    .phase_i     (phase_tap)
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

  function automatic logic [APB_ADDR_W-1:0] router_addr(int unsigned x, int unsigned y,
                                                        logic [9:0] offset);
    return {APB_SEL_ROUTER, 4'(y), 4'(x), offset};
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
    if (epoch_root != "") begin
      take_tables($sformatf("%s/fresh%0h", epoch_root, harvest | retire_req),
                  "faults held through reset");
    end
    tables_epoch = 0;
    seen_epoch   = 0;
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
    if (epoch_root != "") check_table_tiles("boot");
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
    u_status_monitor.check_disabled("after boot");
    u_status_monitor.check_open("after boot");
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
    int unsigned lengths   [4] = '{1, 2, 4, MAX_LEN};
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
    if (MAX_LEN >= LEN_LIMIT) begin
      env.fail($sformatf("the refusal test needs lengths above MAX_LEN %0d", MAX_LEN));
      return;
    end
    env.random_knobs(1, 1);

    // Send every refusal code from every tile, between good packets
    for (int unsigned src = 0; src < TILES; src++) begin
      void'(env.send(src, $urandom_range(15, COLS), $urandom_range(ROWS - 1, 0), 4));
      void'(env.send(src, $urandom_range(COLS - 1, 0), $urandom_range(15, ROWS), 1));
      void'(env.send(src, 15, 15, MAX_LEN, MAX_LEN));
      void'(env.send_to(src, env.pick_destination(src), $urandom_range(MAX_LEN, 1)));
      void'(env.send(src, src % COLS, src / COLS, 0, 1));
      void'(env.send(src, 15, 15, 0, 3));
      void'(env.send(src, src % COLS, src / COLS, MAX_LEN + 1, MAX_LEN + 1));
      void'(env.send(src, 0, 0, LEN_LIMIT, 2));
      void'(env.send(src, 15, 0, $urandom_range(LEN_LIMIT, MAX_LEN + 1), $urandom_range(5, 1)));
      void'(env.send_to(src, env.pick_destination(src), $urandom_range(MAX_LEN, 1)));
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
        void'(env.send_to(src, dst, $urandom_range(MAX_LEN, 1)));
      end
      void'(env.send(src, src % COLS, src / COLS, 0, 5));
      void'(env.send(src, src % COLS, src / COLS, (MAX_LEN + 4 <= LEN_LIMIT) ? MAX_LEN + 4 : 0, 2));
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
      void'(env.send_to(tile, env.pick_destination(tile), $urandom_range(MAX_LEN, 1)));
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
    build1 = 32'(FLIT_W % 1024) | (32'(MAX_LEN) << 16) | (32'(REGION_RECORDS) << 24);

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

    apb_expect(REG_DRAIN, 32'h0, "DRAIN before any epoch");

    // Access unmapped global offsets
    for (int unsigned index = 0; index < 24; index++) begin
      logic [11:0] offset = (index < 4) ? 12'h018 + 12'(index * 4) : 12'($urandom_range(4095, 24));
      apb_read(global_addr(offset), rdata, 1, 0);
      apb_write(global_addr(offset), $urandom, 4'($urandom), 1, 0);
    end
    for (int unsigned index = 0; index < 8; index++) begin
      logic [19:0] addr = {2'b00, 6'($urandom_range(63, 1)), REG_SCRATCH};
      apb_read(addr, rdata, 1, 0);
      apb_write(addr, $urandom, 4'hF, 1, 0);
    end

    // Access unmapped windows, router coordinates outside the mesh and unmapped router offsets
    for (int unsigned index = 0; index < 24; index++) begin
      logic [19:0] addr = {2'(index % 2 + 2), 18'($urandom)};
      apb_read(addr, rdata, 1, 0);
      apb_write(addr, $urandom, 4'hF, 1, 0);
    end
    for (int unsigned index = 0; index < 8; index++) begin
      int unsigned x = (index % 2 == 0 && COLS < 16) ? $urandom_range(
          15, COLS
      ) : $urandom_range(
          COLS - 1, 0
      );
      int unsigned y = (index % 2 == 1 && ROWS < 16) ? $urandom_range(
          15, ROWS
      ) : $urandom_range(
          ROWS - 1, 0
      );
      logic [9:0] offset = (index < 4) ? 10'h00C : 10'($urandom_range(1023, 256));
      apb_read(router_addr(x, y, offset), rdata, 1, 0);
      apb_write(router_addr(x, y, offset), $urandom, 4'hF, 1, 0);
    end
    apb_expect(REG_SCRATCH, scratch, "SCRATCH after refused writes");

    // Read every router's status, and freeze and clear its counters
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      int unsigned x = tile % COLS;
      int unsigned y = tile / COLS;
      logic        error;
      int unsigned waits;
      u_apb.read(router_addr(x, y, 10'h000), rdata, error, waits);
      if (error || rdata != (32'h0000_0001 | (32'(x) << 16) | (32'(y) << 20)
                             | (32'({x > 0, y > 0, x < COLS - 1, y < ROWS - 1}) << 4))) begin
        env.fail($sformatf("router (%0d,%0d) STATUS reads 0x%08h, pslverr %0b", x, y, rdata, error
                 ));
      end
      if (waits != 2 * (x + y) + 3) begin
        env.fail($sformatf("router (%0d,%0d) read took %0d wait states", x, y, waits));
      end
      apb_write(router_addr(x, y, 10'h040), 32'h2, 4'hF, 0, 0);
      u_apb.read(router_addr(x, y, 10'h040), rdata, error, waits);
      if (error || rdata != 32'h2) begin
        env.fail($sformatf("router (%0d,%0d) CTRL reads 0x%08h after freeze", x, y, rdata));
      end
      apb_write(router_addr(x, y, 10'h040), 32'h1, 4'hF, 0, 0);
      for (int unsigned counter = 0; counter < 10; counter++) begin
        u_apb.read(router_addr(x, y, 10'h080 + 10'(4 * counter)), rdata, error, waits);
        if (error || rdata != 0) begin
          env.fail($sformatf(
                   "router (%0d,%0d) counter %0d reads 0x%08h after clear", x, y, counter, rdata));
        end
      end
    end

    // Check the epoch count stays put
    repeat (100) @(posedge clk);
    apb_expect(REG_EPOCH, epoch, "EPOCH later");
    if (u_apb.accesses < 200) env.fail("too few APB accesses ran");
  endtask

  // Run every pair of a fault pattern, disabled tiles included
  task automatic test_region_pairs();
    int unsigned lengths       [3] = '{1, 4, MAX_LEN};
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
        void'(env.send_to(src, $urandom_range(TILES - 1, 0), $urandom_range(MAX_LEN, 1)));
      end else if (env.chance(3)) begin
        env.send_bad(env.pick_source());
      end else begin
        src = env.pick_source();
        void'(env.send_to(src, env.pick_destination(src), $urandom_range(MAX_LEN, 1), 1));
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
        void'(env.send_to(src, dst, $urandom_range(MAX_LEN, 1), 1));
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
      void'(env.send_to(src, dst, $urandom_range(MAX_LEN, 1), 1));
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
      void'(env.send_to(src, dst, $urandom_range(MAX_LEN, 1), 1));
      sent++;
    end
    drain_counted("turning traffic", sent);
    expect_moves("bead", u_bead_monitor.cw_moves + u_bead_monitor.ccw_moves);
  endtask

  // Hold SW at (2,0) with slow worms of MAX_LEN flits, then ask for ES at (2,1) with eastbound traffic, so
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
      void'(env.send_to(tile_at(2, 1), tile_at(0, 0), MAX_LEN));
      void'(env.send_to(tile_at(2, 2), tile_at(1, 0), MAX_LEN));
      void'(env.send_to(tile_at(2, 3), tile_at(0, 0), MAX_LEN));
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
      void'(env.send_to(tile_at(2, 3), slow_tile, MAX_LEN));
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
        void'(env.send_to(src, dst, $urandom_range(MAX_LEN, 1)));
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
    if (epoch_root == "") begin
      env.fail("the test needs the epoch tables of its disabled tile (+EPOCHS)");
    end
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
              MAX_LEN, 1)
      ));
    end
    void'(env.send(disabled, 15, 15, 0, 3));

    // Run traffic that stays clear of it
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned src = env.pick_source();
      void'(env.send_to(src, env.pick_destination(src), $urandom_range(MAX_LEN, 1), 1));
    end
    drain("traffic around the disabled tile");
    if (env.refused_count != 11) begin
      env.fail($sformatf("%0d packets refused, expected 11", env.refused_count));
    end
    if (retire_ack != ack_expected) begin
      env.fail($sformatf("retire_ack 0x%0h at the end, expected 0x%0h", retire_ack, ack_expected));
    end
  endtask

  // Retirement scenarios of the window tables
  localparam int unsigned STAGES = 3;
  localparam int unsigned MAX_SCENARIOS = 16;
  localparam int unsigned SCENARIO_NAME_CHARS = 32;
  localparam int unsigned RECORD_WORDS = 2 * REGION_RECORDS;
  localparam int unsigned RETIRE_TARGET = 3000;
  localparam longint unsigned EPOCH_LIMIT = 2 * BOOT_LIMIT + RETIRE_TARGET;
  localparam logic [3:0] PHASE_FORM_VALUE = 4'd1;
  localparam logic [3:0] PHASE_CLASS_VALUE = 4'd2;
  localparam logic [3:0] PHASE_EXTEND_VALUE = 4'd3;
  localparam logic [3:0] PHASE_MAP_VALUE = 4'd4;

  // Fields of a view.hex word
  localparam int unsigned VIEW_STATUS = 0;
  localparam int unsigned VIEW_TURN = 24;
  localparam int unsigned VIEW_BEAD = 40;
  localparam int unsigned VIEW_RETIRE_NOW = 54;
  localparam int unsigned VIEW_HARVEST_BOOT = 55;
  localparam int unsigned VIEW_RETIRE_BOOT = 56;
  localparam int unsigned VIEW_STAGE_VALID = 60;

  // Router window registers
  localparam logic [9:0] WIN_STATUS = 10'h000;
  localparam logic [9:0] WIN_TURN = 10'h004;
  localparam logic [9:0] WIN_BEAD = 10'h008;
  localparam logic [9:0] WIN_REC0 = 10'h010;
  localparam logic [9:0] WIN_CTRL = 10'h040;
  localparam logic [9:0] WIN_FLITS = 10'h080;
  localparam logic [9:0] WIN_INJECTED = 10'h094;
  localparam logic [9:0] WIN_EJECTED = 10'h098;
  localparam logic [9:0] WIN_REFUSED = 10'h09C;
  localparam logic [9:0] WIN_MISMATCH = 10'h0A0;
  localparam logic [9:0] WIN_BEAD_MOVES = 10'h0A4;
  localparam int unsigned COUNTERS = 10;
  localparam logic [31:0] STATUS_FLAGS = 32'h0000_000F;
  localparam logic [31:0] STATUS_COORD = 32'h00FF_0000;
  localparam logic [31:0] CTRL_CLEAR = 32'h1;
  localparam logic [31:0] CTRL_FREEZE = 32'h2;

  string scenario_name;
  int scenario_index;
  logic [63:0] view_mem[MAX_SCENARIOS*STAGES*TILES];
  logic [31:0] window_records[MAX_SCENARIOS*STAGES*TILES*RECORD_WORDS];
  logic [31:0] window_summary[5];
  logic [8*SCENARIO_NAME_CHARS-1:0] window_names[MAX_SCENARIOS];

  // Follow retirement timing and the traffic offered meanwhile
  longint unsigned request_cycle;
  longint unsigned reopen_cycle;
  longint unsigned ack_cycle[TILES];
  bit watch_reopen;
  bit offering;
  int unsigned offer_permille;
  int unsigned offer_len;
  int unsigned offer_long_pct;
  logic [TILES-1:0] ack_before;

  // Count flits per router output and ejected packets for the counter registers
  int unsigned link_count[TILES][NUM_DIRS];

  // Note the link flits since the beads were last placed, because bead migration moves them
  // under traffic
  longint unsigned link_total;
  longint unsigned bead_mark;
  int unsigned ejected_at[TILES];
  int unsigned eject_flits_at[TILES];

  function automatic logic [63:0] view(int unsigned stage, int unsigned tile);
    return view_mem[(scenario_index*STAGES+stage)*TILES+tile];
  endfunction

  function automatic bit stage_enabled(int unsigned stage, int unsigned tile);
    return view(stage, tile) [VIEW_STATUS];
  endfunction

  // Read the scenario's expected windows and hold its boot faults through reset
  task automatic load_scenario();
    string folder;
    if (!$value$plusargs("WINDOWS=%s", folder)) begin
      env.fail($sformatf("scenario %s needs the window tables (+WINDOWS)", scenario_name));
      return;
    end
    foreach (window_summary[index]) window_summary[index] = '1;
    $readmemh({folder, "/summary.hex"}, window_summary);
    if (window_summary[1] != COLS || window_summary[2] != ROWS || window_summary[4] != STAGES ||
        window_summary[3] != REGION_RECORDS || window_summary[0] > MAX_SCENARIOS) begin
      env.fail($sformatf("window tables in %s do not fit the %0dx%0d mesh", folder, COLS, ROWS));
      return;
    end
    $readmemh({folder, "/names.hex"}, window_names, 0, window_summary[0] - 1);
    scenario_index = -1;
    for (int unsigned index = 0; index < window_summary[0]; index++) begin
      if (tb_pattern_pkg::name_of(window_names[index]) == scenario_name) scenario_index = index;
    end
    if (scenario_index < 0) begin
      env.fail($sformatf("no scenario %s in %s/names.hex", scenario_name, folder));
      return;
    end
    foreach (view_mem[index]) view_mem[index] = '1;
    $readmemh({folder, "/view.hex"}, view_mem, 0, window_summary[0] * STAGES * TILES - 1);
    $readmemh({folder, "/records.hex"}, window_records, 0,
                window_summary[0] * STAGES * TILES * RECORD_WORDS - 1);

    // Take the boot faults, unless a pattern gave them already
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      logic [63:0] word = view(0, tile);
      if (word[VIEW_STAGE_VALID] !== 1'b1) begin
        env.fail($sformatf("scenario %s has no boot entry for tile %0d", scenario_name, tile));
        return;
      end
      if (pattern_name != "" && env.tile_disabled[tile] != !word[VIEW_STATUS]) begin
        env.fail(
            $sformatf(
            "pattern %s and scenario %s disagree on tile %0d", pattern_name, scenario_name, tile));
      end
      harvest[tile]           = word[VIEW_HARVEST_BOOT];
      retire_req[tile]        = word[VIEW_RETIRE_BOOT];
      ack_expected[tile]      = word[VIEW_RETIRE_BOOT];
      env.tile_disabled[tile] = !word[VIEW_STATUS];
    end
    if (env.enabled_tiles() != TILES) env.route_around = 1'b1;
    if (epoch_root == "") begin
      env.fail($sformatf("scenario %s needs the epoch tables (+EPOCHS)", scenario_name));
    end
    $display("scenario %s: %0d of %0d tiles enabled at boot", scenario_name, env.enabled_tiles(),
             TILES);
  endtask

  // Load the legal sets and bead limits of one table folder into the monitors
  function automatic void take_tables(string folder, string reason);
    string problem;
    problem = u_monitor.load_tables({folder, "/legal.hex"});
    if (problem == "") problem = u_bead_monitor.load_limits(folder);
    if (problem != "") begin
      env.fail($sformatf("tables of the %s: %s", reason, problem));
      return;
    end
    table_folder = folder;
    $display("cycle %0d: monitors take the tables of the %s from %s, %0d grant checks before",
             env.cycle, reason, folder, u_monitor.checked_hops);
  endfunction

  // Switch the tables at the first read of the epoch register that shows an epoch in a region
  // or map phase. The drain has ended by then and the ingresses open only after the resume
  // command, so every head seen on a link before the switch was granted under the old tables
  // and every head after it under the new ones. The bead monitor takes its new limits when it
  // starts again from the initial beads.
  function automatic void follow_epoch_register(logic [31:0] value);
    logic        [3:0] phase = value[3:0];
    int unsigned       count = value[31:16];

    // Take the requests of enabled tiles as the ones that join a new epoch
    if (count > seen_epoch) begin
      seen_epoch = count;
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        epoch_joined[tile] = retire_req[tile] && u_monitor.node_enabled(tile);
      end
    end
    if (count <= tables_epoch) return;
    if (count > tables_epoch + 1 || phase inside {PHASE_RESUME_VALUE, PHASE_RUN_VALUE}) begin
      env.fail($sformatf(
               "epoch %0d resumed before a read of the epoch register saw its region phases",
               tables_epoch + 1
               ));
      tables_epoch     = count;
      env.check_grants = 1'b0;
    end else if (phase inside {PHASE_FORM_VALUE, PHASE_CUT_VALUE, PHASE_CLASS_VALUE,
                               PHASE_JOIN_VALUE, PHASE_EXTEND_VALUE, PHASE_MAP_VALUE}) begin
      if (u_monitor.in_flight() != 0) begin
        env.fail($sformatf(
                 "%0d heads in the network in the region phases of epoch %0d",
                 u_monitor.in_flight(),
                 count
                 ));
      end
      if (epoch_root == "") begin
        env.fail($sformatf("epoch %0d without epoch tables (+EPOCHS)", count));
      end else begin
        take_tables($sformatf("%s/e%0h", table_folder, epoch_joined), $sformatf("epoch %0d", count
                    ));
      end
      tables_epoch = count;
    end
  endfunction

  // Watch every read of the epoch register on the APB port
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready && !pwrite && !pslverr && paddr == global_addr(
            REG_EPOCH
        )) begin
      follow_epoch_register(prdata);
    end
  end

  // Time each acknowledge and the first beat taken after an epoch
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned tile = 0; tile < TILES; tile++) ack_cycle[tile] = 0;
    end else begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        if (retire_ack[tile] && ack_cycle[tile] == 0) ack_cycle[tile] = env.cycle;
      end
      if (watch_reopen && (inj_tvalid & inj_tready) != '0) begin
        reopen_cycle = env.cycle;
        watch_reopen = 1'b0;
      end
    end
  end

  // Offer uniform random traffic from every enabled tile at a rate per mille of packets
  always @(posedge clk) begin
    if (rst_n && offering) begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        int unsigned len;
        int unsigned dst;
        if (env.tile_disabled[tile] || $urandom_range(999, 0) >= offer_permille) continue;
        len = (offer_len != 0) ? offer_len : $urandom_range(MAX_LEN, 1);
        dst = $urandom_range(TILES - 1, 0);
        if (env.chance(offer_long_pct)) begin
          void'(env.send(tile, dst % COLS, dst / COLS, len, $urandom_range(3 * MAX_LEN, len + 1)));
        end else begin
          void'(env.send_to(tile, dst, len));
        end
      end
    end
  end

  // Count the flits leaving every router output and the packets ejected at every tile
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) link_count[tile][dir] = 0;
        link_total           = 0;
        bead_mark            = 0;
        ejected_at[tile]     = 0;
        eject_flits_at[tile] = 0;
      end
    end else begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
          if (dut.link_out_ctl[tile][dir].valid) begin
            link_count[tile][dir]++;
            link_total++;
          end
        end
        if (ej_tvalid[tile] && ej_tready[tile]) begin
          eject_flits_at[tile]++;
          if (ej_tlast[tile]) ejected_at[tile]++;
        end
      end
    end
  end

  // Raise the requests of one stage and leave open the packets of every tile it disables
  task automatic begin_epoch(int unsigned stage);
    logic [TILES-1:0] requests = '0;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (!stage_enabled(stage, tile) && !env.tile_disabled[tile]) env.tile_changing[tile] = 1'b1;
      requests[tile] = view(stage, tile) [VIEW_RETIRE_NOW];
    end
    env.open_held_heads();
    request_cycle    = env.cycle;

    // Expect detours from the resume on
    env.route_around = 1'b1;
    retire_req |= requests;
    ack_expected |= requests;
    $display("cycle %0d: retire requests 0x%0h raised, %0d packets outstanding, %0d queued",
             env.cycle, requests, env.outstanding(), env.queued_packets());
  endtask

  // Take the stage's disabled set once its acknowledges are high
  task automatic end_epoch(int unsigned stage);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      env.tile_disabled[tile] = !stage_enabled(stage, tile);
      if (env.tile_disabled[tile]) env.tile_changing[tile] = 1'b0;
    end
    env.route_around = 1'b1;
    bead_mark        = link_total;
    check_table_tiles($sformatf("stage %0d", stage));
    u_status_monitor.check_disabled($sformatf("after stage %0d", stage));
    $display("cycle %0d: stage %0d in force, %0d of %0d tiles enabled", env.cycle, stage,
             env.enabled_tiles(), TILES);
  endtask

  // Expect the monitors' tables to enable exactly the tiles that the test expects enabled
  function automatic void check_table_tiles(string when);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (u_monitor.node_enabled(tile) == env.tile_disabled[tile]) begin
        env.fail($sformatf(
                 "%s: the monitor tables %s tile %0d, the test %s",
                 when,
                 u_monitor.node_enabled(
                     tile
                 ) ? "enable" : "disable",
                 tile,
                 env.tile_disabled[tile] ? "disables it" : "enables it"
                 ));
      end
    end
  endfunction

  function automatic logic [TILES-1:0] stage_requests(int unsigned stage);
    logic [TILES-1:0] requests = '0;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      requests[tile] = view(stage, tile) [VIEW_RETIRE_NOW];
    end
    return requests;
  endfunction

  // Poll the epoch register until every acknowledge of a stage is high, checking the phase
  // order, and return the cycles from the request
  task automatic follow_epoch(int unsigned stage, output longint unsigned cycles, output bit done);
    logic        [TILES-1:0] requests = stage_requests(stage);
    logic        [     31:0] epoch;
    logic        [      3:0] last = PHASE_RUN_VALUE;
    string                   trace = "";
    int unsigned             rank = 0;
    int unsigned             epochs_seen = 1;
    int unsigned             ranks                            [16];
    foreach (ranks[index]) ranks[index] = 99;
    ranks[PHASE_RUN_VALUE]    = 0;
    ranks[PHASE_PAUSE_VALUE]  = 1;
    ranks[PHASE_DRAIN_VALUE]  = 2;
    // Take the region phases as one group, because formation, cut, class and join repeat
    ranks[PHASE_FORM_VALUE]   = 3;
    ranks[PHASE_CUT_VALUE]    = 3;
    ranks[PHASE_CLASS_VALUE]  = 3;
    ranks[PHASE_JOIN_VALUE]   = 3;
    ranks[PHASE_EXTEND_VALUE] = 5;
    ranks[PHASE_MAP_VALUE]    = 6;
    ranks[PHASE_RESUME_VALUE] = 7;
    cycles                    = 0;
    while ((retire_ack & requests) != requests) begin
      apb_read(global_addr(REG_EPOCH), epoch);
      if (epoch[3:0] != last) begin
        trace = {trace, $sformatf(" %0d@%0d", epoch[3:0], env.cycle - request_cycle)};
        last  = epoch[3:0];

        // Allow the run phase only between epochs, and a new epoch only after the run phase
        if (ranks[epoch[3:0]] == 99) env.fail($sformatf("EPOCH reads phase %0d", epoch[3:0]));
        else if (ranks[epoch[3:0]] == 0 && rank != 0) rank = 8;
        else if (rank >= ranks[PHASE_RESUME_VALUE] && epoch[3:0] == PHASE_PAUSE_VALUE) begin
          rank = ranks[PHASE_PAUSE_VALUE];
          epochs_seen++;
        end else if (ranks[epoch[3:0]] < rank) begin
          env.fail($sformatf("EPOCH phase %0d after phase rank %0d", epoch[3:0], rank));
        end else rank = ranks[epoch[3:0]];
        if (rank >= ranks[PHASE_FORM_VALUE] && rank < 8 && reopen_cycle == 0) watch_reopen = 1;
      end
      if (epoch[8]) env.fail("EPOCH TIMEOUT set during a retirement");
      if (env.cycle - request_cycle > EPOCH_LIMIT) begin
        env.fail($sformatf(
                 "retire_ack 0x%0h %0d cycles after the request, expected 0x%0h",
                 retire_ack,
                 EPOCH_LIMIT,
                 requests
                 ));
        $display("%0d epochs seen, phase@cycles after the request:%s", epochs_seen, trace);
        env.report_outstanding();
        offering = 1'b0;
        return;
      end
    end
    done = 1'b1;
    @(posedge clk);
    foreach (requests[tile]) begin
      if (requests[tile] && ack_cycle[tile] - request_cycle > cycles) begin
        cycles = ack_cycle[tile] - request_cycle;
      end
    end
    $display("cycle %0d: stage %0d acknowledged %0d cycles after the request, %0d epochs, phases%s",
             env.cycle, stage, cycles, epochs_seen, trace);
  endtask

  // Send from and to every tile that a stage disabled and expect each refusal
  task automatic check_refusals(int unsigned stage);
    int unsigned refused_before = env.refused_count;
    int unsigned expected = 0;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      int unsigned src;
      if (stage_enabled(stage, tile)) continue;
      if (!env.stuck_open[tile]) begin
        void'(env.send_to(tile, env.pick_source(), $urandom_range(MAX_LEN, 1)));
        expected++;
      end
      src = env.pick_source();
      void'(env.send_to(src, tile, $urandom_range(MAX_LEN, 1)));
      expected++;
    end
    drain("packets from and to the disabled tiles");
    if (env.refused_count - refused_before != expected) begin
      env.fail($sformatf(
               "%0d packets refused, expected %0d", env.refused_count - refused_before, expected));
    end
  endtask

  // Check the epoch count and that the block runs
  task automatic check_epoch_count(int unsigned count);
    logic [31:0] epoch;
    apb_read(global_addr(REG_EPOCH), epoch);
    if (epoch[3:0] != PHASE_RUN_VALUE || epoch[8] || epoch[31:16] != count) begin
      env.fail($sformatf(
               "EPOCH reads 0x%08h, expected run, no time-out and %0d epochs", epoch, count));
    end
  endtask

  // Read one router register, expecting it to complete without error in the stated time
  task automatic read_window(int unsigned tile, logic [9:0] offset, output logic [31:0] rdata,
                             input bit expect_error = 0, input int unsigned wait_limit = 0);
    logic        error;
    int unsigned waits;
    int unsigned x = tile % COLS;
    int unsigned y = tile / COLS;
    int unsigned limit = (wait_limit != 0) ? wait_limit : 2 * (x + y) + 4;
    u_apb.read_router(x, y, offset, rdata, error, waits);
    if (error != expect_error) begin
      env.fail($sformatf(
               "router (%0d,%0d) offset 0x%03h: pslverr %0b, expected %0b",
               x,
               y,
               offset,
               error,
               expect_error
               ));
    end
    if (waits > limit) begin
      env.fail($sformatf(
               "router (%0d,%0d) offset 0x%03h took %0d wait states, at most %0d",
               x,
               y,
               offset,
               waits,
               limit
               ));
    end
  endtask

  task automatic write_window(int unsigned tile, logic [9:0] offset, logic [31:0] wdata,
                              input bit expect_error = 0);
    logic        error;
    int unsigned waits;
    int unsigned x = tile % COLS;
    int unsigned y = tile / COLS;
    u_apb.write_router(x, y, offset, wdata, error, waits);
    if (error != expect_error) begin
      env.fail($sformatf(
               "router (%0d,%0d) write of 0x%03h: pslverr %0b, expected %0b",
               x,
               y,
               offset,
               error,
               expect_error
               ));
    end
    if (waits > 2 * (x + y) + 4) begin
      env.fail($sformatf(
               "router (%0d,%0d) write of 0x%03h took %0d wait states", x, y, offset, waits));
    end
  endtask

  // Compare every region register of the router windows with the model at one stage
  task automatic check_windows(int unsigned stage);
    int unsigned mismatches = 0;
    bit          beads_placed = (link_total == bead_mark);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      logic [63:0] word = view(stage, tile);
      logic [31:0] value;
      logic [31:0] status = 32'(word[VIEW_STATUS+:24]);
      logic [31:0] got                                 [  RECORD_WORDS];
      logic [31:0] want                                [  RECORD_WORDS];
      bit          used                                [REGION_RECORDS];

      // Compare the status, and for an enabled router the turn and bead registers
      read_window(tile, WIN_STATUS, value);
      if (!status[0]) begin
        value &= STATUS_FLAGS | STATUS_COORD;
        status &= STATUS_FLAGS | STATUS_COORD;
      end
      if (value !== status) begin
        mismatches++;
        env.fail($sformatf(
                 "stage %0d router %0d STATUS 0x%08h, model 0x%08h", stage, tile, value, status));
      end
      if (!status[0]) continue;
      // Compare every bit, LBDR bits from an unconnected direction included, which read 0.
      // Once traffic may have moved the beads since they were placed, compare only the masks
      // and those LBDR bits, which read 0 at every bead position.
      read_window(tile, WIN_TURN, value);
      if (!beads_placed) begin
        value[7:4]   = word[VIEW_TURN+4+:4];
        value[11:8]  = (value[11:8] & ~status[7:4]) | (word[VIEW_TURN+8+:4] & status[7:4]);
        value[15:12] = (value[15:12] & ~status[7:4]) | (word[VIEW_TURN+12+:4] & status[7:4]);
      end
      if (value !== 32'(word[VIEW_TURN+:16])) begin
        mismatches++;
        env.fail($sformatf(
                 "stage %0d router %0d TURN 0x%08h, model 0x%04h",
                 stage,
                 tile,
                 value,
                 word[VIEW_TURN+:16]
                 ));
      end
      // Compare every stop bit, those at a segment end included
      read_window(tile, WIN_BEAD, value);
      if (!beads_placed) value[5:0] = word[VIEW_BEAD+:6];
      if (value !== 32'(word[VIEW_BEAD+:12])) begin
        mismatches++;
        env.fail($sformatf(
                 "stage %0d router %0d BEAD 0x%08h, model 0x%03h",
                 stage,
                 tile,
                 value,
                 word[VIEW_BEAD+:12]
                 ));
      end

      // Compare the records in any slot order
      for (int unsigned index = 0; index < RECORD_WORDS; index++) begin
        read_window(tile, WIN_REC0 + 10'(4 * index), got[index]);
        want[index] = window_records[((scenario_index*STAGES+stage)*TILES+tile)*RECORD_WORDS+index];
      end
      foreach (used[slot]) used[slot] = 0;
      for (int unsigned slot = 0; slot < REGION_RECORDS; slot++) begin
        bit found = 0;
        for (int unsigned other = 0; other < REGION_RECORDS && !found; other++) begin
          if (!used[other] && got[2*other] === want[2*slot] &&
              (!want[2*slot][31] || got[2*other+1] === want[2*slot+1])) begin
            used[other] = 1;
            found       = 1;
          end
        end
        if (!found) begin
          mismatches++;
          env.fail($sformatf(
                   "stage %0d router %0d lacks record 0x%08h box 0x%08h: reads %p",
                   stage,
                   tile,
                   want[2*slot],
                   want[2*slot+1],
                   got
                   ));
        end
      end
    end
    $display("cycle %0d: router windows of stage %0d compared%s, %0d mismatches", env.cycle, stage,
             beads_placed ? "" : " without bead positions after traffic", mismatches);
  endtask

  // Retire under uniform random load on the scenario's single stage and time it
  task automatic test_retire_load(int unsigned len);
    bit              done;
    longint unsigned ack_cycles;
    longint unsigned reopen;
    int unsigned     warm = 1500;
    offer_len      = len;
    offer_permille = 400 / len;
    offer_long_pct = (len == MAX_LEN) ? 2 : 0;
    env.random_knobs(0, 0);
    $display("offered load %0.3f flits per tile per cycle, %0d-flit packets",
             real'(offer_permille) * len / 1000.0, len);
    offering = 1'b1;
    repeat (warm) @(posedge clk);

    begin_epoch(1);
    follow_epoch(1, ack_cycles, done);
    if (!done) return;
    end_epoch(1);
    reopen = (reopen_cycle != 0) ? reopen_cycle - request_cycle : 0;
    $display(
        "retirement: %0d cycles from the request to the first beat injected again, %0d to retire_ack, target %0d",
        reopen, ack_cycles, RETIRE_TARGET);
    if (reopen_cycle == 0) env.fail("no beat injected after the epoch");
    else if (reopen > RETIRE_TARGET) begin
      env.fail($sformatf("retirement took %0d cycles, target %0d", reopen, RETIRE_TARGET));
    end

    repeat (500) @(posedge clk);
    offering = 1'b0;
    drain("backlog after the retirement");
    $display("packets left open by the epoch: %0d, delivered %0d, refused %0d, %0d of them %s",
             env.open_count, env.open_delivered, env.open_refused, env.held_refused,
             "started before the request and held");
    check_epoch_count(1);
    check_refusals(1);
  endtask

  // Retire in light traffic and compare the windows before and after
  task automatic test_retire_windows();
    bit              done;
    longint unsigned cycles;
    offer_len      = 0;
    offer_permille = 20;
    offer_long_pct = 0;
    env.random_knobs(1, 1);
    check_windows(0);
    offering = 1'b1;
    repeat (500) @(posedge clk);
    begin_epoch(1);
    follow_epoch(1, cycles, done);
    if (!done) return;
    end_epoch(1);
    repeat (300) @(posedge clk);
    offering = 1'b0;
    drain("traffic across the retirement");
    check_epoch_count(1);
    check_windows(1);
    check_refusals(1);

    // Send around the new regions
    env.random_knobs(1, 1);
    env.queue_uniform(20 * TILES, 3, 1);
    drain("traffic around the new regions");
  endtask

  // Raise a second request after the first epoch has passed its pause
  task automatic test_retire_mid_epoch();
    bit                          done;
    logic            [     31:0] epoch;
    longint unsigned             cycles;
    longint unsigned             first_request;
    logic            [TILES-1:0] second = stage_requests(2);
    offer_len      = 0;
    offer_permille = 20;
    offer_long_pct = 0;
    env.random_knobs(1, 1);
    offering = 1'b1;
    repeat (300) @(posedge clk);
    begin_epoch(1);
    first_request = request_cycle;

    // Wait for the drain, then for the pause command to have reached the far corner
    do begin
      apb_read(global_addr(REG_EPOCH), epoch);
      if (env.cycle - request_cycle > EPOCH_LIMIT) begin
        env.fail("the epoch never reached the drain phase");
        offering = 1'b0;
        return;
      end
    end while (epoch[3:0] == PHASE_RUN_VALUE || epoch[3:0] == PHASE_PAUSE_VALUE);
    repeat (2 * TREE_DEPTH + 4) @(posedge clk);
    $display("cycle %0d: second request in phase %0d", env.cycle, epoch[3:0]);
    begin_epoch(2);
    request_cycle = first_request;
    follow_epoch(1, cycles, done);
    if (!done) return;
    if ((retire_ack & second) != '0) begin
      env.fail("the request raised during an epoch was acknowledged by that epoch");
    end
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (stage_enabled(1, tile) || env.tile_disabled[tile]) continue;
      env.tile_disabled[tile] = 1'b1;
      env.tile_changing[tile] = 1'b0;
    end
    follow_epoch(2, cycles, done);
    if (!done) return;
    end_epoch(2);
    repeat (200) @(posedge clk);
    offering = 1'b0;
    drain("traffic across two epochs");
    check_epoch_count(2);
    check_windows(2);
    check_refusals(2);
  endtask

  // Retire next to a partition of boot, which must not reverse
  task automatic test_retire_partition();
    bit              done;
    longint unsigned cycles;
    int unsigned     delivered = 0;
    int unsigned     refused = 0;
    int unsigned     delivered_before;
    int unsigned     refused_before;
    offer_len      = 0;
    offer_permille = 15;
    offer_long_pct = 0;
    env.random_knobs(1, 1);
    check_windows(0);
    offering = 1'b1;
    repeat (500) @(posedge clk);
    begin_epoch(1);
    follow_epoch(1, cycles, done);
    if (!done) return;
    end_epoch(1);
    offering = 1'b0;
    drain("traffic across the retirement");
    check_epoch_count(1);
    check_windows(1);

    // Send every pair once: the sacrificed columns stay refused, the far side is served
    delivered_before = env.delivered_count;
    refused_before   = env.refused_count;
    for (int unsigned src = 0; src < TILES; src++) begin
      for (int unsigned dst = 0; dst < TILES; dst++) begin
        void'(env.send_to(src, dst, 4));
        if (env.tile_disabled[src] || env.tile_disabled[dst]) refused++;
        else delivered++;
      end
    end
    env.shuffle_sources();
    drain("every pair after the retirement");
    if (env.delivered_count - delivered_before != delivered ||
        env.refused_count - refused_before != refused) begin
      env.fail($sformatf(
               "%0d delivered and %0d refused, expected %0d and %0d",
               env.delivered_count - delivered_before,
               env.refused_count - refused_before,
               delivered,
               refused
               ));
    end

    // Request a sacrificed and an absorbed tile: no epoch, acknowledged at once
    request_disabled(0);
    request_disabled(6);
    check_epoch_count(1);
  endtask

  // Raise the request of a disabled tile while the block runs and expect its acknowledge
  // within two cycles, seen one edge later here, and no epoch
  task automatic request_disabled(int unsigned tile);
    longint unsigned raised;
    if (!env.tile_disabled[tile]) begin
      env.fail($sformatf("tile %0d is not disabled", tile));
      return;
    end
    @(negedge clk);
    retire_req[tile]   = 1'b1;
    ack_expected[tile] = 1'b1;
    raised             = env.cycle;
    repeat (8) @(posedge clk);
    if (!retire_ack[tile]) begin
      env.fail($sformatf("disabled tile %0d not acknowledged 8 cycles after its request", tile));
    end else if (ack_cycle[tile] - raised > 3) begin
      env.fail($sformatf(
               "disabled tile %0d acknowledged %0d cycles after its request",
               tile,
               ack_cycle[tile] - raised
               ));
    end
    $display("cycle %0d: request of disabled tile %0d acknowledged after %0d cycles", env.cycle,
             tile, ack_cycle[tile] - raised);
  endtask

  // Retire while a harvested tile never ends its packet and one error channel stays full
  task automatic test_retire_stuck();
    bit              done;
    longint unsigned cycles;
    int unsigned     stuck = -1;
    int unsigned     blocked = 6 * COLS + 1;
    head_t           head;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (harvest[tile]) stuck = tile;
    end
    if (stuck >= TILES) begin
      env.fail("the scenario has no harvested tile to hold stuck");
      return;
    end
    head                  = '0;
    head.len              = LEN_W'(4);
    head.dst              = env.coord_of(0);
    env.stuck_head[stuck] = head;
    env.stuck_open[stuck] = 1'b1;
    $display("cycle %0d: tile %0d offers one packet without tlast, tile %0d never takes errors",
             env.cycle, stuck, blocked);

    // Fill one error channel and leave the tile part way into a long packet
    env.random_knobs(0, 1);
    env.err_ready_pct[blocked] = 0;
    env.gap_pct[blocked]       = 0;
    void'(env.send(blocked, 15, 0, 4));
    void'(env.send(blocked, 0, 15, 4));
    void'(env.send_to(blocked, TILES - 1, MAX_LEN));
    offer_len      = 0;
    offer_permille = 20;
    offer_long_pct = 0;
    offering       = 1'b1;
    repeat (400) @(posedge clk);
    if (!err_valid[blocked]) env.fail($sformatf("tile %0d has no error response waiting", blocked));

    begin_epoch(1);
    follow_epoch(1, cycles, done);
    if (!done) return;
    end_epoch(1);
    if (cycles > RETIRE_TARGET) begin
      env.fail($sformatf("retirement took %0d cycles beside a stuck tile", cycles));
    end
    offering                   = 1'b0;
    env.err_ready_pct[blocked] = 100;
    drain("traffic after the retirement");
    check_epoch_count(1);
    check_refusals(1);
    request_disabled(stuck);
    check_epoch_count(1);
  endtask

  // Retire at run time, then reset the block alone with the request held
  task automatic test_retire_reset();
    bit              done;
    longint unsigned cycles;
    offer_len      = 0;
    offer_permille = 20;
    offer_long_pct = 0;
    env.random_knobs(1, 1);
    offering = 1'b1;
    repeat (300) @(posedge clk);
    begin_epoch(1);
    follow_epoch(1, cycles, done);
    if (!done) return;
    end_epoch(1);
    repeat (400) @(posedge clk);

    // Reset in traffic, the tile models with it, the request held
    offering = 1'b0;
    $display("cycle %0d: reset with retire_req 0x%0h held and %0d packets outstanding", env.cycle,
             retire_req, env.outstanding());
    assert_reset($urandom_range(6, 1));
    release_reset();
    wait_boot();
    check_epoch_count(0);
    check_windows(1);
    env.random_knobs(1, 1);
    offering = 1'b1;
    repeat (1500) @(posedge clk);
    offering = 1'b0;
    drain("traffic after the reset");
    check_epoch_count(0);
    check_refusals(1);
  endtask

  // Retire while every tile answers each request it takes with a response, taking further
  // requests while its responses wait to be injected
  task automatic test_retire_answers();
    bit              done;
    longint unsigned cycles;
    offer_len      = 4;
    offer_permille = 25;
    offer_long_pct = 0;
    env.random_knobs(1, 1);
    env.answer_requests = 1'b1;
    offering            = 1'b1;
    repeat (1000) @(posedge clk);
    $display("cycle %0d: %0d packets queued behind the answers", env.cycle, env.queued_packets());
    begin_epoch(1);
    follow_epoch(1, cycles, done);
    if (!done) return;
    end_epoch(1);
    if (cycles > RETIRE_TARGET) begin
      env.fail($sformatf("retirement took %0d cycles among answering tiles", cycles));
    end
    repeat (500) @(posedge clk);
    offering = 1'b0;
    drain("requests and answers after the retirement");
    env.answer_requests = 1'b0;
    check_epoch_count(1);
    check_refusals(1);
  endtask

  // Raise a request after boot in a build without run-time retirement
  task automatic test_retire_off();
    int unsigned tile = COLS + 1;
    if (RUNTIME_RETIRE) env.fail("retire_off needs RUNTIME_RETIRE=0");
    $display("cycle %0d: retire_req of tile %0d raised after boot", env.cycle, tile);
    retire_req[tile] = 1'b1;
    env.random_knobs(1, 1);
    for (int unsigned round = 0; round < 6; round++) begin
      for (int unsigned index = 0; index < 4; index++) begin
        void'(env.send_to(tile, env.pick_destination(tile), $urandom_range(MAX_LEN, 1)));
        void'(env.send_to(env.pick_source(), tile, $urandom_range(MAX_LEN, 1)));
      end
      env.queue_uniform(4 * TILES, 0, 1);
      drain("traffic with a request held");
      check_epoch_count(0);
      if (retire_ack[tile]) env.fail($sformatf("tile %0d acknowledged", tile));
    end
    if (env.refused_count != 0) env.fail($sformatf("%0d packets refused", env.refused_count));
  endtask

  // Reset the block in the middle of an epoch with the request held
  task automatic test_reset_mid_epoch();
    logic        [31:0] epoch;
    int unsigned        skip = $urandom_range(3, 0);
    offer_len      = 0;
    offer_permille = 30;
    offer_long_pct = 0;
    env.random_knobs(1, 1);
    offering = 1'b1;
    repeat (300) @(posedge clk);
    begin_epoch(1);
    do begin
      apb_read(global_addr(REG_EPOCH), epoch);
      if (env.cycle - request_cycle > EPOCH_LIMIT) begin
        env.fail("the epoch never left the run phase");
        offering = 1'b0;
        return;
      end
    end while (epoch[3:0] == PHASE_RUN_VALUE || (skip != 0 && epoch[3:0] == PHASE_PAUSE_VALUE) ||
               (skip > 1 && epoch[3:0] == PHASE_DRAIN_VALUE));
    offering = 1'b0;
    $display("cycle %0d: reset in phase %0d with retire_req 0x%0h held", env.cycle, epoch[3:0],
             retire_req);
    assert_reset($urandom_range(6, 1));
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      env.tile_disabled[tile] = !stage_enabled(1, tile);
      env.tile_changing[tile] = 1'b0;
    end
    env.route_around = 1'b1;
    release_reset();
    wait_boot();
    check_epoch_count(0);
    check_windows(1);
    env.random_knobs(1, 1);
    env.queue_uniform(20 * TILES, 3, 1);
    drain("traffic after the reset");
    check_refusals(1);
  endtask

  // Hold a head behind a full error channel while its destination retires
  task automatic test_retire_err_stall();
    bit              done;
    longint unsigned cycles;
    int unsigned     blocked = 0;
    int unsigned     retiring = 0;
    int unsigned     held;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (!stage_enabled(1, tile)) retiring = tile;
    end
    env.random_knobs(0, 0);
    env.err_ready_pct[blocked] = 0;
    void'(env.send(blocked, 15, 0, 2));
    void'(env.send(blocked, 0, 15, 2));
    held = env.send_to(blocked, retiring, 4);
    repeat (200) @(posedge clk);
    if (env.delivered.exists(held)) begin
      env.fail($sformatf(
               "packet %0d behind the full error channel was delivered before the epoch", held));
    end
    $display("cycle %0d: tile %0d stalled with %0d packets taken, packet %0d to tile %0d behind",
             env.cycle, blocked, env.refused_count + env.accepted_count, held, retiring);
    begin_epoch(1);
    follow_epoch(1, cycles, done);
    if (!done) return;
    end_epoch(1);
    repeat (100) @(posedge clk);
    env.err_ready_pct[blocked] = 100;
    drain("responses after the retirement");
    if (env.delivered.exists(held)) begin
      env.fail($sformatf(
               "packet %0d held before the epoch was delivered to retired tile %0d", held, retiring
               ));
    end
    check_epoch_count(1);
    check_refusals(1);
  endtask

  // Read every router window after boot and after a retirement, with bad addresses between
  task automatic test_apb_windows();
    bit                     done;
    longint unsigned        cycles;
    logic            [31:0] value;
    logic            [31:0] original;
    logic            [ 9:0] unmapped [6] = '{10'h00C, 10'h020, 10'h03C, 10'h044, 10'h0A8, 10'h3FC};
    check_windows(0);

    // Address offsets outside the table and routers outside the mesh
    for (int unsigned index = 0; index < 12; index++) begin
      int unsigned tile = $urandom_range(TILES - 1, 0);
      logic        error;
      int unsigned waits;
      read_window(tile, unmapped[index%6], value, 1);
      write_window(tile, unmapped[index%6], $urandom, 1);
      u_apb.read_router($urandom_range(15, COLS), $urandom_range(ROWS - 1, 0), WIN_STATUS, value,
                        error, waits);
      if (!error) env.fail("a router column outside the mesh answered");
      u_apb.read_router($urandom_range(COLS - 1, 0), $urandom_range(15, ROWS), WIN_STATUS, value,
                        error, waits);
      if (!error) env.fail("a router row outside the mesh answered");
    end

    // Write the read-only registers
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      read_window(tile, WIN_TURN, original);
      write_window(tile, WIN_TURN, ~original);
      write_window(tile, WIN_STATUS, $urandom);
      read_window(tile, WIN_TURN, value);
      if (value !== original) env.fail($sformatf("router %0d TURN changed by a write", tile));
    end
    check_windows(0);

    begin_epoch(1);
    follow_epoch(1, cycles, done);
    if (!done) return;
    end_epoch(1);
    check_epoch_count(1);
    check_windows(1);
  endtask

  // Access the windows in the first cycle after reset, during boot and during an epoch
  task automatic test_apb_epoch_access();
    logic            [31:0] value;
    logic            [31:0] epoch;
    logic            [31:0] drain_reg;
    longint unsigned        cycles;
    int unsigned            map_wait = MAP_WORDS * (2 * TREE_DEPTH + 3) + 2 * TREE_DEPTH + 8;
    int unsigned            phases_seen = 0;
    logic                   error;
    int unsigned            waits;

    // Reset again and read a far router window in the first cycle after it
    assert_reset(3);
    release_reset();
    u_apb.read_router(COLS - 1, ROWS - 1, WIN_STATUS, value, error, waits);
    $display("cycle %0d: router window read in the first cycle after reset: 0x%08h, %0d waits",
             env.cycle, value, waits);
    if (error) env.fail("the first access after reset ended with pslverr");

    // Read windows throughout boot
    do begin
      int unsigned tile = $urandom_range(TILES - 1, 0);
      read_window(tile, WIN_STATUS, value, 0, map_wait + 2 * (tile % COLS + tile / COLS) + 4);
      apb_read(global_addr(REG_EPOCH), epoch);
    end while (epoch[3:0] != PHASE_RUN_VALUE && env.cycle - release_cycle < 2 * BOOT_LIMIT);
    repeat (COLS + ROWS) @(posedge clk);
    check_windows(0);

    // Read windows and the drain register throughout an epoch in traffic
    offer_len      = 0;
    offer_permille = 30;
    offer_long_pct = 0;
    env.random_knobs(1, 1);
    offering = 1'b1;
    repeat (200) @(posedge clk);
    begin_epoch(1);
    while ((retire_ack & stage_requests(
        1
    )) != stage_requests(
        1
    )) begin
      int unsigned tile = $urandom_range(TILES - 1, 0);
      apb_read(global_addr(REG_EPOCH), epoch);
      if (epoch[3:0] != PHASE_RUN_VALUE) phases_seen++;
      read_window(tile, WIN_STATUS, value, 0, map_wait + 2 * (tile % COLS + tile / COLS) + 4);
      if (epoch[3:0] == PHASE_DRAIN_VALUE) begin
        apb_read(global_addr(REG_DRAIN), drain_reg);
        if (drain_reg[8] && drain_reg[7:0] >= TILES) begin
          env.fail($sformatf("DRAIN reads 0x%08h: busy tile outside the mesh", drain_reg));
        end
      end
      if (env.cycle - request_cycle > EPOCH_LIMIT) begin
        env.fail("retirement not acknowledged");
        break;
      end
    end
    $display("cycle %0d: %0d epoch register reads outside the run phase", env.cycle, phases_seen);
    if (phases_seen == 0) env.fail("no access saw the epoch");
    end_epoch(1);
    offering = 1'b0;
    drain("traffic across the epoch");
    check_epoch_count(1);
    check_windows(1);
  endtask

  // Read the counters of every router and compare them with the traffic seen
  task automatic check_counters(string when, int unsigned base[TILES][COUNTERS]);
    int unsigned mismatches = 0;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      int unsigned want[COUNTERS];
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) want[dir] = link_count[tile][dir];
      want[4] = eject_flits_at[tile];
      want[5] = env.injected_at[tile];
      want[6] = ejected_at[tile];
      want[7] = env.refused_at[tile];
      want[8] = env.mismatch_at[tile];
      for (int unsigned index = 0; index < COUNTERS - 1; index++) begin
        logic [31:0] value;
        read_window(tile, WIN_FLITS + 10'(4 * index), value);
        if (value !== 32'(want[index] - base[tile][index])) begin
          mismatches++;
          env.fail($sformatf(
                   "%s: router %0d counter 0x%03h reads %0d, expected %0d",
                   when,
                   tile,
                   WIN_FLITS + 10'(4 * index),
                   value,
                   want[index] - base[tile][index]
                   ));
        end
      end
    end
    $display("cycle %0d: counters %s, %0d mismatches", env.cycle, when, mismatches);
  endtask

  task automatic snapshot_counters(output int unsigned base[TILES][COUNTERS]);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      for (int unsigned dir = 0; dir < NUM_DIRS; dir++) base[tile][dir] = link_count[tile][dir];
      base[tile][4] = eject_flits_at[tile];
      base[tile][5] = env.injected_at[tile];
      base[tile][6] = ejected_at[tile];
      base[tile][7] = env.refused_at[tile];
      base[tile][8] = env.mismatch_at[tile];
      base[tile][9] = 0;
    end
  endtask

  task automatic counted_traffic(string phase, int unsigned count);
    env.random_knobs(1, 1);
    env.queue_uniform(count, 10, 1);
    drain(phase);
    repeat (8) @(posedge clk);
  endtask

  // Check the counters, then freeze, clear and release them
  task automatic test_apb_counters();
    int unsigned        zero  [TILES][COUNTERS];
    int unsigned        base  [TILES][COUNTERS];
    logic        [31:0] value;
    foreach (zero[tile, index]) zero[tile][index] = 0;

    counted_traffic("counted traffic", 30 * TILES);
    check_counters("after traffic", zero);

    // Freeze every router, run traffic, and expect no change
    snapshot_counters(base);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      write_window(tile, WIN_CTRL, CTRL_FREEZE);
      read_window(tile, WIN_CTRL, value);
      if (value !== CTRL_FREEZE) env.fail($sformatf("router %0d CTRL reads 0x%08h", tile, value));
    end
    counted_traffic("traffic while frozen", 10 * TILES);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        logic [31:0] frozen;
        read_window(tile, WIN_FLITS + 10'(4 * index), frozen);
        if (index < COUNTERS - 1 && frozen !== 32'(base[tile][index])) begin
          env.fail($sformatf(
                   "router %0d counter 0x%03h moved while frozen: %0d, was %0d",
                   tile,
                   WIN_FLITS + 10'(4 * index),
                   frozen,
                   base[tile][index]
                   ));
        end
      end
    end

    // Clear while frozen: zero and still frozen
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      write_window(tile, WIN_CTRL, CTRL_CLEAR | CTRL_FREEZE);
      read_window(tile, WIN_CTRL, value);
      if (value !== CTRL_FREEZE) env.fail($sformatf("router %0d CTRL reads 0x%08h", tile, value));
    end
    counted_traffic("traffic while cleared and frozen", 5 * TILES);
    snapshot_counters(base);
    check_counters("cleared and frozen", base);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      read_window(tile, WIN_BEAD_MOVES, value);
      if (value !== 0) env.fail($sformatf("router %0d BEAD_MOVES %0d after clear", tile, value));
    end

    // Release: the counters follow the traffic from here
    for (int unsigned tile = 0; tile < TILES; tile++) write_window(tile, WIN_CTRL, 32'h0);
    snapshot_counters(base);
    counted_traffic("traffic after release", 20 * TILES);
    check_counters("after release", base);

    // Clear while counting
    for (int unsigned tile = 0; tile < TILES; tile++) write_window(tile, WIN_CTRL, CTRL_CLEAR);
    snapshot_counters(base);
    check_counters("cleared", base);
  endtask

  // Retire one tile at run time while traffic among the other tiles runs
  task automatic test_retire_runtime(int unsigned count);
    int unsigned            retiring = $urandom_range(TILES - 1, 0);
    longint unsigned        request_cycle = 0;
    longint unsigned        ack_cycle = 0;
    logic            [31:0] epoch;
    logic            [31:0] rdata;
    bit                     seen_pause = 0;
    bit                     seen_drain = 0;
    logic                   error;
    int unsigned            waits;

    $display("tile %0d retires at run time", retiring);
    env.random_knobs(1, 1);
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned src;
      int unsigned dst;
      do src = env.pick_source(); while (src == retiring);
      do dst = env.pick_destination(src); while (dst == retiring);
      void'(env.send_to(src, dst, $urandom_range(MAX_LEN, 1), 1));
    end

    // Request while the traffic runs and follow the epoch register
    fork
      drain("traffic across the retirement");
      begin
        repeat ($urandom_range(300, 50)) @(posedge clk);
        @(negedge clk);
        retire_req[retiring]   = 1'b1;
        ack_expected[retiring] = 1'b1;
        request_cycle          = env.cycle;
        epoch                  = {28'h0, PHASE_RUN_VALUE};
        while (!retire_ack[retiring] && env.cycle - request_cycle < 4 * RETIRE_LIMIT) begin
          logic [3:0] last_phase = epoch[3:0];
          apb_read(global_addr(REG_EPOCH), epoch);
          if (epoch[3:0] != last_phase) begin
            $display("cycle %0d: epoch phase %0d, %0d cycles after the request", env.cycle,
                     epoch[3:0], env.cycle - request_cycle);
          end
          if (epoch[3:0] == PHASE_PAUSE_VALUE) seen_pause = 1'b1;
          if (epoch[3:0] == PHASE_DRAIN_VALUE) seen_drain = 1'b1;
        end
        ack_cycle = env.cycle;
        $display("cycle %0d: retire_ack of tile %0d %0d cycles after the request", env.cycle,
                 retiring, ack_cycle - request_cycle);
        if (!retire_ack[retiring]) env.fail("retire_ack never rose");
        else if (ack_cycle - request_cycle > RETIRE_LIMIT) env.fail("retirement over its budget");
        if (!seen_drain) env.fail("the epoch register never read the drain phase");
        env.tile_disabled[retiring] = 1'b1;
        env.route_around            = 1'b1;
        u_status_monitor.check_disabled("after the retirement");
      end
    join
    $display("pause phase %sseen on the epoch register", seen_pause ? "" : "not ");

    // Send from and to the retired tile between good packets
    for (int unsigned index = 0; index < 4; index++) begin
      int unsigned other;
      do other = env.pick_source(); while (other == retiring);
      void'(env.send_to(retiring, other, $urandom_range(MAX_LEN, 1)));
      void'(env.send_to(other, retiring, $urandom_range(MAX_LEN, 1)));
    end
    env.queue_uniform(10 * TILES, 0, 1);
    drain("traffic after the retirement");

    // Read the epoch count and the retired router's status
    apb_read(global_addr(REG_EPOCH), epoch);
    if (epoch[3:0] != PHASE_RUN_VALUE || epoch[31:16] != 16'd1) begin
      env.fail($sformatf("EPOCH reads 0x%08h after one retirement", epoch));
    end
    apb_expect(REG_DRAIN, 32'h0, "DRAIN after the retirement");
    u_apb.read(router_addr(retiring % COLS, retiring / COLS, 10'h000), rdata, error, waits);
    if (error || rdata[3:0] != 4'b0100) begin
      env.fail($sformatf("retired router STATUS reads 0x%08h, pslverr %0b", rdata, error));
    end
  endtask

  // Without run-time retirement a late request changes nothing
  task automatic test_retire_ignored(int unsigned count);
    int unsigned        retiring = $urandom_range(TILES - 1, 0);
    logic        [31:0] epoch;
    $display("tile %0d requests retirement in a build without run-time retirement", retiring);
    env.random_knobs(1, 1);
    env.queue_uniform(count, 0, 1);
    fork
      drain("traffic with a late retire request");
      begin
        repeat ($urandom_range(300, 50)) @(posedge clk);
        @(negedge clk);
        retire_req[retiring] = 1'b1;
        repeat (RETIRE_LIMIT / 8) begin
          apb_read(global_addr(REG_EPOCH), epoch);
          if (epoch[3:0] != PHASE_RUN_VALUE || epoch[31:16] != 0) begin
            env.fail($sformatf("EPOCH reads 0x%08h after a late request", epoch));
          end
          repeat (6) @(posedge clk);
        end
      end
    join
    for (int unsigned index = 0; index < 4; index++) begin
      void'(env.send_to(retiring, env.pick_destination(retiring), $urandom_range(MAX_LEN, 1)));
      void'(env.send_to(env.pick_source(), retiring, $urandom_range(MAX_LEN, 1)));
    end
    drain("traffic from and to the requesting tile");
  endtask

  // Send worms of MAX_LEN flits between distant tiles, first gapless and all at once, then with
  // gaps and backpressure
  task automatic test_long_worms();
    int unsigned corners  [4] = '{0, COLS - 1, TILES - COLS, TILES - 1};
    int unsigned sent = 0;
    env.random_knobs(0, 0);
    for (int unsigned round = 0; round < 6; round++) begin
      foreach (corners[index]) begin
        void'(env.send_to(corners[index], corners[3-index], MAX_LEN));
        sent++;
      end
    end
    for (int unsigned src = 0; src < TILES; src++) begin
      void'(env.send_to(src, TILES - 1 - src, MAX_LEN));
      sent++;
    end
    drain_counted($sformatf("%0d-flit worms across the mesh", MAX_LEN), sent);

    env.random_knobs(1, 1);
    sent = 0;
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned src = 0; src < TILES; src++) begin
        void'(env.send_to(src, TILES - 1 - src, MAX_LEN, 1));
        void'(env.send_to(src, env.pick_destination(src), $urandom_range(MAX_LEN, 1), 1));
        sent += 2;
      end
    end
    drain_counted($sformatf("%0d-flit worms with gaps and backpressure", MAX_LEN), sent);
  endtask

  // Send packets whose len field is MAX_LEN and that carry more beats: each worm is cut after
  // beat MAX_LEN, answered with ERR_LEN_MISMATCH, and its further beats are dropped
  task automatic test_long_cut();
    int unsigned extra     [3] = '{1, 9, 2 * MAX_LEN};
    int unsigned cut = 0;
    int unsigned whole = 0;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      env.random_knobs(pass, 1);
      for (int unsigned src = 0; src < TILES; src++) begin
        int unsigned dst = TILES - 1 - src;
        foreach (extra[index]) begin
          void'(env.send(src, dst % COLS, dst / COLS, MAX_LEN, MAX_LEN + extra[index], pass));
          cut++;
        end
        void'(env.send_to(src, dst, MAX_LEN, pass));
        whole++;
      end
    end
    env.shuffle_sources();
    drain($sformatf("%0d-flit headers on longer packets", MAX_LEN));
    if (env.delivered_count != cut + whole || env.err_count != cut || env.refused_count != 0) begin
      env.fail($sformatf(
               "%0d delivered, %0d error responses and %0d refused, expected %0d, %0d and 0",
               env.delivered_count,
               env.err_count,
               env.refused_count,
               cut + whole,
               cut
               ));
    end
  endtask

  // Send at the length limit of the build and above it
  task automatic test_len_limit();
    int unsigned delivered = 0;
    int unsigned refused = 0;
    int unsigned mismatched = 0;
    env.random_knobs(1, 1);
    for (int unsigned src = 0; src < TILES; src++) begin
      int unsigned dst = env.pick_destination(src);
      void'(env.send_to(src, dst, MAX_LEN, 1));
      void'(env.send(src, dst % COLS, dst / COLS, MAX_LEN, MAX_LEN - 1));
      void'(env.send(src, dst % COLS, dst / COLS, MAX_LEN, MAX_LEN + 1));
      delivered += 3;
      mismatched += 2;
      if (MAX_LEN < LEN_LIMIT) begin
        void'(env.send(src, dst % COLS, dst / COLS, MAX_LEN + 1, MAX_LEN + 1));
        void'(env.send(src, dst % COLS, dst / COLS, MAX_LEN + 1, 1));
        void'(env.send(src, dst % COLS, dst / COLS, LEN_LIMIT, 2));
        refused += 3;
      end
      void'(env.send(src, dst % COLS, dst / COLS, 0, 2));
      refused++;
    end
    env.shuffle_sources();
    drain($sformatf("lengths at and above %0d", MAX_LEN));
    if (env.delivered_count != delivered || env.refused_count != refused
        || env.err_count != refused + mismatched) begin
      env.fail($sformatf(
               "%0d delivered, %0d refused, %0d error responses, expected %0d, %0d, %0d",
               env.delivered_count,
               env.refused_count,
               env.err_count,
               delivered,
               refused,
               refused + mismatched
               ));
    end
  endtask

  // Read every router's STATUS register and compare it with the tile status output
  task automatic check_status_windows(string when);
    int unsigned mismatches = 0;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      logic [31:0] value;
      read_window(tile, WIN_STATUS, value);
      if (value[0] !== !tile_status[tile].disabled || (value[0] && value[3:1] != '0)) begin
        mismatches++;
        env.fail($sformatf(
                 "%s: router %0d STATUS 0x%08h, tile status disabled %b",
                 when,
                 tile,
                 value,
                 tile_status[tile].disabled
                 ));
      end
    end
    $display("cycle %0d: router STATUS compared with the tile status %s, %0d mismatches",
             env.cycle, when, mismatches);
  endtask

  // Expect a tile's disabled bit to have risen at the fourth edge after reset, from the fault set
  function automatic void expect_boot_disabled(int unsigned tile);
    if (!tile_status[tile].disabled
        || u_status_monitor.disabled_rise_edge[tile] != BOOT_STATUS_EDGE) begin
      env.fail($sformatf(
               "tile %0d: status disabled %b, risen at edge %0d after reset, expected edge %0d",
               tile,
               tile_status[tile].disabled,
               u_status_monitor.disabled_rise_edge[tile],
               BOOT_STATUS_EDGE
               ));
    end
  endfunction

  // Expect the acknowledge one cycle before the ingress opens, when inj_tready rises
  function automatic void expect_ack_before_open(int unsigned tile);
    longint unsigned ack = u_status_monitor.ack_rise_cycle[tile];
    longint unsigned open = u_status_monitor.paused_fall_cycle[tile];
    if (open != ack + 1) begin
      env.fail($sformatf(
               "tile %0d: retire_ack rose in cycle %0d and status paused fell in cycle %0d",
               tile,
               ack,
               open
               ));
    end
  endfunction

  // Require edges of the tile status bits
  function automatic void expect_status_edges(int unsigned disabled_rises,
                                              int unsigned disabled_falls,
                                              int unsigned paused_rises, int unsigned paused_falls);
    if (u_status_monitor.disabled_rises < disabled_rises ||
        u_status_monitor.disabled_falls < disabled_falls ||
        u_status_monitor.paused_rises < paused_rises || u_status_monitor.paused_falls < paused_falls)
    begin
      env.fail($sformatf(
               "tile status edges below %0d, %0d, %0d and %0d",
               disabled_rises,
               disabled_falls,
               paused_rises,
               paused_falls
               ));
    end
  endfunction

  // Boot clean, with a fuse and with a held request, and reset between the boots
  task automatic test_status_boot();
    int unsigned fused = COLS - 1;
    int unsigned requesting = TILES - 1;
    check_status_windows("after a clean boot");
    env.random_knobs(1, 1);
    env.queue_uniform(10 * TILES, 4, 1);
    drain("traffic after a clean boot");

    // Boot with one fuse blown
    assert_reset(3);
    harvest[fused]           = 1'b1;
    env.tile_disabled[fused] = 1'b1;
    release_reset();
    wait_boot();
    expect_boot_disabled(fused);
    check_status_windows("after a boot with a fuse");
    env.queue_uniform(10 * TILES, 4, 1);
    void'(env.send_to(fused, 0, MAX_LEN));
    void'(env.send_to(0, fused, MAX_LEN));
    drain("traffic around the harvested tile");

    // Boot with one request held through reset
    assert_reset(3);
    harvest[fused]                = 1'b0;
    env.tile_disabled[fused]      = 1'b0;
    retire_req[requesting]        = 1'b1;
    ack_expected[requesting]      = 1'b1;
    env.tile_disabled[requesting] = 1'b1;
    release_reset();
    wait_boot();
    expect_boot_disabled(requesting);
    expect_ack_before_open(requesting);
    check_status_windows("after a boot with a request");
    env.queue_uniform(10 * TILES, 4, 1);
    drain("traffic around the retired tile");

    // Reset with no fault held, which clears disabled
    assert_reset(3);
    retire_req[requesting]        = 1'b0;
    ack_expected[requesting]      = 1'b0;
    env.tile_disabled[requesting] = 1'b0;
    release_reset();
    wait_boot();
    check_status_windows("after a boot without faults");
    env.queue_uniform(10 * TILES, 4, 1);
    drain("traffic after the last boot");
    expect_status_edges(2, 2, 3 * TILES, 4 * TILES);
  endtask

  // Boot a fault pattern whose formation disables further tiles
  task automatic test_status_pattern();
    int unsigned formed = 0;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (pattern.harvest[tile] || pattern.retire[tile]) begin
        expect_boot_disabled(tile);
      end else if (env.tile_disabled[tile]) begin
        formed++;
        $display("tile %0d: status disabled rose in phase %0d, %0d cycles into it", tile,
                 u_status_monitor.disabled_rise_phase[tile],
                 u_status_monitor.disabled_rise_after[tile]);
      end
    end
    if (formed == 0) env.fail($sformatf("pattern %s disables no tile by formation", pattern_name));
    check_status_windows($sformatf("after pattern %s", pattern_name));
    test_region_random(300);
    expect_status_edges(TILES - env.enabled_tiles(), 0, 0, TILES);
  endtask

  // Retire at run time, then reset with the request held
  task automatic test_status_retire();
    int unsigned retired = TILES;
    int unsigned falls;
    test_retire_runtime(10 * TILES);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (retire_req[tile]) retired = tile;
    end
    if (retired == TILES) begin
      env.fail("no tile retired");
      return;
    end

    // The retirement is taken as the router enters the first formation of the epoch
    if (u_status_monitor.disabled_rise_phase[retired] != PHASE_FORM
        || u_status_monitor.disabled_rise_after[retired] != RETIRE_STATUS_DELAY) begin
      env.fail($sformatf(
               "tile %0d: status disabled rose %0d cycles into phase %0d, expected %0d into %0d",
               retired,
               u_status_monitor.disabled_rise_after[retired],
               u_status_monitor.disabled_rise_phase[retired],
               RETIRE_STATUS_DELAY,
               PHASE_FORM
               ));
    end
    expect_ack_before_open(retired);
    check_status_windows("after the retirement");

    // Reset with the request held: disabled falls in reset and rises from the sampled request
    falls = u_status_monitor.disabled_falls;
    assert_reset(3);
    release_reset();
    wait_boot();
    if (u_status_monitor.disabled_falls == falls) env.fail("status disabled did not fall in reset");
    expect_boot_disabled(retired);
    expect_ack_before_open(retired);
    check_status_windows("after a reset with the request held");
    env.random_knobs(1, 1);
    env.queue_uniform(10 * TILES, 4, 1);
    drain("traffic after the reset");
    expect_status_edges(2, 1, 2 * TILES, 3 * TILES);
  endtask

  initial begin
    env          = new(COLS, ROWS, FLIT_W, MAX_LEN);
    rst_n        = 1'b1;
    harvest      = '0;
    retire_req   = '0;
    ack_expected = '0;
    watchdog     = 400000;
    stall_limit  = 20000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all_pairs";
    if (!$value$plusargs("PATTERN=%s", pattern_name)) pattern_name = "";
    if (!$value$plusargs("EPOCHS=%s", epoch_root)) epoch_root = "";
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    void'($value$plusargs("STALL=%d", stall_limit));
    $display("test %s on %0dx%0d, FLIT_W %0d, FIFO_DEPTH %0d, MAX_LEN %0d, watchdog %0d cycles",
             test_name, COLS, ROWS, FLIT_W, FIFO_DEPTH, MAX_LEN, watchdog);
    if (pattern_name != "") load_pattern();
    if ($value$plusargs("SCENARIO=%s", scenario_name)) load_scenario();

    // Assert reset with a falling edge, so it acts before the first clock edge from any start
    #1;
    rst_n = 1'b0;
    if (test_name != "harvest_source" && test_name != "retire_at_boot") begin
      if (!u_monitor.table_ready()) env.fail("grant-legality monitor has no table (+LEGAL)");
      boot();
    end

    case (test_name)
      "all_pairs": test_all_pairs();
      "uniform_random": test_uniform_random(3000);
      "smoke": test_uniform_random(300);
      "refusals": test_refusals();
      "refusals_stall": test_refusals_stall();
      "tlast_mismatch": test_tlast_mismatch();
      "tlast_stall": test_tlast_stall();
      "reset_mid_traffic": test_reset_mid_traffic();
      "apb_global": test_apb_global();
      "region_pairs": test_region_pairs();
      "region_random": test_region_random(1500);
      "flows": test_flows();
      "harvest_source": test_disabled_tile(0, 40 * TILES);
      "retire_at_boot": test_disabled_tile(1, 40 * TILES);
      "bead_monitor": test_bead_monitor();
      "bead_limits": test_bead_limits();
      "bead_transpose": test_bead_transpose();
      "bead_hotspot": test_bead_hotspot();
      "bead_turns": test_bead_turns();
      "bead_held_turn": test_bead_held_turn();
      "bead_finding2": test_bead_finding2();
      "all_disabled": test_all_disabled();
      "pairs_once": test_pairs_once();
      "retire_load": test_retire_load(4);
      "retire_long": test_retire_load(MAX_LEN);
      "retire_reference": test_retire_windows();
      "retire_several": test_retire_windows();
      "retire_mid_epoch": test_retire_mid_epoch();
      "retire_partition": test_retire_partition();
      "retire_stuck": test_retire_stuck();
      "retire_reset": test_retire_reset();
      "retire_off": test_retire_off();
      "retire_answers": test_retire_answers();
      "reset_mid_epoch": test_reset_mid_epoch();
      "retire_err_stall": test_retire_err_stall();
      "apb_windows": test_apb_windows();
      "apb_epoch_access": test_apb_epoch_access();
      "apb_counters": test_apb_counters();
      "long_worms": test_long_worms();
      "long_cut": test_long_cut();
      "len_limit": test_len_limit();
      "status_boot": test_status_boot();
      "status_pattern": test_status_pattern();
      "status_retire": test_status_retire();
      "retire_runtime":
      if (RUNTIME_RETIRE) test_retire_runtime(30 * TILES);
      else test_retire_ignored(30 * TILES);
      default: env.fail($sformatf("unknown test %s", test_name));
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
    u_status_monitor.summary();
    if (env.errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, env.errors);
    end
    $finish;
  end

endmodule
