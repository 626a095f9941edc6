// NI register window unit testbench

module tb_ni_regs;
  import bk_pkg::*;
  import bk_axi_pkg::*;

  localparam int unsigned DATA_W = 64;
  localparam int unsigned FLIT_W = 72;
  localparam int unsigned ID_W = 5;
  localparam int unsigned NI_SLOTS = 12;
  localparam int unsigned ROB_BLOCKS = 7;
  localparam int unsigned TGT_SLOTS = 9;
  localparam int unsigned W_BLOCKS = 3;
  localparam int unsigned TGT_READ_BLOCKS = 6;
  localparam int unsigned MAX_REPORTS = 20;

  logic                          clk;
  logic                          rst_n;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic       [ NI_OFFSET_W-1:0] paddr;
  logic       [  APB_DATA_W-1:0] pwdata;
  logic       [APB_DATA_W/8-1:0] pstrb;
  logic       [  APB_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          tick;
  logic       [            15:0] init_timeout;
  logic       [            15:0] tgt_timeout;
  logic                          dead_insert;
  coord_t                        dead_tile;
  logic       [DEAD_ENTRIES-1:0] dead_valid;
  coord_t     [DEAD_ENTRIES-1:0] dead_tiles;
  logic                          release_pulse;
  coord_t                        release_tile;
  logic                          release_pending;
  logic       [DEAD_ENTRIES-1:0] release_waiting;
  coord_t     [DEAD_ENTRIES-1:0] release_waiting_tile;
  logic                          isolate;
  iso_cause_e                    isolate_cause;
  logic                          isolated;
  ni_events_t                    events;
  ni_idle_t                      idle;
  logic                          irq;

  bk_ni_regs #(
    .DATA_W         (DATA_W),
    .FLIT_W         (FLIT_W),
    .ID_W           (ID_W),
    .NI_SLOTS       (NI_SLOTS),
    .ROB_BLOCKS     (ROB_BLOCKS),
    .TGT_SLOTS      (TGT_SLOTS),
    .W_BLOCKS       (W_BLOCKS),
    .TGT_READ_BLOCKS(TGT_READ_BLOCKS)
  ) u_regs (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .psel_i                (psel),
    .penable_i             (penable),
    .pwrite_i              (pwrite),
    .paddr_i               (paddr),
    .pwdata_i              (pwdata),
    .pstrb_i               (pstrb),
    .prdata_o              (prdata),
    .pready_o              (pready),
    .pslverr_o             (pslverr),
    .tick_o                (tick),
    .init_timeout_o        (init_timeout),
    .tgt_timeout_o         (tgt_timeout),
    .dead_insert_i         (dead_insert),
    .dead_tile_i           (dead_tile),
    .dead_valid_o          (dead_valid),
    .dead_tile_o           (dead_tiles),
    .release_o             (release_pulse),
    .release_tile_o        (release_tile),
    .release_pending_i     (release_pending),
    .release_waiting_i     (release_waiting),
    .release_waiting_tile_i(release_waiting_tile),
    .isolate_i             (isolate),
    .isolate_cause_i       (isolate_cause),
    .isolated_o            (isolated),
    .events_i              (events),
    .idle_i                (idle),
    .irq_o                 (irq)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned errors;
  int unsigned checks;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL %0t: %s", $time, message);
  endfunction

  function automatic void expect_equal(string what, longint unsigned got, longint unsigned want);
    checks++;
    if (got != want) fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
  endfunction

  // One APB transfer, started at a falling edge and ended at the falling edge
  // after its completion, with the bus idle
  task automatic apb(input logic write, input logic [NI_OFFSET_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                     output logic error);
    int unsigned waits;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? '1 : '0;
    checks++;
    if (pready) fail("PREADY high in the setup phase");
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      waits++;
      if (waits > 4) begin
        fail($sformatf("access to 0x%03h never completed", addr));
        break;
      end
      @(negedge clk);
    end
    expect_equal($sformatf("wait states of the access to 0x%03h", addr), waits, 1);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic write_reg(input logic [NI_OFFSET_W-1:0] addr, input logic [APB_DATA_W-1:0] value);
    logic [APB_DATA_W-1:0] rdata;
    logic                  error;
    apb(1'b1, addr, value, rdata, error);
    expect_equal($sformatf("PSLVERR of the write to 0x%03h", addr), error, 0);
  endtask

  task automatic read_reg(input logic [NI_OFFSET_W-1:0] addr, output logic [APB_DATA_W-1:0] value);
    logic error;
    apb(1'b0, addr, '0, value, error);
    expect_equal($sformatf("PSLVERR of the read of 0x%03h", addr), error, 0);
  endtask

  task automatic check_reg(input logic [NI_OFFSET_W-1:0] addr, input logic [APB_DATA_W-1:0] want);
    logic [APB_DATA_W-1:0] value;
    read_reg(addr, value);
    expect_equal($sformatf("register 0x%03h", addr), value, want);
  endtask

  // Pulse one cycle of inputs, driven between edges
  task automatic pulse_events(input ni_events_t pulse);
    events = pulse;
    @(negedge clk);
    events = '0;
  endtask

  task automatic insert_dead(input coord_t tile);
    dead_insert = 1'b1;
    dead_tile   = tile;
    @(negedge clk);
    dead_insert = 1'b0;
  endtask

  // Count ticks and release pulses at every falling edge
  int unsigned cycle;
  int unsigned last_tick;
  int unsigned tick_gap;
  int unsigned tick_count;
  int unsigned release_count;
  int unsigned release_joins;
  coord_t      last_release;

  // Keep the release queue of the reorder side: a pulse joins a waiting
  // release of its tile or takes the lowest free entry
  function automatic void queue_release(coord_t tile);
    int free_entry;
    free_entry = -1;
    for (int i = DEAD_ENTRIES - 1; i >= 0; i--) begin
      if (release_waiting[i] && release_waiting_tile[i] == tile) begin
        release_joins++;
        return;
      end
      if (!release_waiting[i]) free_entry = i;
    end
    checks++;
    if (free_entry < 0) begin
      fail($sformatf("release of tile %02h passed to a full queue", tile));
      return;
    end
    release_waiting[free_entry]      = 1'b1;
    release_waiting_tile[free_entry] = tile;
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (rst_n && tick) begin
      tick_gap  = cycle - last_tick;
      last_tick = cycle;
      tick_count++;
    end
    if (!rst_n) begin
      release_waiting      = '0;
      release_waiting_tile = '0;
    end else if (release_pulse) begin
      release_count++;
      last_release = release_tile;
      queue_release(release_tile);
    end
  end

  // Apply every waiting release, as the reorder side does once it is safe
  task automatic apply_releases();
    @(negedge clk);
    release_waiting      = '0;
    release_waiting_tile = '0;
  endtask

  // A release write with its expected PSLVERR
  task automatic write_release(input logic [APB_DATA_W-1:0] value, input logic refused);
    logic [APB_DATA_W-1:0] rdata;
    logic                  error;
    apb(1'b1, NI_REG_RELEASE, value, rdata, error);
    expect_equal($sformatf("PSLVERR of the release of tile %02h", value[7:0]), error, refused);
  endtask

  // Measure the tick period over a number of ticks
  task automatic check_prescale(input int unsigned prescale);
    write_reg(NI_REG_PRESCALE, prescale);
    repeat (2 * (prescale + 1) + 2) @(negedge clk);
    tick_count = 0;
    repeat (5 * (prescale + 1)) begin
      @(negedge clk);
      if (tick_count > 0) expect_equal("tick period", tick_gap, prescale + 1);
    end
    expect_equal($sformatf("ticks in 5 periods of PRESCALE %0d", prescale), tick_count, 5);
  endtask

  localparam logic [NI_OFFSET_W-1:0] UNLISTED[6] = '{
      10'h02C,
      10'h030,
      10'h03C,
      10'h060,
      10'h3FC,
      10'h001
  };

  initial begin
    logic        [APB_DATA_W-1:0]       value;
    logic                               error;
    logic        [APB_DATA_W-1:0]       build;
    ni_events_t                         pulse;
    int unsigned                        want     [7];
    int unsigned                        count;
    int unsigned                        joins;
    logic        [           6:0][31:0] counters;

    errors               = 0;
    checks               = 0;
    cycle                = 0;
    last_tick            = 0;
    tick_gap             = 0;
    tick_count           = 0;
    release_count        = 0;
    release_joins        = 0;
    rst_n                = 1'b0;
    psel                 = 1'b0;
    penable              = 1'b0;
    pwrite               = 1'b0;
    paddr                = '0;
    pwdata               = '0;
    pstrb                = '0;
    dead_insert          = 1'b0;
    dead_tile            = '0;
    isolate              = 1'b0;
    isolate_cause        = ISO_NONE;
    events               = '0;
    idle                 = '{init_idle: 1'b1, tgt_idle: 1'b1};
    release_pending      = 1'b0;
    release_waiting      = '0;
    release_waiting_tile = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Access in the first cycle after reset, then reset values
    $display("tb_ni_regs: reset values");
    build = APB_DATA_W'(NI_SLOTS) | (APB_DATA_W'(ROB_BLOCKS) << 6) | (APB_DATA_W'(TGT_SLOTS) << 12)
          | (APB_DATA_W'(W_BLOCKS) << 18) | (APB_DATA_W'(TGT_READ_BLOCKS) << 22)
          | (APB_DATA_W'(ID_W) << 27);
    check_reg(NI_REG_BUILD, build);
    check_reg(NI_REG_INIT_TIMEOUT, 0);
    check_reg(NI_REG_TGT_TIMEOUT, 0);
    check_reg(NI_REG_PRESCALE, 0);
    check_reg(NI_REG_DEAD, 0);
    check_reg(NI_REG_DEAD_CLEAR, 0);
    check_reg(NI_REG_RELEASE, 0);
    check_reg(NI_REG_ISOLATION, 0);
    check_reg(NI_REG_IRQ_STATUS, 0);
    check_reg(NI_REG_IRQ_ENABLE, 0);
    check_reg(NI_REG_STATE, 3);
    for (int c = 0; c < 8; c++) check_reg(NI_REG_REQUESTS + NI_OFFSET_W'(4 * c), 0);
    expect_equal("irq_o after reset", irq, 0);
    expect_equal("isolated_o after reset", isolated, 0);
    expect_equal("dead_valid_o after reset", dead_valid, 0);

    // STATE follows the idle inputs
    $display("tb_ni_regs: STATE");
    for (int i = 0; i < 8; i++) begin
      idle            = ni_idle_t'(i[1:0]);
      release_pending = i[2];
      check_reg(NI_REG_STATE, {29'd0, release_pending, idle.tgt_idle, idle.init_idle});
    end
    idle                 = '{init_idle: 1'b1, tgt_idle: 1'b1};
    release_pending      = 1'b0;
    release_waiting      = '0;
    release_waiting_tile = '0;

    // Settings keep their width and drive their outputs
    $display("tb_ni_regs: settings");
    write_reg(NI_REG_INIT_TIMEOUT, 32'hDEAD_1234);
    write_reg(NI_REG_TGT_TIMEOUT, 32'hBEEF_00A5);
    write_reg(NI_REG_IRQ_ENABLE, 32'hFFFF_FFF5);
    check_reg(NI_REG_INIT_TIMEOUT, 32'h0000_1234);
    check_reg(NI_REG_TGT_TIMEOUT, 32'h0000_00A5);
    check_reg(NI_REG_IRQ_ENABLE, 32'h0000_0015);
    expect_equal("init_timeout_o", init_timeout, 16'h1234);
    expect_equal("tgt_timeout_o", tgt_timeout, 16'h00A5);
    write_reg(NI_REG_IRQ_ENABLE, 0);

    // Read-only registers ignore writes
    write_reg(NI_REG_BUILD, 32'hFFFF_FFFF);
    write_reg(NI_REG_STATE, 32'h0);
    write_reg(NI_REG_DEAD, 32'hFFFF_FFFF);
    check_reg(NI_REG_BUILD, build);
    check_reg(NI_REG_STATE, 3);
    check_reg(NI_REG_DEAD, 0);

    // Unlisted offsets end with PSLVERR and change nothing
    $display("tb_ni_regs: unlisted offsets");
    foreach (UNLISTED[i]) begin
      apb(1'b1, UNLISTED[i], 32'hFFFF_FFFF, value, error);
      expect_equal($sformatf("PSLVERR of a write to 0x%03h", UNLISTED[i]), error, 1);
      apb(1'b0, UNLISTED[i], 0, value, error);
      expect_equal($sformatf("PSLVERR of a read of 0x%03h", UNLISTED[i]), error, 1);
      expect_equal($sformatf("read data of 0x%03h", UNLISTED[i]), value, 0);
    end
    check_reg(NI_REG_INIT_TIMEOUT, 32'h0000_1234);

    // Prescaler periods
    $display("tb_ni_regs: prescaler");
    check_prescale(0);
    check_prescale(1);
    check_prescale(4);
    check_prescale(9);
    write_reg(NI_REG_PRESCALE, 0);

    // Dead list: four entries, no duplicates, overflow, clear
    $display("tb_ni_regs: dead list");
    insert_dead('{y: 4'd1, x: 4'd2});
    insert_dead('{y: 4'd3, x: 4'd4});
    insert_dead('{y: 4'd1, x: 4'd2});
    insert_dead('{y: 4'd0, x: 4'd0});
    insert_dead('{y: 4'd7, x: 4'd11});
    check_reg(NI_REG_DEAD, 32'h7B_00_34_12);
    check_reg(NI_REG_DEAD_CLEAR, 32'h0F);
    check_reg(NI_REG_IRQ_STATUS, 0);
    expect_equal("dead_valid_o", dead_valid, 4'hF);
    expect_equal("dead_tile_o[1]", dead_tiles[1], 8'h34);
    insert_dead('{y: 4'd3, x: 4'd4});
    check_reg(NI_REG_DEAD_CLEAR, 32'h0F);
    insert_dead('{y: 4'd5, x: 4'd5});
    check_reg(NI_REG_DEAD_CLEAR, 32'h1F);
    check_reg(NI_REG_IRQ_STATUS, 32'h1 << IRQ_DEAD_OVERFLOW);
    check_reg(NI_REG_DEAD, 32'h7B_00_34_12);
    write_reg(NI_REG_DEAD_CLEAR, 32'h02);
    check_reg(NI_REG_DEAD_CLEAR, 32'h1D);
    check_reg(NI_REG_DEAD, 32'h7B_00_00_12);
    insert_dead('{y: 4'd5, x: 4'd5});
    check_reg(NI_REG_DEAD, 32'h7B_00_55_12);
    write_reg(NI_REG_DEAD_CLEAR, 32'h10);
    check_reg(NI_REG_DEAD_CLEAR, 32'h0F);

    // An insert in the cycle of a clear takes the entry just cleared
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = NI_REG_DEAD_CLEAR;
    pwdata  = 32'h09;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    dead_insert = 1'b1;
    dead_tile   = '{y: 4'd6, x: 4'd6};
    @(negedge clk);
    dead_insert = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    check_reg(NI_REG_DEAD_CLEAR, 32'h07);
    check_reg(NI_REG_DEAD, 32'h00_00_55_66);
    write_reg(NI_REG_DEAD_CLEAR, 32'h1F);
    check_reg(NI_REG_DEAD_CLEAR, 0);
    check_reg(NI_REG_DEAD, 0);
    write_reg(NI_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    check_reg(NI_REG_IRQ_STATUS, 0);

    // RELEASE pulses once with its tile and reads zero
    $display("tb_ni_regs: release");
    count = release_count;
    write_reg(NI_REG_RELEASE, 32'hFFFF_FF5A);
    repeat (2) @(negedge clk);
    expect_equal("release pulses", release_count - count, 1);
    expect_equal("released tile", last_release, 8'h5A);
    check_reg(NI_REG_RELEASE, 0);
    repeat (2) @(negedge clk);
    expect_equal("release pulses after a read", release_count - count, 1);
    expect_equal("waiting releases", release_waiting, 4'b0001);
    apply_releases();

    // Four releases wait, a fifth of another tile is refused and counted
    $display("tb_ni_regs: release queue");
    count = release_count;
    joins = release_joins;
    write_release(32'h11, 1'b0);
    write_release(32'h22, 1'b0);
    write_release(32'hFFFF_FF33, 1'b0);
    write_release(32'h44, 1'b0);
    @(negedge clk);
    expect_equal("release pulses into an empty queue", release_count - count, 4);
    expect_equal("waiting releases", release_waiting, 4'b1111);
    check_reg(NI_REG_STATE, 3);
    check_reg(NI_REG_RELEASE_REFUSALS, 0);

    // A release of a waiting tile joins it, also while the queue is full
    write_release(32'h33, 1'b0);
    @(negedge clk);
    expect_equal("release pulses after a join", release_count - count, 5);
    expect_equal("joined releases", release_joins - joins, 1);
    expect_equal("waiting releases after a join", release_waiting, 4'b1111);

    // A refused release sends no pulse and changes no register
    write_release(32'h55, 1'b1);
    write_release(32'hFFFF_FF66, 1'b1);
    repeat (2) @(negedge clk);
    expect_equal("release pulses after two refusals", release_count - count, 5);
    expect_equal("release_tile_o after a refusal", release_tile, 8'h33);
    expect_equal("waiting releases after a refusal", release_waiting, 4'b1111);
    check_reg(NI_REG_RELEASE_REFUSALS, 2);
    check_reg(NI_REG_RELEASE, 0);
    check_reg(NI_REG_INIT_TIMEOUT, 32'h0000_1234);
    check_reg(NI_REG_DEAD_CLEAR, 0);
    check_reg(NI_REG_IRQ_STATUS, 0);
    expect_equal("irq_o after a refusal", irq, 0);

    // The queue is full in the first access cycle, so the release is refused
    // although it empties in the wait state
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = NI_REG_RELEASE;
    pwdata  = 32'h77;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    release_waiting      = '0;
    release_waiting_tile = '0;
    expect_equal("PREADY of a release in its wait state", pready, 1);
    expect_equal("PSLVERR of a release refused before the queue emptied", pslverr, 1);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    repeat (2) @(negedge clk);
    expect_equal("release pulses after a late refusal", release_count - count, 5);
    check_reg(NI_REG_RELEASE_REFUSALS, 3);

    // Once the queue has room the same tile is taken, and the counter clears
    // on any write
    write_release(32'h77, 1'b0);
    repeat (2) @(negedge clk);
    expect_equal("release pulses after the queue emptied", release_count - count, 6);
    expect_equal("released tile", last_release, 8'h77);
    expect_equal("waiting releases", release_waiting, 4'b0001);
    write_reg(NI_REG_RELEASE_REFUSALS, 32'h0000_0003);
    check_reg(NI_REG_RELEASE_REFUSALS, 0);
    apply_releases();

    // Isolation keeps its first cause until a write of one ends it
    $display("tb_ni_regs: isolation");
    isolate       = 1'b1;
    isolate_cause = ISO_WREADY;
    @(negedge clk);
    isolate = 1'b0;
    expect_equal("isolated_o", isolated, 1);
    check_reg(NI_REG_ISOLATION, {28'd0, 3'(ISO_WREADY), 1'b1});
    isolate       = 1'b1;
    isolate_cause = ISO_FULL;
    @(negedge clk);
    isolate = 1'b0;
    check_reg(NI_REG_ISOLATION, {28'd0, 3'(ISO_WREADY), 1'b1});
    write_reg(NI_REG_ISOLATION, 32'hFFFF_FFFE);
    check_reg(NI_REG_ISOLATION, {28'd0, 3'(ISO_WREADY), 1'b1});
    write_reg(NI_REG_ISOLATION, 32'h1);
    check_reg(NI_REG_ISOLATION, 0);
    expect_equal("isolated_o after the write", isolated, 0);
    check_reg(NI_REG_IRQ_STATUS, 32'h1 << IRQ_ISOLATION);
    isolate       = 1'b1;
    isolate_cause = ISO_ARREADY;
    @(negedge clk);
    isolate = 1'b0;
    check_reg(NI_REG_ISOLATION, {28'd0, 3'(ISO_ARREADY), 1'b1});
    write_reg(NI_REG_ISOLATION, 32'h1);
    write_reg(NI_REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // Counters count every pulse, wrap, and clear on any write
    $display("tb_ni_regs: counters");
    foreach (want[c]) want[c] = 0;
    repeat (300) begin
      pulse               = ni_events_t'($urandom());
      pulse.dead_overflow = 1'b0;
      if (pulse.request) want[0]++;
      if (pulse.response) want[1]++;
      if (pulse.refusal) want[2]++;
      if (pulse.init_timeout) want[3]++;
      if (pulse.tgt_timeout) want[4]++;
      if (pulse.late_drop) want[5]++;
      if (pulse.isolated_request) want[6]++;
      pulse_events(pulse);
      if ($urandom_range(3, 0) == 0) @(negedge clk);
    end
    for (int c = 0; c < 7; c++) check_reg(NI_REG_REQUESTS + NI_OFFSET_W'(4 * c), want[c]);
    check_reg(NI_REG_IRQ_STATUS,
              (32'h1 << IRQ_INIT_TIMEOUT) | (32'h1 << IRQ_TGT_TIMEOUT) | (32'h1 << IRQ_LATE_DROP));
    check_reg(NI_REG_RELEASE_REFUSALS, 0);
    for (int c = 0; c < 8; c++) begin
      write_reg(NI_REG_REQUESTS + NI_OFFSET_W'(4 * c), 32'h1234_5678);
      check_reg(NI_REG_REQUESTS + NI_OFFSET_W'(4 * c), 0);
    end

    // An event in the cycle of the clearing write counts after the clear
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = NI_REG_RESPONSES;
    pwdata  = 0;
    @(negedge clk);
    penable = 1'b1;
    events  = '{response: 1'b1, default: 1'b0};
    @(negedge clk);
    events = '{response: 1'b1, default: 1'b0};
    @(negedge clk);
    events  = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    check_reg(NI_REG_RESPONSES, 1);

    // Wrap at 32 bits, reached by counting from a forced value
    counters    = u_regs.counter_q;
    counters[0] = 32'hFFFF_FFFE;
    force u_regs.counter_q = counters;
    @(negedge clk);
    release u_regs.counter_q;
    pulse_events('{request: 1'b1, default: 1'b0});
    pulse_events('{request: 1'b1, default: 1'b0});
    pulse_events('{request: 1'b1, default: 1'b0});
    check_reg(NI_REG_REQUESTS, 1);

    // Interrupt: registered, per enabled status bit, cleared by writing ones
    $display("tb_ni_regs: interrupt");
    write_reg(NI_REG_IRQ_STATUS, 32'h1F);
    write_reg(NI_REG_IRQ_ENABLE, 32'h10);
    pulse_events('{init_timeout: 1'b1, default: 1'b0});
    repeat (2) @(negedge clk);
    expect_equal("irq_o with a disabled status bit", irq, 0);
    events = '{late_drop: 1'b1, default: 1'b0};
    @(negedge clk);
    events = '0;
    expect_equal("irq_o one cycle after the status bit", irq, 0);
    @(negedge clk);
    expect_equal("irq_o two cycles after the event", irq, 1);
    check_reg(NI_REG_IRQ_STATUS, 32'h11);
    write_reg(NI_REG_IRQ_STATUS, 32'h01);
    check_reg(NI_REG_IRQ_STATUS, 32'h10);
    expect_equal("irq_o while the enabled bit stays", irq, 1);
    write_reg(NI_REG_IRQ_STATUS, 32'h10);
    @(negedge clk);
    expect_equal("irq_o after the clear", irq, 0);
    insert_dead('{y: 4'd1, x: 4'd1});
    insert_dead('{y: 4'd1, x: 4'd2});
    insert_dead('{y: 4'd1, x: 4'd3});
    insert_dead('{y: 4'd1, x: 4'd4});
    write_reg(NI_REG_IRQ_ENABLE, 32'h1 << IRQ_DEAD_OVERFLOW);
    expect_equal("irq_o before the overflow", irq, 0);
    insert_dead('{y: 4'd1, x: 4'd5});
    @(negedge clk);
    expect_equal("irq_o after the overflow", irq, 1);
    write_reg(NI_REG_IRQ_STATUS, 32'h1F);
    @(negedge clk);
    expect_equal("irq_o after clearing the overflow bit", irq, 0);

    // Back-to-back accesses and reset in the middle of one
    $display("tb_ni_regs: back-to-back accesses and reset");
    write_reg(NI_REG_PRESCALE, 32'h7);
    read_reg(NI_REG_PRESCALE, value);
    expect_equal("PRESCALE read right after its write", value, 7);
    psel   = 1'b1;
    paddr  = NI_REG_INIT_TIMEOUT;
    pwrite = 1'b1;
    pwdata = 32'h55;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    check_reg(NI_REG_INIT_TIMEOUT, 0);
    check_reg(NI_REG_PRESCALE, 0);
    check_reg(NI_REG_DEAD_CLEAR, 0);
    check_reg(NI_REG_IRQ_ENABLE, 0);
    expect_equal("dead_valid_o after reset", dead_valid, 0);

    $display("tb_ni_regs: %0d checks", checks);
    if (errors == 0 && checks > 100) $display("PASS tb_ni_regs");
    else $error("FAIL tb_ni_regs: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
