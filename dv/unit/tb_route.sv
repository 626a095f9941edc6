// Route unit testbench

module tb_route;
  import bk_pkg::*;

  parameter int unsigned COLS = 4;
  parameter int unsigned ROWS = 4;
  parameter int unsigned FIFO_DEPTH = 4;

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned ENTRIES = TILES * NUM_PORTS * TILES;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned BEAD_BITS = NUM_TURNS + 2 * NUM_DIRS;
  localparam int unsigned LABEL_CHARS = 32;
  localparam int unsigned REGION_WORDS = 4;
  localparam int unsigned REGION_W = 8 * LABEL_CHARS;

  // Waiting cycles after which a head keeps a locked output (interface specification, ordering table)
  localparam int unsigned FREEZE_WAIT = 8;

  typedef logic [NUM_PORTS-1:0] mask_t;

  // The model's stored route, route_t without the next-node turns
  typedef struct packed {
    logic [NUM_PORTS-1:0] cand;
    logic [NUM_PORTS-1:0] forced;
    logic [NUM_DIRS-1:0]  need_left;
    logic [NUM_DIRS-1:0]  need_right;
  } model_route_t;

  // One line of route.hex: the model's route and the turn each candidate makes
  typedef struct packed {
    logic [2:0]                unused;
    logic [NUM_PORTS-1:0][1:0] turn;
    mask_t                     own;
    model_route_t              route;
  } entry_t;

  // One line of node.hex: connectivity and bead bits at the initial beads
  typedef struct packed {
    logic [3:0]           unused;
    logic [NUM_DIRS-1:0]  right;
    logic [NUM_DIRS-1:0]  left;
    logic [NUM_TURNS-1:0] perm;
    logic [NUM_DIRS-1:0]  conn;
  } node_t;

  // One line of masks.hex: turn masks and the neighbor bits that never rise
  typedef struct packed {
    logic [NUM_DIRS-1:0]  dead_right;
    logic [NUM_DIRS-1:0]  dead_left;
    logic [2:0]           unused;
    logic                 enabled;
    logic [NUM_TURNS-1:0] mask;
  } status_t;

  // Model tables
  logic        [               7:0]               legal_mem  [             ENTRIES];
  entry_t                                         route_mem  [             ENTRIES];
  node_t                                          node_mem   [               TILES];
  region_rec_t                                    record_mem [TILES*REGION_RECORDS];
  status_t                                        status_mem [               TILES];
  logic        [      REGION_W-1:0]               region_mem [        REGION_WORDS];

  // Design under test
  logic                                           clk;
  logic                                           rst_n;
  coord_t                                         coord      [           NUM_PORTS];
  logic        [      NUM_DIRS-1:0]               conn       [           NUM_PORTS];
  region_rec_t [REGION_RECORDS-1:0]               records;
  logic        [     NUM_TURNS-1:0]               turn_mask;
  coord_t                                         wr_dst;
  route_t                                         wr_route   [           NUM_PORTS];
  logic        [     NUM_PORTS-1:0]               ra_valid;
  route_t                                         ra_route   [           NUM_PORTS];
  logic        [     NUM_TURNS-1:0]               perm;
  logic        [      NUM_DIRS-1:0]               nbr_left;
  logic        [      NUM_DIRS-1:0]               nbr_right;
  logic        [     NUM_PORTS-1:0][CREDIT_W-1:0] credit_cnt;
  logic        [     NUM_PORTS-1:0]               tie;
  logic        [     NUM_PORTS-1:0]               grant;
  mask_t                                          out_locked;
  mask_t                                          req        [           NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_dut
    bk_route #(
      .IN_PORT (port_e'(port)),
      .CREDIT_W(CREDIT_W)
    ) u_route (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .coord_i     (coord[port]),
      .conn_i      (conn[port]),
      .rec_i       (records),
      .mask_i      (turn_mask),
      .wr_dst_i    (wr_dst),
      .wr_route_o  (wr_route[port]),
      .ra_valid_i  (ra_valid[port]),
      .ra_route_i  (ra_route[port]),
      .perm_i      (perm),
      .nbr_left_i  (nbr_left),
      .nbr_right_i (nbr_right),
      .credit_cnt_i(credit_cnt),
      .tie_i       (tie[port]),
      .grant_i     (grant[port]),
      .out_locked_i(out_locked),
      .req_o       (req[port])
    );
  end

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference state of each input
  entry_t      entry                   [NUM_PORTS];
  int unsigned entry_node              [NUM_PORTS];
  int unsigned entry_dst               [NUM_PORTS];
  logic        loaded                  [NUM_PORTS];
  logic        held_valid              [NUM_PORTS];
  int unsigned held_port               [NUM_PORTS];
  logic        dropped_valid           [NUM_PORTS];
  int unsigned dropped_port            [NUM_PORTS];
  int unsigned waited                  [NUM_PORTS];
  mask_t       expected                [NUM_PORTS];

  int unsigned cycle;
  int unsigned errors;
  int unsigned offers;
  string       test_name;
  logic        region_mode;
  string       pattern_label;

  // Coverage of the selection rules
  int unsigned cov_credit;
  int unsigned cov_tie_high;
  int unsigned cov_tie_low;
  int unsigned cov_hold_against_credit;
  int unsigned cov_replace_own;
  int unsigned cov_replace_neighbor;
  int unsigned cov_drop;
  int unsigned cov_grant;
  int unsigned cov_forced;
  int unsigned cov_forced_turn;
  int unsigned cov_dead;
  int unsigned cov_unlocked_first;
  int unsigned cov_leave_locked;
  int unsigned cov_frozen_locked;
  int unsigned cov_next_turn;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned index_of(int unsigned node, int unsigned in_port,
                                           int unsigned dst);
    return (node * NUM_PORTS + in_port) * TILES + dst;
  endfunction

  function automatic coord_t coord_of(int unsigned node);
    coord_t result;
    result.x = COORD_W'(node % COLS);
    result.y = COORD_W'(node / COLS);
    return result;
  endfunction

  function automatic string port_name(int unsigned port);
    port_e value;
    value = port_e'(port);
    return value.name();
  endfunction

  function automatic string ports_text(mask_t mask);
    string letters;
    string text;
    letters = "NESWL";
    text    = "";
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (mask[port]) text = {text, string'(letters[port])};
    end
    return text == "" ? "-" : text;
  endfunction

  // Apply the model's candidate data to permission and neighbor bits
  function automatic mask_t legal_of(entry_t item, logic [NUM_TURNS-1:0] perm_bits,
                                     logic [NUM_DIRS-1:0] left, logic [NUM_DIRS-1:0] right);
    mask_t mask;
    mask = item.route.cand;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (item.own[port] && !perm_bits[item.turn[port]]) mask[port] = 1'b0;
    end
    for (int dir = 0; dir < NUM_DIRS; dir++) begin
      if (item.route.need_left[dir] && !left[dir]) mask[dir] = 1'b0;
      if (item.route.need_right[dir] && !right[dir]) mask[dir] = 1'b0;
    end
    return mask | (item.route.cand & item.route.forced);
  endfunction

  // Rank an output: unlocked before locked, then by credit count
  function automatic int rank(int unsigned port);
    return (out_locked[port] ? 0 : FIFO_DEPTH + 1) + int'(credit_cnt[port]);
  endfunction

  // Pick the best ranked output, lowest port on a tie when tie_i is high
  function automatic mask_t pick(mask_t legal, logic tie_bit);
    int best;
    int chosen;
    best   = -1;
    chosen = -1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (legal[port]) begin
        if (rank(port) > best || (rank(port) == best && !tie_bit)) begin
          best   = rank(port);
          chosen = port;
        end
      end
    end
    return chosen < 0 ? '0 : port_bit(port_e'(chosen));
  endfunction

  function automatic int unsigned lowest(mask_t mask);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (mask[port]) return port;
    end
    return 0;
  endfunction

  function automatic void fail(int unsigned port, string what, mask_t legal);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("FAIL cycle %0d input %s node (%0d,%0d) dst (%0d,%0d): %s", cycle, port_name(port),
               entry_node[port] % COLS, entry_node[port] / COLS, entry_dst[port] % COLS,
               entry_dst[port] / COLS, what);
      $display(
          "     legal %s, credits N%0d E%0d S%0d W%0d L%0d, locked %s, tie_i %0d, held %s after %0d cycles, expected %s, req_o %s",
          ports_text(legal), credit_cnt[0], credit_cnt[1], credit_cnt[2], credit_cnt[3],
          credit_cnt[4], ports_text(out_locked), tie[port], held_valid[port] ? ports_text(
          port_bit(port_e'(held_port[port]))) : "-", waited[port], ports_text(expected[port]),
          ports_text(req[port]));
    end
  endfunction

  // Compare one request with the reference and count which rule decided it.
  // A held output is kept while legal and unlocked, and while legal once the head is frozen.
  function automatic void check_request(int unsigned port, mask_t legal);
    mask_t fresh;
    mask_t tied;
    logic  frozen;
    logic  held_legal;
    logic  holding;
    int    best;

    fresh      = pick(legal, tie[port]);
    frozen     = waited[port] >= FREEZE_WAIT;
    held_legal = held_valid[port] && legal[held_port[port]];
    holding    = held_legal && (frozen || !out_locked[held_port[port]]);
    if (!ra_valid[port]) expected[port] = '0;
    else if (holding) expected[port] = port_bit(port_e'(held_port[port]));
    else expected[port] = fresh;

    // Check the request
    if (!ra_valid[port] || legal == '0) begin
      if (req[port] != '0) begin
        fail(port,
             ra_valid[port] ? "request with an empty legal set" : "request without ra_valid_i",
             legal);
      end
      return;
    end
    if (!$onehot(req[port])) fail(port, "req_o is not one-hot", legal);
    else if ((req[port] & ~legal) != '0) fail(port, "req_o outside the legal set", legal);
    else if (holding && req[port] != expected[port]) fail(port, "held choice not kept", legal);
    else if (!holding && held_legal && req[port] == port_bit(
            port_e'(held_port[port])
        ) && fresh != req[port])
      fail(port, "held output kept although another worm locked it", legal);
    else if (!holding && out_locked[lowest(req[port])] && !out_locked[lowest(fresh)])
      fail(port, "a locked output won over an unlocked legal output", legal);
    else if (!holding && rank(lowest(req[port])) != rank(lowest(fresh)))
      fail(port, "a legal output with a larger credit count lost", legal);
    else if (req[port] != expected[port]) fail(port, "tie not broken as tie_i asks", legal);

    // Count the rule that decided
    best = rank(lowest(fresh));
    tied = '0;
    for (int other = 0; other < NUM_PORTS; other++) begin
      if (legal[other] && rank(other) == best) tied[other] = 1'b1;
    end
    if (holding && fresh != expected[port]) cov_hold_against_credit++;
    if (holding && fresh != expected[port] && out_locked[held_port[port]]) cov_frozen_locked++;
    if (held_legal && !holding && fresh != port_bit(port_e'(held_port[port]))) cov_leave_locked++;
    if (!holding && $countones(legal) > 1) begin
      if ($countones(tied) > 1) begin
        if (tie[port]) cov_tie_high++;
        else cov_tie_low++;
      end else begin
        cov_credit++;
      end
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (legal[other] && out_locked[other] && int'(credit_cnt[other]) > int'(credit_cnt[lowest(
                fresh
            )]) && !out_locked[lowest(
                fresh
            )])
          cov_unlocked_first++;
      end
    end
    if (held_valid[port] && !held_legal) begin
      if (entry[port].own[held_port[port]] && !perm[entry[port].turn[held_port[port]]])
        cov_replace_own++;
      else cov_replace_neighbor++;
    end
    if (dropped_valid[port] && legal[dropped_port[port]] && expected[port] != port_bit(
            port_e'(dropped_port[port])
        ))
      cov_drop++;
    dropped_valid[port] = 1'b0;
  endfunction

  // Follow the held choice into the next cycle
  function automatic void advance(int unsigned port);
    held_valid[port] = ra_valid[port] && !grant[port] && expected[port] != '0;
    held_port[port]  = lowest(expected[port]);
    waited[port]     = (ra_valid[port] && !grant[port]) ? waited[port] + 1 : 0;
    if (ra_valid[port] && grant[port]) cov_grant++;
  endfunction

  function automatic void randomize_credits();
    int unsigned mode;
    mode = $urandom_range(9, 0);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (mode < 5) credit_cnt[port] = CREDIT_W'($urandom_range(FIFO_DEPTH, 0));
      else if (mode < 8) credit_cnt[port] = CREDIT_W'($urandom_range(FIFO_DEPTH, FIFO_DEPTH - 1));
    end
  endfunction

  // Lock outputs at random, or flip a few locks so that they last several cycles
  function automatic void randomize_locks(logic flip);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!flip) out_locked[port] = $urandom_range(2, 0) == 0;
      else if ($urandom_range(9, 0) < 2) out_locked[port] = !out_locked[port];
    end
  endfunction

  // Load an entry with at least one candidate for one input
  function automatic void load_entry(int unsigned port);
    int unsigned node;
    int unsigned dst;
    do begin
      node = $urandom_range(TILES - 1, 0);
      dst  = $urandom_range(TILES - 1, 0);
    end while (route_mem[index_of(
        node, port, dst
    )].route.cand == '0 || !node_enabled(
        node
    ) || !node_enabled(
        dst
    ));
    entry[port]         = route_mem[index_of(node, port, dst)];
    entry_node[port]    = node;
    entry_dst[port]     = dst;
    loaded[port]        = 1'b1;
    dropped_valid[port] = 1'b0;
    coord[port]         = coord_of(node);
    conn[port]          = node_mem[node].conn;
    ra_route[port]      = route_t'(entry[port].route);
  endfunction

  // Read the tables next to the legal.hex that the runner names
  task automatic read_tables();
    string legal_path;
    string folder;
    if ($value$plusargs("TABLES=%s", folder)) begin
      legal_path = {folder, "/legal.hex"};
    end else if ($value$plusargs("LEGAL=%s", legal_path)) begin
      folder = ".";
      for (int position = legal_path.len() - 1; position >= 0; position--) begin
        if (legal_path[position] == "/") begin
          folder = legal_path.substr(0, position - 1);
          break;
        end
      end
    end else begin
      $fatal(1, "tb_route: no model tables, give +LEGAL=PATH or +TABLES=FOLDER");
    end
    $display("tb_route: reading model tables from %s", folder);

    // Fill with marks so that a short or missing file is caught
    foreach (legal_mem[index]) legal_mem[index] = '1;
    foreach (route_mem[index]) route_mem[index] = '1;
    foreach (node_mem[index]) node_mem[index] = '1;
    $readmemh(legal_path, legal_mem);
    $readmemh({folder, "/route.hex"}, route_mem);
    $readmemh({folder, "/node.hex"}, node_mem);
    foreach (legal_mem[index]) begin
      if (legal_mem[index][7:NUM_PORTS] != '0 || route_mem[index].unused != '0) begin
        $fatal(1, "tb_route: entry %0d missing from the model tables of %0dx%0d", index, COLS,
               ROWS);
      end
    end
    foreach (node_mem[index]) begin
      if (node_mem[index].unused != '0)
        $fatal(1, "tb_route: node %0d missing from node.hex", index);
    end
    if (region_mode) read_region_tables(folder);
  endtask

  // Read the records and masks of one fault pattern, and check that they are its own
  task automatic read_region_tables(string folder);
    string label;
    string wanted;
    byte   character;
    foreach (region_mem[index]) region_mem[index] = '1;
    foreach (record_mem[index]) record_mem[index] = '1;
    foreach (status_mem[index]) status_mem[index] = '1;
    $readmemh({folder, "/region.hex"}, region_mem);
    if (region_mem[0] != REGION_W'(COLS) || region_mem[1] != REGION_W'(ROWS) ||
        region_mem[2] != REGION_W'(REGION_RECORDS)) begin
      $fatal(
          1,
          "tb_route: %s holds no region tables for %0dx%0d with %0d records, write them with gen_tables.py",
          folder, COLS, ROWS, REGION_RECORDS);
    end
    label = "";
    for (int position = LABEL_CHARS - 1; position >= 0; position--) begin
      character = region_mem[3][8*position+:8];
      if (character != 0) label = {label, string'(character)};
    end
    wanted = pattern_label.len() > LABEL_CHARS ? pattern_label.substr(0, LABEL_CHARS - 1) :
        pattern_label;
    if (label != wanted)
      $fatal(1, "tb_route: %s holds the tables of pattern %s, not %s", folder, label, wanted);
    $readmemh({folder, "/records.hex"}, record_mem);
    $readmemh({folder, "/masks.hex"}, status_mem);
    foreach (record_mem[index]) begin
      if (record_mem[index].rtype > FB_9)
        $fatal(1, "tb_route: record %0d missing from records.hex", index);
    end
    foreach (status_mem[index]) begin
      if (status_mem[index].unused != '0)
        $fatal(1, "tb_route: node %0d missing from masks.hex", index);
    end
    $display("tb_route: region tables of pattern %s", label);
  endtask

  // Drive the records and turn masks of one node
  function automatic void load_node(int unsigned node);
    for (int slot = 0; slot < REGION_RECORDS; slot++) begin
      records[slot] = region_mode ? record_mem[node*REGION_RECORDS+slot] : '0;
    end
    turn_mask = region_mode ? status_mem[node].mask : '0;
  endfunction

  function automatic logic node_enabled(int unsigned node);
    return !region_mode || status_mem[node].enabled;
  endfunction

  // Inputs without an enabled neighbor never write a head in region mode
  function automatic logic input_active(int unsigned node, int unsigned port);
    return !region_mode || port == PORT_LOCAL || node_mem[node].conn[port];
  endfunction

  // Every node, input and destination at the initial beads
  task automatic sweep();
    node_t       bits;
    mask_t       legal;
    int unsigned checked;
    checked = 0;
    $display("tb_route: static sweep, %0d nodes x %0d inputs x %0d destinations%s", TILES,
             NUM_PORTS, TILES, region_mode ? {", pattern ", pattern_label} : "");
    for (int unsigned node = 0; node < TILES; node++) begin
      if (!node_enabled(node)) continue;
      bits = node_mem[node];
      load_node(node);
      for (int unsigned dst = 0; dst < TILES; dst++) begin
        if (!node_enabled(dst)) continue;
        @(posedge clk);
        #1;
        wr_dst    = coord_of(dst);
        perm      = bits.perm;
        nbr_left  = bits.left;
        nbr_right = bits.right;
        randomize_credits();
        randomize_locks(1'b0);
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          entry[port]      = route_mem[index_of(node, port, dst)];
          entry_node[port] = node;
          entry_dst[port]  = dst;
          coord[port]      = coord_of(node);
          conn[port]       = bits.conn;
          ra_route[port]   = route_t'(entry[port].route);
          ra_valid[port]   = input_active(node, port) && legal_mem[index_of(node, port, dst)] != '0;
          grant[port]      = ra_valid[port];
          tie[port]        = 1'($urandom_range(1, 0));
        end

        @(negedge clk);
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          legal = NUM_PORTS'(legal_mem[index_of(node, port, dst)]);
          if (!region_mode) begin
            check_static(port, '1);
            checked++;
          end else if (input_active(node, port)) begin
            check_region_static(port);
            checked++;
          end

          // Check the candidate data against the model's own legal set
          if (legal_of(entry[port], bits.perm, bits.left, bits.right) != legal) begin
            $fatal(1, "tb_route: route.hex and legal.hex disagree at entry %0d", index_of(
                   node, port, dst));
          end
          check_request(port, ra_valid[port] ? legal : '0);
          advance(port);
          offers += ra_valid[port];
        end
      end
    end
    $display(
        "tb_route: static sweep done, %0d routes, %0d offered at the initial beads, %0d errors",
        checked, offers, errors);
    if (region_mode)
      $display("tb_route: %0d candidates left to neighbor bits that never rise", cov_dead);
  endtask

  // Compare the static route with the region model's entry. A forced port with no turn and no
  // neighbor bit is legal either way. A candidate that the model drops because the neighbor's turn is
  // masked or leads to a disabled node may stay, since that neighbor bit never rises.
  function automatic void check_region_static(int unsigned port);
    route_t  want;
    route_t  got;
    status_t status;
    logic    got_needs;
    logic    dead;
    string   name;
    want   = route_t'(entry[port].route);
    got    = wr_route[port];
    status = status_mem[entry_node[port]];
    check_next_turn(port);
    for (int out = 0; out < NUM_PORTS; out++) begin
      name      = port_name(out);
      got_needs = out < NUM_DIRS && (got.need_left[out] || got.need_right[out]);
      if (want.cand[out] && want.forced[out]) begin
        if (!got.cand[out]) fail(port, {"cand lacks forced ", name}, '0);
        else if (!got.forced[out] && (entry[port].own[out] || got_needs))
          fail(port, {name, " not forced"}, '0);
      end else if (want.cand[out]) begin
        if (!got.cand[out]) begin
          fail(port, {"cand lacks ", name}, '0);
        end else if (got.forced[out]) begin
          fail(port, {name, " forced, the model leaves it to the beads"}, '0);
        end else if (out < NUM_DIRS && (got.need_left[out] != want.need_left[out] ||
                                        got.need_right[out] != want.need_right[out])) begin
          fail(port, $sformatf(
               "%s needs left %0d right %0d, model %0d %0d",
               name,
               got.need_left[out],
               got.need_right[out],
               want.need_left[out],
               want.need_right[out]
               ), '0);
        end
      end else if (got.cand[out]) begin
        dead = out < NUM_DIRS && !got.forced[out] && ((got.need_left[out] && status.dead_left[out]) ||
                                                      (got.need_right[out] && status.dead_right[out]));
        if (dead) cov_dead++;
        else
          fail(port, $sformatf(
               "cand has %s%s, the model drops it", name, got.forced[out] ? " forced" : ""), '0);
      end
    end
  endfunction

  // Offer every entry with a forced port while the permissions deny its turn
  task automatic forced_sweep();
    int unsigned earlier_errors;
    int unsigned entries;
    logic        any;
    mask_t       legal;
    mask_t       forced;
    earlier_errors = errors;
    entries        = 0;
    $display("tb_route: forced sweep, permissions and neighbor bits against the forced ports");
    for (int unsigned node = 0; node < TILES; node++) begin
      if (!node_enabled(node)) continue;
      load_node(node);
      for (int unsigned dst = 0; dst < TILES; dst++) begin
        if (!node_enabled(dst)) continue;
        any = 1'b0;
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          if (input_active(node, port) && route_mem[index_of(node, port, dst)].route.forced != '0)
            any = 1'b1;
        end
        if (!any) continue;

        // Deny every forced turn, and in half the cycles every other bit too
        @(posedge clk);
        #1;
        wr_dst = coord_of(dst);
        if ($urandom_range(1, 0) == 0) {perm, nbr_left, nbr_right} = '0;
        else {perm, nbr_left, nbr_right} = BEAD_BITS'($urandom);
        randomize_credits();
        randomize_locks(1'b0);
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          entry[port]      = route_mem[index_of(node, port, dst)];
          entry_node[port] = node;
          entry_dst[port]  = dst;
          coord[port]      = coord_of(node);
          conn[port]       = node_mem[node].conn;
          ra_route[port]   = route_t'(entry[port].route);
          ra_valid[port]   = input_active(node, port) && entry[port].route.forced != '0;
          grant[port]      = ra_valid[port];
          tie[port]        = 1'($urandom_range(1, 0));
          for (int out = 0; out < NUM_PORTS; out++) begin
            if (ra_valid[port] && entry[port].route.forced[out] && entry[port].own[out]) begin
              perm[entry[port].turn[out]] = 1'b0;
            end
          end
        end

        @(negedge clk);
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          legal  = ra_valid[port] ? legal_of(entry[port], perm, nbr_left, nbr_right) : '0;
          forced = entry[port].route.cand & entry[port].route.forced;
          check_request(port, legal);
          if (ra_valid[port] && (req[port] & forced) != '0) begin
            cov_forced++;
            if (entry[port].own[lowest(req[port])]) cov_forced_turn++;
          end
          advance(port);
          entries += ra_valid[port];
        end
      end
    end
    $display(
        "tb_route: forced sweep done, %0d entries, %0d forced ports taken, %0d of them turning, %0d errors",
        entries, cov_forced, cov_forced_turn, errors - earlier_errors);
    if (entries == 0) begin
      errors++;
      $display("FAIL pattern %s has no forced port", pattern_label);
    end
  endtask

  // The restricted turns a head could take at the neighbor behind each of its stored candidates
  function automatic void check_next_turn(int unsigned port);
    route_t                 got;
    coord_t                 here;
    coord_t                 dst;
    logic   [NUM_TURNS-1:0] want;
    got           = wr_route[port];
    here          = coord_of(entry_node[port]);
    dst           = coord_of(entry_dst[port]);
    want          = '0;
    want[TURN_ES] = got.cand[PORT_EAST] && dst.y < here.y;
    want[TURN_EN] = got.cand[PORT_EAST] && dst.y > here.y;
    want[TURN_SW] = got.cand[PORT_SOUTH] && dst.x < here.x;
    want[TURN_NW] = got.cand[PORT_NORTH] && dst.x < here.x;
    if (got.next_turn != want) begin
      fail(port, $sformatf(
           "next_turn %b for candidates %s, expected %b (ES SW EN NW from bit 0)",
           got.next_turn,
           ports_text(
               got.cand
           ),
           want
           ), '0);
    end
    if (want != '0) cov_next_turn++;
  endfunction

  function automatic void check_static(int unsigned port, logic [NUM_DIRS-1:0] conn_mask);
    route_t want;
    route_t got;
    want = entry[port].route;
    want.cand[NUM_DIRS-1:0] &= conn_mask;
    want.need_left &= conn_mask;
    want.need_right &= conn_mask;
    got = wr_route[port];
    check_next_turn(port);
    if (got.cand != want.cand) begin
      fail(port, $sformatf("cand %s, model %s", ports_text(got.cand), ports_text(want.cand)), '0);
    end
    if (got.forced != '0)
      fail(port, $sformatf("forced %s without fault regions", ports_text(got.forced)), '0);
    if ((got.need_left & want.cand[NUM_DIRS-1:0]) != want.need_left) begin
      fail(port, $sformatf(
           "need_left %b on candidates, model %b",
           got.need_left & want.cand[NUM_DIRS-1:0],
           want.need_left
           ), '0);
    end
    if ((got.need_right & want.cand[NUM_DIRS-1:0]) != want.need_right) begin
      fail(port, $sformatf(
           "need_right %b on candidates, model %b",
           got.need_right & want.cand[NUM_DIRS-1:0],
           want.need_right
           ), '0);
    end
  endfunction

  // Every node and destination again with random neighbors missing
  task automatic sweep_connectivity();
    logic        [NUM_DIRS-1:0] conn_mask;
    int unsigned                earlier_errors;
    earlier_errors = errors;
    $display("tb_route: connectivity sweep, random neighbors missing");
    ra_valid = '0;
    grant    = '0;
    for (int unsigned node = 0; node < TILES; node++) begin
      for (int unsigned dst = 0; dst < TILES; dst++) begin
        @(posedge clk);
        #1;
        wr_dst = coord_of(dst);
        for (int unsigned dir = 0; dir < NUM_DIRS; dir++) conn_mask[dir] = $urandom_range(9, 0) < 7;
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          entry[port]      = route_mem[index_of(node, port, dst)];
          entry_node[port] = node;
          entry_dst[port]  = dst;
          coord[port]      = coord_of(node);
          conn[port]       = node_mem[node].conn & conn_mask;
        end

        @(negedge clk);
        for (int unsigned port = 0; port < NUM_PORTS; port++) begin
          check_static(port, conn[port]);
          check_request(port, '0);
          advance(port);
        end
      end
    end
    $display("tb_route: connectivity sweep done, %0d errors", errors - earlier_errors);
  endtask

  // One directed cycle on the north input, the other inputs idle
  task automatic directed_cycle(mask_t want, logic grant_bit, string what);
    @(negedge clk);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (port != PORT_NORTH) begin
        check_request(port, '0);
        advance(port);
      end
    end
    check_request(PORT_NORTH, ra_valid[PORT_NORTH] ? legal_of(
                  entry[PORT_NORTH], perm, nbr_left, nbr_right) : '0);
    if (req[PORT_NORTH] != want || expected[PORT_NORTH] != want) begin
      errors++;
      $display("FAIL cycle %0d held-choice sequence, %s: expected %s, reference %s, req_o %s",
               cycle, what, ports_text(want), ports_text(expected[PORT_NORTH]), ports_text(
               req[PORT_NORTH]));
    end
    grant[PORT_NORTH] = grant_bit;
    advance(PORT_NORTH);
    @(posedge clk);
    #1;
    grant = '0;
  endtask

  // A head at (2,1) from the north for (0,0) holds S until the SW bit of (2,0) falls
  task automatic held_choice_sequence();
    int unsigned node;
    int unsigned dst;
    int unsigned earlier_errors;
    earlier_errors = errors;
    node           = 1 * COLS + 2;
    dst            = 0;
    $display("tb_route: held-choice sequence at (2,1), north input, destination (0,0)");
    @(posedge clk);
    #1;
    ra_valid               = '0;
    grant                  = '0;
    tie                    = '0;
    entry[PORT_NORTH]      = route_mem[index_of(node, PORT_NORTH, dst)];
    entry_node[PORT_NORTH] = node;
    entry_dst[PORT_NORTH]  = dst;
    ra_route[PORT_NORTH]   = entry[PORT_NORTH].route;
    if (entry[PORT_NORTH].route.cand != (port_bit(
            PORT_SOUTH
        ) | port_bit(
            PORT_WEST
        )) || !entry[PORT_NORTH].route.need_right[PORT_SOUTH] ||
            !entry[PORT_NORTH].own[PORT_WEST]) begin
      $fatal(1, "tb_route: the model's route at (2,1) is not S needing Rsw and W turning SW");
    end

    // Offer with S ahead on credits and no output locked
    out_locked             = '0;
    perm                   = '1;
    nbr_left               = '1;
    nbr_right              = '1;
    credit_cnt             = '0;
    credit_cnt[PORT_SOUTH] = CREDIT_W'(FIFO_DEPTH);
    credit_cnt[PORT_WEST]  = CREDIT_W'(1);
    ra_valid[PORT_NORTH]   = 1'b1;
    directed_cycle(port_bit(PORT_SOUTH), 1'b0, "first offer");

    // Keep S although W now has more credits
    credit_cnt[PORT_SOUTH] = '0;
    credit_cnt[PORT_WEST]  = CREDIT_W'(FIFO_DEPTH);
    directed_cycle(port_bit(PORT_SOUTH), 1'b0, "credits turn to W");

    // Lose the SW bit of (2,0) and switch to W in the same cycle
    nbr_right[PORT_SOUTH] = 1'b0;
    directed_cycle(port_bit(PORT_WEST), 1'b0, "Rsw falls");

    // Keep W when S comes back with more credits, until the grant
    nbr_right[PORT_SOUTH]  = 1'b1;
    credit_cnt[PORT_SOUTH] = CREDIT_W'(FIFO_DEPTH);
    credit_cnt[PORT_WEST]  = '0;
    directed_cycle(port_bit(PORT_WEST), 1'b0, "Rsw returns");
    directed_cycle(port_bit(PORT_WEST), 1'b1, "grant");

    // Choose afresh after the grant
    directed_cycle(port_bit(PORT_SOUTH), 1'b0, "after the grant");

    // Drop the held S with the offer and choose W afresh on credits
    credit_cnt[PORT_SOUTH] = '0;
    credit_cnt[PORT_WEST]  = CREDIT_W'(FIFO_DEPTH);
    ra_valid[PORT_NORTH]   = 1'b0;
    directed_cycle('0, 1'b0, "offer withdrawn");
    ra_valid[PORT_NORTH] = 1'b1;
    directed_cycle(port_bit(PORT_WEST), 1'b0, "offer again");

    // Lose the own SW permission while W is held
    perm[TURN_SW] = 1'b0;
    directed_cycle(port_bit(PORT_SOUTH), 1'b0, "own SW falls");
    ra_valid[PORT_NORTH] = 1'b0;
    directed_cycle('0, 1'b0, "offer ends");
    $display("tb_route: held-choice sequence done, %0d errors", errors - earlier_errors);
  endtask

  // The same head leaves a locked S or W for the other output until it has waited FREEZE_WAIT
  // cycles, and from then on keeps its output while legal
  task automatic locked_choice_sequence();
    int unsigned earlier_errors;
    mask_t       south;
    mask_t       west;
    earlier_errors = errors;
    south          = port_bit(PORT_SOUTH);
    west           = port_bit(PORT_WEST);
    $display("tb_route: locked-output sequence at (2,1), north input, destination (0,0)");
    @(posedge clk);
    #1;
    ra_valid               = '0;
    grant                  = '0;
    tie                    = '0;
    perm                   = '1;
    nbr_left               = '1;
    nbr_right              = '1;
    out_locked             = '0;
    credit_cnt             = '0;
    credit_cnt[PORT_SOUTH] = CREDIT_W'(FIFO_DEPTH);
    credit_cnt[PORT_WEST]  = CREDIT_W'(1);
    ra_valid[PORT_NORTH]   = 1'b1;
    directed_cycle(south, 1'b0, "first offer");

    // Leave S once another worm locks it, and take the unlocked W despite fewer credits
    out_locked = south;
    directed_cycle(west, 1'b0, "S locked");

    // Back to S when W is locked and S is free
    out_locked = west;
    directed_cycle(south, 1'b0, "W locked, S free");

    // With both locked the choice follows the credits
    out_locked = south | west;
    directed_cycle(south, 1'b0, "both locked, S ahead");
    for (int unsigned round = 0; round < FREEZE_WAIT - 4; round++) begin
      credit_cnt[PORT_SOUTH] = (round % 2 == 0) ? '0 : CREDIT_W'(FIFO_DEPTH);
      credit_cnt[PORT_WEST]  = (round % 2 == 0) ? CREDIT_W'(FIFO_DEPTH) : '0;
      directed_cycle((round % 2 == 0) ? west : south, 1'b0, "both locked, credits swap");
    end

    // Frozen after FREEZE_WAIT waiting cycles: keep the locked output against credits and locks
    credit_cnt[PORT_SOUTH] = (expected[PORT_NORTH] == south) ? '0 : CREDIT_W'(FIFO_DEPTH);
    credit_cnt[PORT_WEST]  = (expected[PORT_NORTH] == south) ? CREDIT_W'(FIFO_DEPTH) : '0;
    if (expected[PORT_NORTH] == south) begin
      directed_cycle(south, 1'b0, "frozen, S kept");
      out_locked = south;
      directed_cycle(south, 1'b0, "frozen, S kept while locked and W free");

      // Leave it only when it turns illegal
      nbr_right[PORT_SOUTH] = 1'b0;
      directed_cycle(west, 1'b0, "frozen, Rsw falls");
    end else begin
      directed_cycle(west, 1'b0, "frozen, W kept");
      out_locked = west;
      directed_cycle(west, 1'b0, "frozen, W kept while locked and S free");
      perm[TURN_SW] = 1'b0;
      directed_cycle(south, 1'b0, "frozen, own SW falls");
    end
    directed_cycle(expected[PORT_NORTH], 1'b1, "grant");

    // A new head is not frozen
    perm                   = '1;
    nbr_right              = '1;
    out_locked             = south;
    credit_cnt[PORT_SOUTH] = CREDIT_W'(FIFO_DEPTH);
    credit_cnt[PORT_WEST]  = '0;
    directed_cycle(west, 1'b0, "after the grant, S locked");
    ra_valid[PORT_NORTH] = 1'b0;
    out_locked           = '0;
    directed_cycle('0, 1'b0, "offer ends");
    $display("tb_route: locked-output sequence done, %0d errors", errors - earlier_errors);
  endtask

  // Random routes, permissions, credits, ties and grants
  task automatic random_phase(int unsigned cycles);
    int unsigned bit_index;
    mask_t       legal     [NUM_PORTS];
    $display("tb_route: random phase, %0d cycles", cycles);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      loaded[port]        = 1'b0;
      dropped_valid[port] = 1'b0;
    end
    repeat (cycles) begin
      @(posedge clk);
      #1;

      // Move each input on: new head after a grant, keep waiting, drop or re-offer
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (ra_valid[port] && grant[port]) begin
          ra_valid[port] = $urandom_range(9, 0) < 7;
          if (ra_valid[port]) load_entry(port);
        end else if (ra_valid[port]) begin
          if ($urandom_range(99, 0) < 4) begin
            ra_valid[port]      = 1'b0;
            dropped_valid[port] = held_valid[port];
            dropped_port[port]  = held_port[port];
          end
        end else if ($urandom_range(9, 0) < 4) begin
          if (!loaded[port] || $urandom_range(1, 0) == 0) load_entry(port);
          ra_valid[port] = 1'b1;
        end
        grant[port] = 1'b0;
        tie[port]   = 1'($urandom_range(1, 0));
      end

      // Flip a permission or neighbor bit now and then
      if ($urandom_range(99, 0) < 35) begin
        bit_index = $urandom_range(BEAD_BITS - 1, 0);
        if (bit_index < NUM_TURNS) perm[bit_index] = !perm[bit_index];
        else if (bit_index < NUM_TURNS + NUM_DIRS)
          nbr_left[bit_index-NUM_TURNS] = !nbr_left[bit_index-NUM_TURNS];
        else nbr_right[bit_index-NUM_TURNS-NUM_DIRS] = !nbr_right[bit_index-NUM_TURNS-NUM_DIRS];
      end else if ($urandom_range(99, 0) < 5) begin
        {perm, nbr_left, nbr_right} = BEAD_BITS'($urandom);
      end

      // Keep every offered legal set non-empty by granting one candidate its bits
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (ra_valid[port] && legal_of(entry[port], perm, nbr_left, nbr_right) == '0) begin
          repair(port);
        end
      end

      randomize_credits();
      randomize_locks(1'b1);
      wr_dst = coord_of($urandom_range(TILES - 1, 0));

      // Check, then grant some requests as the allocator would
      @(negedge clk);
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        legal[port] = ra_valid[port] ? legal_of(entry[port], perm, nbr_left, nbr_right) : '0;
        check_request(port, legal[port]);
        grant[port] = req[port] != '0 && $urandom_range(99, 0) < 25;
        advance(port);
        offers += ra_valid[port];
      end
    end
    $display("tb_route: random phase done, %0d errors", errors);
  endtask

  function automatic void repair(int unsigned port);
    int unsigned choice;
    do choice = $urandom_range(NUM_PORTS - 1, 0); while (!entry[port].route.cand[choice]);
    if (entry[port].own[choice]) perm[entry[port].turn[choice]] = 1'b1;
    if (choice < NUM_DIRS) begin
      if (entry[port].route.need_left[choice]) nbr_left[choice] = 1'b1;
      if (entry[port].route.need_right[choice]) nbr_right[choice] = 1'b1;
    end
  endfunction

  // Offer a head whose every candidate is forbidden
  task automatic offer_empty();
    int unsigned found;
    found = 0;
    @(posedge clk);
    #1;
    ra_valid  = '0;
    grant     = '0;
    perm      = '0;
    nbr_left  = '0;
    nbr_right = '0;
    for (int unsigned node = 0; node < TILES && found == 0; node++) begin
      for (int unsigned dst = 0; dst < TILES && found == 0; dst++) begin
        for (int unsigned port = 0; port < NUM_PORTS && found == 0; port++) begin
          if (route_mem[index_of(
                  node, port, dst
              )].route.cand != '0 && legal_of(
                  route_mem[index_of(node, port, dst)], '0, '0, '0
              ) == '0) begin
            entry[port]      = route_mem[index_of(node, port, dst)];
            entry_node[port] = node;
            entry_dst[port]  = dst;
            ra_route[port]   = route_t'(entry[port].route);
            ra_valid[port]   = 1'b1;
            found            = port + 1;
          end
        end
      end
    end
    if (found == 0) $fatal(1, "tb_route: no entry can have an empty legal set");
    $display(
        "tb_route: offering a head with an empty legal set on input %s, expect the design's assertion",
        port_name(found - 1));
    @(negedge clk);
    check_request(found - 1, '0);
    if (req[found-1] == '0) $display("tb_route: req_o stays zero with an empty legal set");
    repeat (2) @(posedge clk);
  endtask

  initial begin
    int unsigned cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "route";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200000;
    region_mode = $value$plusargs("PATTERN=%s", pattern_label) ||
        $value$plusargs("FAULTS=%s", pattern_label);
    $display("tb_route: test %s, %0dx%0d mesh, credit counts up to %0d%s", test_name, COLS, ROWS,
             FIFO_DEPTH, region_mode ? {", fault pattern ", pattern_label} : ", no faults");
    read_tables();

    // Hold reset with nothing offered
    cycle      = 0;
    errors     = 0;
    offers     = 0;
    rst_n      = 1'b0;
    ra_valid   = '0;
    grant      = '0;
    tie        = '0;
    perm       = '0;
    nbr_left   = '0;
    nbr_right  = '0;
    credit_cnt = '0;
    out_locked = '0;
    wr_dst     = '0;
    records    = '0;
    turn_mask  = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      coord[port]         = '0;
      conn[port]          = '0;
      ra_route[port]      = '0;
      held_valid[port]    = 1'b0;
      held_port[port]     = 0;
      dropped_valid[port] = 1'b0;
      dropped_port[port]  = 0;
      waited[port]        = 0;
      expected[port]      = '0;
      loaded[port]        = 1'b0;
      entry[port]         = '0;
      entry_node[port]    = 0;
      entry_dst[port]     = 0;
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    sweep();
    if (region_mode) begin
      forced_sweep();
    end else begin
      sweep_connectivity();
      held_choice_sequence();
      locked_choice_sequence();
    end
    if ($test$plusargs("EMPTY")) begin
      offer_empty();
    end else begin
      random_phase(cycles);
    end

    // Report coverage of the selection rules
    $display("tb_route: %0d offers, %0d grants", offers, cov_grant);
    $display("tb_route: decided by credit %0d, by tie_i high %0d, by tie_i low %0d", cov_credit,
             cov_tie_high, cov_tie_low);
    $display(
        "tb_route: held against credit %0d, replaced on own permission %0d, on neighbor bit %0d, dropped %0d",
        cov_hold_against_credit, cov_replace_own, cov_replace_neighbor, cov_drop);
    $display(
        "tb_route: unlocked over more credits %0d, locked output left %0d, locked output kept when frozen %0d",
        cov_unlocked_first, cov_leave_locked, cov_frozen_locked);
    $display("tb_route: stored routes with a next-node turn %0d", cov_next_turn);
    if (region_mode) begin
      $display("tb_route: forced ports taken %0d, %0d against a denied turn", cov_forced,
               cov_forced_turn);
    end
    if (!$test$plusargs("EMPTY")) begin
      if (cov_credit == 0 || cov_tie_high == 0 || cov_tie_low == 0 || cov_hold_against_credit == 0 ||
          cov_replace_own == 0 || cov_replace_neighbor == 0 || cov_drop == 0 || cov_grant == 0 ||
          cov_unlocked_first == 0 || cov_leave_locked == 0 || cov_frozen_locked == 0 ||
          cov_next_turn == 0 || (region_mode && cov_forced == 0)) begin
        errors++;
        $display("FAIL a selection rule was never exercised");
      end
    end

    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
