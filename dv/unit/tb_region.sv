// Region formation unit testbench

module tb_region;
  import bk_pkg::*;

  parameter int unsigned COLS = 4;
  parameter int unsigned ROWS = 4;

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned DEPTH = (ROWS - 1) + (COLS - 1);
  localparam int unsigned POLL_GAP = 2 * DEPTH + 4;
  localparam int unsigned MAX_PATTERNS = 64;
  localparam int unsigned NAME_CHARS = 32;
  localparam int unsigned MAX_REPORTS = 12;
  localparam int unsigned READY_LIMIT = 64;

  // A cut pass that changes anything leaves no region that cuts the mesh, so
  // the second cut pass finds nothing to do
  localparam int unsigned MAX_ROUNDS = 2;

  // Cycles from a phase command to the last change of its pass, and the
  // polls that a pass may take with them (interface specification, Reset).
  // The rules add a node at least every second cycle, a box crosses its
  // component one node a cycle, a flood crosses the mesh one node a cycle, and
  // the extension walks go down, back up and out along one column.
  localparam int unsigned LAST_FORM = DEPTH + 3 * TILES;
  localparam int unsigned LAST_CUT = DEPTH + ((COLS > ROWS) ? COLS : ROWS) + 1;
  localparam int unsigned LAST_CLASS = DEPTH + 3;
  localparam int unsigned LAST_EXTEND = DEPTH + 3 * ROWS + 3;
  localparam int unsigned LAST_JOIN = DEPTH + 2 * ROWS + 2 * COLS + 4;

  // Each join round merges a region with another or moves it off the west
  // edge family, so the rounds are few
  localparam int unsigned MAX_JOINS = 4;

  // One line of status.hex
  typedef struct packed {
    logic [3:0]          mark;
    logic [NUM_DIRS-1:0] conn;
    logic                unused_15;
    logic [2:0]          records;
    logic [1:0]          ccw;
    logic [1:0]          cw;
    logic                sacrificed;
    logic                retired;
    logic                harvested;
    logic                enabled;
    logic                unused_3;
    logic                retire_later;
    logic                retire;
    logic                harvest;
  } expect_node_t;


  // One line of records.hex
  typedef struct packed {
    logic               mark;
    logic               valid;
    logic [3:0]         rtype;
    logic [COORD_W-1:0] y_lo;
    logic [COORD_W-1:0] x_lo;
    logic [COORD_W-1:0] y_hi;
    logic [COORD_W-1:0] x_hi;
    logic [3:0]         pos;
    logic               ext_south;
    logic               ext_north;
    logic [COORD_W-1:0] ref_row;
  } expect_record_t;

  // Command at one stage of the control tree
  typedef struct packed {
    logic         valid;
    logic         poll;
    epoch_phase_e phase;
  } tree_stage_t;

  localparam tree_stage_t STAGE_IDLE = '{valid: 1'b0, poll: 1'b0, phase: PHASE_BOOT};

  // Model tables
  logic           [              31:0] summary_mem   [                                4];
  logic           [  8*NAME_CHARS-1:0] name_mem      [                     MAX_PATTERNS];
  expect_node_t                        node_mem      [               MAX_PATTERNS*TILES];
  expect_record_t                      record_mem    [MAX_PATTERNS*TILES*REGION_RECORDS];
  bead_limit_t                         limit_mem     [               MAX_PATTERNS*TILES];
  int unsigned                         pattern_count;

  // Mesh of region units
  logic                                clk;
  logic                                rst_n;
  logic           [         TILES-1:0] harvest;
  logic           [         TILES-1:0] retire_req;
  logic           [         TILES-1:0] retire;
  bead_limit_t                         limits        [                            TILES];
  logic           [      NUM_DIRS-1:0] nbr_alive     [                            TILES];
  region_side_t   [      NUM_DIRS-1:0] rside_in      [                            TILES];
  region_side_t   [      NUM_DIRS-1:0] rside_out     [                            TILES];
  epoch_phase_e                        phase         [                            TILES];
  logic           [         TILES-1:0] poll;
  logic           [         TILES-1:0] quiet;
  logic           [         TILES-1:0] alive;
  node_status_t                        status        [                            TILES];
  logic           [      NUM_DIRS-1:0] conn          [                            TILES];
  region_rec_t    [REGION_RECORDS-1:0] records       [                            TILES];
  logic           [         TILES-1:0] bead_init;
  bead_pos_e                           cw_init       [                            TILES];
  bead_pos_e                           ccw_init      [                            TILES];
  logic           [         TILES-1:0] ready;

  // Control tree model
  tree_stage_t                         root_cmd;
  tree_stage_t                         stage         [                          DEPTH+1];
  logic           [         TILES-1:0] stable;

  // Observed bead loads
  int unsigned                         early_inits   [                            TILES];
  int unsigned                         map_inits     [                            TILES];
  bead_pos_e                           cw_loaded     [                            TILES];
  bead_pos_e                           ccw_loaded    [                            TILES];
  logic           [         TILES-1:0] enabled_seen;
  int unsigned                         rises         [                            TILES];

  for (genvar y = 0; y < ROWS; y++) begin : g_row
    for (genvar x = 0; x < COLS; x++) begin : g_col
      localparam int unsigned T = y * COLS + x;

      // North neighbor
      if (y < ROWS - 1) begin : g_north
        assign rside_in[T][NORTH]  = rside_out[T+COLS][SOUTH];
        assign nbr_alive[T][NORTH] = alive[T+COLS];
      end else begin : g_north_edge
        assign rside_in[T][NORTH]  = '0;
        assign nbr_alive[T][NORTH] = 1'b0;
      end

      // East neighbor
      if (x < COLS - 1) begin : g_east
        assign rside_in[T][EAST]  = rside_out[T+1][WEST];
        assign nbr_alive[T][EAST] = alive[T+1];
      end else begin : g_east_edge
        assign rside_in[T][EAST]  = '0;
        assign nbr_alive[T][EAST] = 1'b0;
      end

      // South neighbor
      if (y > 0) begin : g_south
        assign rside_in[T][SOUTH]  = rside_out[T-COLS][NORTH];
        assign nbr_alive[T][SOUTH] = alive[T-COLS];
      end else begin : g_south_edge
        assign rside_in[T][SOUTH]  = '0;
        assign nbr_alive[T][SOUTH] = 1'b0;
      end

      // West neighbor
      if (x > 0) begin : g_west
        assign rside_in[T][WEST]  = rside_out[T-1][EAST];
        assign nbr_alive[T][WEST] = alive[T-1];
      end else begin : g_west_edge
        assign rside_in[T][WEST]  = '0;
        assign nbr_alive[T][WEST] = 1'b0;
      end

      // Take phases and polls as the tree delivers them, x + y hops from the root
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase[T]  <= PHASE_BOOT;
          poll[T]   <= 1'b0;
          stable[T] <= 1'b0;
        end else begin
          poll[T] <= stage[x+y].valid && stage[x+y].poll;
          if (stage[x+y].valid && !stage[x+y].poll) phase[T] <= stage[x+y].phase;
          if (poll[T]) stable[T] <= quiet[T];
        end
      end

      bk_region #(
        .COLS(COLS),
        .ROWS(ROWS)
      ) u_region (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .coord_i     ('{y: COORD_W'(y), x: COORD_W'(x)}),
        .harvest_i   (harvest[T]),
        .retire_req_i(retire_req[T]),
        .retire_i    (retire[T]),
        .nbr_alive_i (nbr_alive[T]),
        .rside_i     (rside_in[T]),
        .rside_o     (rside_out[T]),
        .phase_i     (phase[T]),
        .poll_i      (poll[T]),
        .quiet_o     (quiet[T]),
        .alive_o     (alive[T]),
        .status_o    (status[T]),
        .conn_o      (conn[T]),
        .rec_o       (records[T]),
        .bead_init_o (bead_init[T]),
        .cw_init_o   (cw_init[T]),
        .ccw_init_o  (ccw_init[T]),
        .ready_o     (ready[T]),
        .limit_o     (limits[T])
      );

      // Record every bead load, and any node that comes back after formation started
      always @(posedge clk) begin
        if (rst_n) begin
          if (bead_init[T]) begin
            if (phase[T] inside {PHASE_MAP, PHASE_RESUME, PHASE_RUN}) begin
              map_inits[T]++;
              cw_loaded[T]  = cw_init[T];
              ccw_loaded[T] = ccw_init[T];
            end else begin
              early_inits[T]++;
            end
          end
          if (phase[T] != PHASE_BOOT) begin
            if (status[T].enabled && !enabled_seen[T]) rises[T]++;
            enabled_seen[T] = status[T].enabled;
          end
        end
      end
    end
  end

  // Root register and one register per tree hop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int hop = 0; hop <= DEPTH; hop++) stage[hop] <= STAGE_IDLE;
    end else begin
      stage[0] <= root_cmd;
      for (int hop = 1; hop <= DEPTH; hop++) stage[hop] <= stage[hop-1];
    end
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned cycle;
  int unsigned errors;
  int unsigned pattern_errors;
  string       test_name;
  string       pattern_name;
  int unsigned max_polls;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic string node_name(int unsigned node);
    return $sformatf("(%0d,%0d)", node % COLS, node / COLS);
  endfunction

  function automatic string name_of(logic [8*NAME_CHARS-1:0] word);
    string text;
    text = "";
    for (int position = NAME_CHARS - 1; position >= 0; position--) begin
      if (word[8*position+:8] != 8'h00) text = {text, string'(word[8*position+:8])};
    end
    return text;
  endfunction

  function automatic void fail(string what);
    errors++;
    pattern_errors++;
    if (pattern_errors <= MAX_REPORTS) begin
      $display("FAIL %0dx%0d pattern %s cycle %0d: %s", COLS, ROWS, pattern_name, cycle, what);
    end
  endfunction

  function automatic string record_text(logic [3:0] rtype, logic [COORD_W-1:0] x_lo,
                                        logic [COORD_W-1:0] y_lo, logic [COORD_W-1:0] x_hi,
                                        logic [COORD_W-1:0] y_hi, logic [3:0] pos, logic ext_south,
                                        logic ext_north, logic [COORD_W-1:0] ref_row);
    string     text;
    ring_pos_e position;
    position = ring_pos_e'(pos);
    text = $sformatf(
        "FB-%0d (%0d,%0d)..(%0d,%0d) pos %s",
        rtype,
        x_lo,
        y_lo,
        x_hi,
        y_hi,
        position.name() == "" ? $sformatf(
            "%0d", pos
        ) : position.name()
    );
    if (ext_south || ext_north) begin
      text = {
        text,
        $sformatf(
            " ext %s%s ref row %0d", ext_south ? "south" : "", ext_north ? "north" : "", ref_row
        )
      };
    end
    return text;
  endfunction

  function automatic string expected_text(expect_record_t item);
    return record_text(
        item.rtype,
        item.x_lo,
        item.y_lo,
        item.x_hi,
        item.y_hi,
        item.pos,
        item.ext_south,
        item.ext_north,
        item.ref_row
    );
  endfunction

  function automatic string observed_text(region_rec_t item);
    return record_text(
        item.rtype,
        item.low.x,
        item.low.y,
        item.high.x,
        item.high.y,
        item.pos,
        item.ext_south,
        item.ext_north,
        item.ref_row
    );
  endfunction

  // The reference row means something only on an extension
  function automatic logic record_matches(expect_record_t want, region_rec_t got);
    if (!got.valid) return 1'b0;
    if (int'(got.rtype) != int'(want.rtype)) return 1'b0;
    if (got.low.x != want.x_lo || got.low.y != want.y_lo) return 1'b0;
    if (got.high.x != want.x_hi || got.high.y != want.y_hi) return 1'b0;
    if (int'(got.pos) != int'(want.pos)) return 1'b0;
    if (got.ext_south != want.ext_south || got.ext_north != want.ext_north) return 1'b0;
    if ((want.ext_south || want.ext_north) && got.ref_row != want.ref_row) return 1'b0;
    return 1'b1;
  endfunction

  // Read the tables that the runner names with +REGIONS
  task automatic read_tables();
    string folder;
    if (!$value$plusargs("REGIONS=%s", folder)) begin
      $fatal(1, "tb_region: no region tables, give +REGIONS=FOLDER");
    end
    $display("tb_region: reading region tables from %s", folder);

    // Fill with marks so that a short or missing file is caught
    foreach (summary_mem[index]) summary_mem[index] = '1;
    foreach (name_mem[index]) name_mem[index] = '1;
    foreach (node_mem[index]) node_mem[index] = '1;
    foreach (record_mem[index]) record_mem[index] = '1;
    foreach (limit_mem[index]) limit_mem[index] = 'x;
    $readmemh({folder, "/summary.hex"}, summary_mem);
    if (summary_mem[1] != COLS || summary_mem[2] != ROWS) begin
      $fatal(1, "tb_region: tables are for %0dx%0d, the mesh is %0dx%0d", summary_mem[1],
             summary_mem[2], COLS, ROWS);
    end
    if (summary_mem[3] != REGION_RECORDS) begin
      $fatal(1, "tb_region: tables hold %0d records per node, the package %0d", summary_mem[3],
             REGION_RECORDS);
    end
    if (summary_mem[0] == 0 || summary_mem[0] > MAX_PATTERNS) begin
      $fatal(1, "tb_region: %0d patterns in the tables, at most %0d fit", summary_mem[0],
             MAX_PATTERNS);
    end
    pattern_count = summary_mem[0];
    $readmemh({folder, "/names.hex"}, name_mem, 0, pattern_count - 1);
    $readmemh({folder, "/status.hex"}, node_mem, 0, pattern_count * TILES - 1);
    $readmemh({folder, "/records.hex"}, record_mem, 0, pattern_count * TILES * REGION_RECORDS - 1);
    $readmemh({folder, "/limits.hex"}, limit_mem, 0, pattern_count * TILES - 1);
    for (int unsigned index = 0; index < pattern_count * TILES; index++) begin
      if (node_mem[index].mark != '0) $fatal(1, "tb_region: status entry %0d missing", index);
      if ($isunknown(limit_mem[index])) $fatal(1, "tb_region: limit entry %0d missing", index);
    end
    for (int unsigned index = 0; index < pattern_count * TILES * REGION_RECORDS; index++) begin
      if (record_mem[index].mark != '0) $fatal(1, "tb_region: record entry %0d missing", index);
    end
    for (int unsigned index = 0; index < pattern_count; index++) begin
      if (name_mem[index][8*NAME_CHARS-1] !== 1'b0) $fatal(1, "tb_region: name %0d missing", index);
    end
  endtask

  // Send one command from the root register
  task automatic send(logic is_poll, epoch_phase_e value);
    root_cmd <= '{valid: 1'b1, poll: is_poll, phase: value};
    @(posedge clk);
    root_cmd <= STAGE_IDLE;
  endtask

  function automatic int unsigned pass_polls(epoch_phase_e value);
    int unsigned last;
    unique case (value)
      PHASE_FORM:  last = LAST_FORM;
      PHASE_CUT:   last = LAST_CUT;
      PHASE_CLASS: last = LAST_CLASS;
      PHASE_JOIN:  last = LAST_JOIN;
      default:     last = LAST_EXTEND;
    endcase
    return (max_polls != 0) ? max_polls : last / POLL_GAP + 4;
  endfunction

  // Poll until two polls in a row find every node quiet, noting whether any
  // poll of the pass found a change
  task automatic run_phase(epoch_phase_e value, output logic done, output logic changed);
    int unsigned polls;
    int unsigned quiet_polls;
    int unsigned started;
    started = cycle;
    done    = 1'b0;
    changed = 1'b0;
    send(1'b0, value);
    polls       = 0;
    quiet_polls = 0;
    while (quiet_polls < 2) begin
      if (polls == pass_polls(value)) begin
        fail($sformatf(
             "%s did not settle within %0d polls (%0d cycles), last poll %0d of %0d nodes quiet",
             value.name(),
             max_polls,
             cycle - started,
             $countones(
                 stable
             ),
             TILES
             ));
        return;
      end
      send(1'b1, value);
      polls++;
      repeat (POLL_GAP - 1) @(posedge clk);
      if ($isunknown(stable)) begin
        fail($sformatf("%s: quiet_o unknown at a poll, %b", value.name(), stable));
        return;
      end
      quiet_polls = &stable ? quiet_polls + 1 : 0;
      changed |= !(&stable);
    end
    $display("tb_region:   %s settled after %0d polls, %0d cycles%s", value.name(), polls,
             cycle - started, changed ? "" : ", no change");
    done = 1'b1;
  endtask

  // Form and cut like the root: a cut pass that changed anything is followed
  // by another formation pass
  task automatic run_formation(output logic done);
    logic        changed;
    int unsigned rounds;
    rounds = 0;
    do begin
      rounds++;
      if (rounds > MAX_ROUNDS) begin
        fail($sformatf(
             "formation still cutting in round %0d, at most %0d expected", rounds, MAX_ROUNDS));
        done = 1'b0;
        return;
      end
      run_phase(PHASE_FORM, done, changed);
      if (!done) return;
      run_phase(PHASE_CUT, done, changed);
      if (!done) return;
    end while (changed);
    $display("tb_region:   formation done in %0d rounds", rounds);
  endtask

  // Status, alive and connectivity of every node
  task automatic check_status(int unsigned pattern, string when);
    for (int unsigned node = 0; node < TILES; node++) begin
      expect_node_t want;
      want = node_mem[pattern*TILES+node];
      if ($isunknown(status[node]) || $isunknown(alive[node])) begin
        fail($sformatf(
             "%s: node %s status %b alive %b unknown",
             when,
             node_name(
                 node
             ),
             status[node],
             alive[node]
             ));
        continue;
      end
      if (status[node].enabled != want.enabled || status[node].harvested != want.harvested ||
          status[node].retired != want.retired || status[node].sacrificed != want.sacrificed) begin
        fail($sformatf(
             "%s: node %s status expected enabled %b harvested %b retired %b sacrificed %b, observed %b %b %b %b",
             when,
             node_name(
                 node
             ),
             want.enabled,
             want.harvested,
             want.retired,
             want.sacrificed,
             status[node].enabled,
             status[node].harvested,
             status[node].retired,
             status[node].sacrificed
             ));
      end
      if (alive[node] != want.enabled) begin
        fail($sformatf(
             "%s: node %s alive_o %b, expected %b", when, node_name(node), alive[node], want.enabled
             ));
      end
      if (want.enabled && conn[node] !== want.conn) begin
        fail($sformatf(
             "%s: node %s conn_o %b, expected %b (bits W S E N)",
             when,
             node_name(
                 node
             ),
             conn[node],
             want.conn
             ));
      end
    end
  endtask

  // Records of every enabled node, in any slot order
  task automatic check_records(int unsigned pattern, string when);
    for (int unsigned node = 0; node < TILES; node++) begin
      expect_node_t                      want;
      logic         [REGION_RECORDS-1:0] used;
      want = node_mem[pattern*TILES+node];
      if (!want.enabled) continue;
      if ($isunknown(records[node])) begin
        fail($sformatf("%s: node %s rec_o has unknown bits", when, node_name(node)));
        continue;
      end
      used = '0;
      for (int unsigned slot = 0; slot < want.records; slot++) begin
        expect_record_t item;
        logic           found;
        item  = record_mem[(pattern*TILES+node)*REGION_RECORDS+slot];
        found = 1'b0;
        for (int unsigned other = 0; other < REGION_RECORDS; other++) begin
          if (!found && !used[other] && record_matches(item, records[node][other])) begin
            used[other] = 1'b1;
            found       = 1'b1;
          end
        end
        if (!found) begin
          fail($sformatf(
               "%s: node %s record missing: %s", when, node_name(node), expected_text(item)));
        end
      end
      for (int unsigned other = 0; other < REGION_RECORDS; other++) begin
        if (records[node][other].valid && !used[other]) begin
          fail($sformatf(
               "%s: node %s record %0d not in the model: %s",
               when,
               node_name(
                   node
               ),
               other,
               observed_text(
                   records[node][other]
               )
               ));
        end
      end
    end
  endtask

  // Highest row that the cw bead reaches going up from the bottom of the
  // segment of rows low..high in column x, and lowest row that the ccw bead
  // reaches going down from the top, through the stops of one limit set
  function automatic int unsigned cw_reach(bead_limit_t stops[TILES], int unsigned x,
                                           int unsigned low, int unsigned high);
    int unsigned row;
    row = low;
    while (row < high && !stops[row*COLS+x].cw_stop_up) row++;
    return row;
  endfunction

  function automatic int unsigned ccw_reach(bead_limit_t stops[TILES], int unsigned x,
                                            int unsigned low, int unsigned high);
    int unsigned row;
    row = high;
    while (row > low && !stops[row*COLS+x].ccw_stop_down) row--;
    return row;
  endfunction

  // Bead stops of every enabled node. The model sets a stop only where a limit
  // is narrower than the segment, while limit_o pins both ways and holds every
  // limit of a segment, so the rows that each bead reaches from its initial
  // end are compared, and every stop of the model must be present.
  task automatic check_limits(int unsigned pattern, string when);
    bead_limit_t want[TILES];
    for (int unsigned node = 0; node < TILES; node++) want[node] = limit_mem[pattern*TILES+node];
    for (int unsigned node = 0; node < TILES; node++) begin
      int unsigned x;
      int unsigned low;
      int unsigned high;
      if (!node_mem[pattern*TILES+node].enabled) continue;
      if ($isunknown(limits[node])) begin
        fail($sformatf("%s: node %s limit_o unknown", when, node_name(node)));
        continue;
      end
      x    = node % COLS;
      low  = node / COLS;
      high = node / COLS;
      while (low > 0 && node_mem[pattern*TILES+(low-1)*COLS+x].enabled) low--;
      while (high < ROWS - 1 && node_mem[pattern*TILES+(high+1)*COLS+x].enabled) high++;
      if (cw_reach(
              limits, x, low, high
          ) != cw_reach(
              want, x, low, high
          ) || ccw_reach(
              limits, x, low, high
          ) != ccw_reach(
              want, x, low, high
          )) begin
        fail($sformatf(
             "%s: node %s in rows %0d..%0d: cw reaches row %0d, ccw row %0d, expected %0d and %0d",
             when,
             node_name(
                 node
             ),
             low,
             high,
             cw_reach(
                 limits, x, low, high
             ),
             ccw_reach(
                 limits, x, low, high
             ),
             cw_reach(
                 want, x, low, high
             ),
             ccw_reach(
                 want, x, low, high
             )
             ));
      end
      if ((want[node] & ~limits[node]) != '0) begin
        fail($sformatf(
             "%s: node %s limit_o %b lacks a stop of the model, %b",
             when,
             node_name(
                 node
             ),
             limits[node],
             want[node]
             ));
      end
      if (limits[node].cw_stop_down && !limits[node].cw_stop_up
          || limits[node].ccw_stop_up && !limits[node].ccw_stop_down) begin
        fail($sformatf(
             "%s: node %s bounds a bead toward its starting end, limit_o %b",
             when,
             node_name(
                 node
             ),
             limits[node]
             ));
      end
    end
  endtask

  // One bead load per enabled node in the map phase, at the model's positions
  task automatic check_beads(int unsigned pattern);
    int unsigned early;
    early = 0;
    for (int unsigned node = 0; node < TILES; node++) begin
      expect_node_t want;
      bead_pos_e    cw_want;
      bead_pos_e    ccw_want;
      want     = node_mem[pattern*TILES+node];
      cw_want  = bead_pos_e'(want.cw);
      ccw_want = bead_pos_e'(want.ccw);
      early += early_inits[node];
      if (!want.enabled) continue;
      if (map_inits[node] != 1) begin
        fail($sformatf(
             "node %s: %0d bead loads at or after PHASE_MAP, expected 1",
             node_name(
                 node
             ),
             map_inits[node]
             ));
      end else if (int'(cw_loaded[node]) != int'(want.cw) || int'(ccw_loaded[node]) != int'(want.ccw)) begin
        fail($sformatf(
             "node %s: beads loaded cw %s ccw %s, expected cw %s ccw %s",
             node_name(
                 node
             ),
             cw_loaded[node].name(),
             ccw_loaded[node].name(),
             cw_want.name(),
             ccw_want.name()
             ));
      end
    end
    if (early != 0) $display("tb_region:   note: %0d bead loads before PHASE_MAP", early);
  endtask

  // Nothing may change after the map phase
  task automatic check_frozen();
    for (int unsigned node = 0; node < TILES; node++) begin
      if (rises[node] != 0) begin
        fail($sformatf(
             "node %s enabled again %0d times after formation started", node_name(node), rises[node]
             ));
      end
    end
  endtask

  // Form, classify, extend, load the beads and resume, checking the status
  // once formation is done when asked to
  task automatic run_epoch(int unsigned pattern, logic check, output logic done);
    logic        changed;
    int unsigned joins;
    joins = 0;
    do begin
      run_formation(done);
      if (!done) return;
      run_phase(PHASE_CLASS, done, changed);
      if (!done) return;
      run_phase(PHASE_JOIN, done, changed);
      if (!done) return;
      run_phase(PHASE_CUT, done, changed);
      if (!done) return;
      if (changed) begin
        joins++;
        $display("tb_region:   join round %0d", joins);
        if (joins > MAX_JOINS) begin
          fail($sformatf("still joining after %0d rounds", MAX_JOINS));
          done = 1'b0;
          return;
        end
      end
    end while (changed);
    if (check) check_status(pattern, "after PHASE_JOIN");
    run_phase(PHASE_EXTEND, done, changed);
    if (!done) return;
    if (check) check_records(pattern, "after PHASE_EXTEND");
    send(1'b0, PHASE_MAP);
    repeat (2 * POLL_GAP) @(posedge clk);
    send(1'b0, PHASE_RESUME);
    send(1'b0, PHASE_RUN);
    repeat (POLL_GAP) @(posedge clk);
  endtask

  task automatic clear_bead_loads();
    for (int unsigned node = 0; node < TILES; node++) begin
      early_inits[node] = 0;
      map_inits[node]   = 0;
      cw_loaded[node]   = BEAD_BELOW;
      ccw_loaded[node]  = BEAD_BELOW;
    end
  endtask

  task automatic run_pattern(int unsigned pattern);
    logic        done;
    logic        later;
    int unsigned waited;
    int unsigned enabled_count;
    pattern_name   = name_of(name_mem[pattern]);
    pattern_errors = 0;
    enabled_count  = 0;
    later          = 1'b0;
    for (int unsigned node = 0; node < TILES; node++) begin
      enabled_count += node_mem[pattern*TILES+node].enabled;
      later |= node_mem[pattern*TILES+node].retire_later;
    end
    $display("tb_region: pattern %0d %s, %0d of %0d tiles enabled in the model%s", pattern,
             pattern_name, enabled_count, TILES, later ? " after a second formation" : "");

    // Hold the fault set through reset
    rst_n    = 1'b0;
    root_cmd = STAGE_IDLE;
    retire   = '0;
    for (int unsigned node = 0; node < TILES; node++) begin
      harvest[node]      = node_mem[pattern*TILES+node].harvest;
      retire_req[node]   = node_mem[pattern*TILES+node].retire;
      enabled_seen[node] = 1'b1;
      rises[node]        = 0;
    end
    clear_bead_loads();
    repeat (3) @(posedge clk);
    #1;
    rst_n  = 1'b1;

    // Wait for every node to be ready
    waited = 0;
    while (ready !== '1) begin
      @(posedge clk);
      waited++;
      if (waited == READY_LIMIT) begin
        fail($sformatf(
             "ready_o of %0d nodes still low %0d cycles after reset",
             TILES - $countones(
                 ready
             ),
             READY_LIMIT
             ));
        return;
      end
    end
    @(posedge clk);

    // Form at boot
    run_epoch(pattern, !later, done);
    if (!done) return;

    // Take the retirements at the pause and form again from the disabled set
    if (later) begin
      send(1'b0, PHASE_PAUSE);
      for (int unsigned node = 0; node < TILES; node++) begin
        retire[node] = node_mem[pattern*TILES+node].retire_later;
      end
      $display("tb_region:   retiring %0d tiles", $countones(retire));
      repeat (POLL_GAP) @(posedge clk);
      send(1'b0, PHASE_DRAIN);
      repeat (POLL_GAP) @(posedge clk);
      clear_bead_loads();
      run_epoch(pattern, 1'b1, done);
      if (!done) return;
    end

    check_status(pattern, "in PHASE_RUN");
    check_records(pattern, "in PHASE_RUN");
    check_limits(pattern, "in PHASE_RUN");
    check_beads(pattern);
    check_frozen();
    $display("tb_region:   %s", pattern_errors == 0 ? "matches the model" : $sformatf
             ("%0d errors", pattern_errors));
  endtask

  initial begin
    string       only;
    int unsigned ran;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "region";
    if (!$value$plusargs("POLLS=%d", max_polls)) max_polls = 0;
    if (!$value$plusargs("PATTERN=%s", only)) only = "";
    $display(
        "tb_region: test %s, %0dx%0d mesh, tree depth %0d, polls %0d cycles apart, at most %0d, %0d, %0d and %0d in a form, cut, class and extend pass",
        test_name, COLS, ROWS, DEPTH, POLL_GAP, pass_polls(PHASE_FORM), pass_polls(PHASE_CUT),
        pass_polls(PHASE_CLASS), pass_polls(PHASE_EXTEND));
    cycle      = 0;
    errors     = 0;
    rst_n      = 1'b0;
    root_cmd   = STAGE_IDLE;
    harvest    = '0;
    retire_req = '0;
    retire     = '0;
    read_tables();

    ran = 0;
    for (int unsigned pattern = 0; pattern < pattern_count; pattern++) begin
      if (only != "" && name_of(name_mem[pattern]) != only) continue;
      run_pattern(pattern);
      ran++;
    end
    if (ran == 0) begin
      errors++;
      $display("FAIL no pattern named %s", only);
    end

    $display("tb_region: %0d patterns, %0d errors", ran, errors);
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
