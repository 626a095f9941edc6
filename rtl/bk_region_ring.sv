// Region rings, extensions and records

module bk_region_ring
  import bk_pkg::*;
#(
  parameter int unsigned COLS = 12,
  parameter int unsigned ROWS = 8
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  coord_t                            coord_i,
  input  logic                              clear_i,
  input  logic                              class_i,
  input  logic                              extend_i,
  input  logic                              enabled_i,
  input  logic         [      NUM_DIRS-1:0] nbr_disabled_i,
  input  region_side_t [      NUM_DIRS-1:0] rside_i,
  output region_side_t [      NUM_DIRS-1:0] rside_next_o,
  output region_rec_t  [REGION_RECORDS-1:0] rec_o,
  output logic         [     NUM_TURNS-1:0] mask_o,
  output bead_limit_t                       limit_o,
  output logic                              change_o
);

  // Records by role: the one side region, the corners learned from the west
  // and east neighbors, and extensions through a node on no ring
  localparam int unsigned ROLE_SIDE = 0;
  localparam int unsigned ROLE_WEST = 1;
  localparam int unsigned ROLE_EAST = 2;
  localparam int unsigned ROLE_SOUTH = 3;
  localparam int unsigned ROLE_NORTH = 4;
  localparam int unsigned NUM_ROLES = 5;
  localparam int unsigned COUNT_W = $clog2(NUM_ROLES + 1);
  localparam int unsigned RECORD_SLOTS = 2;

  localparam logic [COORD_W-1:0] TOP_ROW = COORD_W'(ROWS - 1);
  localparam logic [COORD_W-1:0] EAST_COL = COORD_W'(COLS - 1);

  // Mask runs that one node starts or passes on, each to a stop row
  typedef logic [NUM_TURNS-1:0][COORD_W-1:0] stop_rows_t;

  typedef region_side_t [NUM_DIRS-1:0] side_set_t;

  typedef struct packed {
    logic [NUM_TURNS-1:0] here;
    logic [NUM_TURNS-1:0] up;
    stop_rows_t           up_stop;
    logic [NUM_TURNS-1:0] down;
    stop_rows_t           down_stop;
  } mask_start_t;

  region_rec_t [NUM_ROLES-1:0] role_d;
  region_rec_t [NUM_ROLES-1:0] role_q;
  logic                        south_probe_d;
  logic                        south_probe_q;
  coord_t                      south_low_d;
  coord_t                      south_low_q;
  coord_t                      south_high_d;
  coord_t                      south_high_q;
  logic                        north_probe_d;
  logic                        north_probe_q;
  coord_t                      north_low_d;
  coord_t                      north_low_q;
  coord_t                      north_high_d;
  coord_t                      north_high_q;
  logic                        south_reply_d;
  logic                        south_reply_q;
  logic        [  COORD_W-1:0] south_ref_d;
  logic        [  COORD_W-1:0] south_ref_q;
  logic                        north_reply_d;
  logic                        north_reply_q;
  logic        [  COORD_W-1:0] north_ref_d;
  logic        [  COORD_W-1:0] north_ref_q;

  region_rec_t                 side_found;
  region_rec_t                 west_found;
  region_rec_t                 east_found;
  logic        [    COORD_W:0] row_above;
  logic        [    COORD_W:0] row_below;
  logic        [    COORD_W:0] col_left;
  logic        [    COORD_W:0] col_right;
  logic                        on_ring;
  logic                        south_origin;
  logic                        south_self_ref;
  logic                        south_in;
  logic                        south_in_ref;
  logic                        south_path;
  logic                        south_end;
  logic                        south_take;
  logic                        north_from_nw;
  logic                        north_from_ne;
  logic                        north_origin;
  logic                        north_self_ref;
  logic                        north_in;
  logic                        north_in_ref;
  logic                        north_path;
  logic                        north_end;
  logic                        north_take;
  logic        [  COUNT_W-1:0] role_count;
  logic        [NUM_TURNS-1:0] mask_d;
  logic        [NUM_TURNS-1:0] mask_q;
  logic        [NUM_TURNS-1:0] up_run_d;
  logic        [NUM_TURNS-1:0] up_run_q;
  stop_rows_t                  up_stop_d;
  stop_rows_t                  up_stop_q;
  logic        [NUM_TURNS-1:0] down_run_d;
  logic        [NUM_TURNS-1:0] down_run_q;
  stop_rows_t                  down_stop_d;
  stop_rows_t                  down_stop_q;
  mask_start_t                 run_in;
  mask_start_t                 runs;
  logic                        pin_cw;
  logic                        pin_ccw;
  logic                        east_top;
  logic                        is_m_south;
  logic                        is_m_north;
  bead_limit_t                 limit_d;
  bead_limit_t                 limit_q;

  // Region type from the mesh edges a box touches
  function automatic region_type_e classify(input coord_t low, input coord_t high);
    logic         [3:0] touched;
    region_type_e       rtype;
    touched = {high.y == TOP_ROW, low.y == '0, low.x == '0, high.x == EAST_COL};
    unique case (touched)
      4'b0000: rtype = FB_5;
      4'b1000: rtype = FB_2;
      4'b0100: rtype = FB_8;
      4'b0010: rtype = FB_4;
      4'b0001: rtype = FB_6;
      4'b1010: rtype = FB_1;
      4'b1001: rtype = FB_3;
      4'b0110: rtype = FB_7;
      4'b0101: rtype = FB_9;
      // Three edges take the family of the edge opposite the missing one
      4'b1110: rtype = FB_4;
      4'b1101: rtype = FB_6;
      4'b0111: rtype = FB_8;
      4'b1011: rtype = FB_2;
      default: rtype = FB_NONE;
    endcase
    return rtype;
  endfunction

  function automatic region_rec_t make_rec(input coord_t low, input coord_t high,
                                           input ring_pos_e pos);
    region_rec_t rec;
    rec = '0;
    if (classify(low, high) != FB_NONE) begin
      rec.valid = 1'b1;
      rec.rtype = classify(low, high);
      rec.low   = low;
      rec.high  = high;
      rec.pos   = pos;
    end
    return rec;
  endfunction

  function automatic mask_start_t run_up(input mask_start_t start, input turn_e turn,
                                         input logic [COORD_W-1:0] stop);
    mask_start_t next;
    next               = start;
    next.up[turn]      = 1'b1;
    next.up_stop[turn] = stop;
    return next;
  endfunction

  function automatic mask_start_t run_down(input mask_start_t start, input turn_e turn,
                                           input logic [COORD_W-1:0] stop);
    mask_start_t next;
    next                 = start;
    next.down[turn]      = 1'b1;
    next.down_stop[turn] = stop;
    return next;
  endfunction

  // Join two sets of runs, keeping the farther stop where both run a turn the same way
  function automatic mask_start_t merge_runs(input mask_start_t a, input mask_start_t b);
    mask_start_t next;
    next.here = a.here | b.here;
    next.up   = a.up | b.up;
    next.down = a.down | b.down;
    for (int turn = 0; turn < NUM_TURNS; turn++) begin
      next.up_stop[turn] = (b.up[turn] && (!a.up[turn] || b.up_stop[turn] > a.up_stop[turn]))
                         ? b.up_stop[turn] : a.up_stop[turn];
      next.down_stop[turn] = (b.down[turn] && (!a.down[turn] || b.down_stop[turn] < a.down_stop[turn]))
                           ? b.down_stop[turn] : a.down_stop[turn];
    end
    return next;
  endfunction

  // Mask runs that one record starts at this row
  function automatic mask_start_t record_runs(input region_rec_t rec,
                                              input logic [COORD_W-1:0] row);
    mask_start_t               start;
    logic        [COORD_W-1:0] self_or_ref;
    start       = '0;
    self_or_ref = rec.ref_row;
    if (!rec.ext_south && !rec.ext_north) self_or_ref = row;
    if (rec.valid) begin
      unique case (rec.rtype)
        FB_1: begin
          if (rec.pos == RING_SE) begin
            start = run_up(start, TURN_ES, TOP_ROW);
            start = run_up(start, TURN_NW, TOP_ROW);
          end
        end
        FB_2, FB_5: begin
          // Mask ES above M and SW from y_hi-1 down to M in the west column
          if (rec.ext_south && {1'b0, row} == {1'b0, rec.ref_row} + 1'b1) begin
            start.here[TURN_ES] = 1'b1;
            start               = run_up(start, TURN_ES, TOP_ROW);
          end
          if (rec.pos inside {RING_WEST, RING_SW} && {1'b0, row} + 1'b1 == {1'b0, rec.high.y}) begin
            start.here[TURN_SW] = 1'b1;
            start               = run_down(start, TURN_SW, self_or_ref);
          end

          // Mask ES and NW above the south-east corner, NW only up to m
          if (rec.pos == RING_SE) begin
            start = run_up(start, TURN_ES, TOP_ROW);
            start = run_up(start, TURN_NW, rec.ext_north ? rec.ref_row : TOP_ROW);
          end

          // Mask EN of an FB-5 below the south-east corner and from n up to below m
          if (rec.rtype == FB_5) begin
            if (rec.pos == RING_SE) start = run_down(start, TURN_EN, '0);
            if (rec.pos == RING_NE && rec.ext_north) begin
              start.here[TURN_EN] = 1'b1;
              start               = run_up(start, TURN_EN, rec.ref_row - 1'b1);
            end
            if (rec.pos == RING_NORTH) start = run_up(start, TURN_ES, TOP_ROW);
            if (rec.pos == RING_SOUTH) start = run_down(start, TURN_EN, '0);
          end
        end
        FB_6: begin
          if (rec.pos == RING_NORTH) start = run_up(start, TURN_ES, TOP_ROW);
          if (rec.pos == RING_SOUTH) start = run_down(start, TURN_EN, '0);
        end
        FB_7, FB_8: begin
          // Mask EN and SW below the north-east corner, the FB-1 and FB-2 masks upside down
          if (rec.pos == RING_NE) begin
            start = run_down(start, TURN_EN, '0);
            start = run_down(start, TURN_SW, '0);
          end

          // Mask EN below m and NW from y_lo+1 up to m in the FB-8 west column
          if (rec.rtype == FB_8) begin
            if (rec.ext_north && {1'b0, row} + 1'b1 == {1'b0, rec.ref_row}) begin
              start.here[TURN_EN] = 1'b1;
              start               = run_down(start, TURN_EN, '0);
            end
            if (rec.pos inside {RING_WEST, RING_NW} && {1'b0, row} == {1'b0, rec.low.y} + 1'b1) begin
              start.here[TURN_NW] = 1'b1;
              start               = run_up(start, TURN_NW, self_or_ref);
            end
          end
        end
        FB_4: begin
          // Mask ES and NW above s and SW and EN below n in the east column, starting
          // on the east side itself where the region meets the mesh edge
          if (rec.pos == RING_SE || (rec.pos == RING_EAST && row == '0)) begin
            start.here[TURN_ES] = rec.pos == RING_EAST;
            start.here[TURN_NW] = rec.pos == RING_EAST;
            start               = run_up(start, TURN_ES, TOP_ROW);
            start               = run_up(start, TURN_NW, TOP_ROW);
          end
          if (rec.pos == RING_NE || (rec.pos == RING_EAST && row == TOP_ROW)) begin
            start.here[TURN_SW] = start.here[TURN_SW] || rec.pos == RING_EAST;
            start.here[TURN_EN] = start.here[TURN_EN] || rec.pos == RING_EAST;
            start               = run_down(start, TURN_SW, '0);
            start               = run_down(start, TURN_EN, '0);
          end

          // Mask the turns back toward the west edge above and below the region
          if (rec.pos == RING_NORTH) begin
            start = run_up(start, TURN_ES, TOP_ROW);
            start = run_up(start, TURN_NW, TOP_ROW);
          end
          if (rec.pos == RING_SOUTH) begin
            start = run_down(start, TURN_EN, '0);
            start = run_down(start, TURN_SW, '0);
          end
        end
        default: ;
      endcase
    end
    return start;
  endfunction

  // Exchange toward each neighbor from one set of ring state
  function automatic side_set_t side_of(
      input logic side_valid, input coord_t side_low, input coord_t side_high,
      input logic south_probe, input coord_t south_low, input coord_t south_high,
      input logic south_reply, input logic [COORD_W-1:0] south_ref, input logic north_probe,
      input coord_t north_low, input coord_t north_high, input logic north_reply,
      input logic [COORD_W-1:0] north_ref, input logic [NUM_TURNS-1:0] up_run,
      input stop_rows_t up_stop, input logic [NUM_TURNS-1:0] down_run, input stop_rows_t down_stop);
    side_set_t sides;
    sides = '0;
    for (int dir = 0; dir < NUM_DIRS; dir++) begin
      sides[dir].ring = side_valid;
      sides[dir].low  = side_low;
      sides[dir].high = side_high;
    end
    sides[SOUTH].probe     = south_probe;
    sides[SOUTH].low       = south_low;
    sides[SOUTH].high      = south_high;
    sides[SOUTH].reply     = north_reply;
    sides[SOUTH].ref_row   = north_ref;
    sides[SOUTH].mask_run  = down_run;
    sides[SOUTH].mask_stop = down_stop;
    sides[NORTH].probe     = north_probe;
    sides[NORTH].low       = north_low;
    sides[NORTH].high      = north_high;
    sides[NORTH].reply     = south_reply;
    sides[NORTH].ref_row   = south_ref;
    sides[NORTH].mask_run  = up_run;
    sides[NORTH].mask_stop = up_stop;
    return sides;
  endfunction

  // Neighbor rows and columns, one bit wider so the edges do not wrap
  assign row_above = {1'b0, coord_i.y} + 1'b1;
  assign row_below = {1'b0, coord_i.y} - 1'b1;
  assign col_right = {1'b0, coord_i.x} + 1'b1;
  assign col_left  = {1'b0, coord_i.x} - 1'b1;

  // Learn the side region from the one disabled neighbor
  always_comb begin
    side_found = '0;
    if (enabled_i) begin
      if (nbr_disabled_i[SOUTH]) begin
        side_found = make_rec(rside_i[SOUTH].low, rside_i[SOUTH].high, RING_NORTH);
      end else if (nbr_disabled_i[NORTH]) begin
        side_found = make_rec(rside_i[NORTH].low, rside_i[NORTH].high, RING_SOUTH);
      end else if (nbr_disabled_i[WEST]) begin
        side_found = make_rec(rside_i[WEST].low, rside_i[WEST].high, RING_EAST);
      end else if (nbr_disabled_i[EAST]) begin
        side_found = make_rec(rside_i[EAST].low, rside_i[EAST].high, RING_WEST);
      end
    end
  end

  // Learn the corners from the side nodes beside them
  always_comb begin
    west_found = '0;
    if (enabled_i && !nbr_disabled_i[WEST] && rside_i[WEST].ring
        && col_left == {1'b0, rside_i[WEST].high.x}) begin
      if (row_below == {1'b0, rside_i[WEST].high.y}) begin
        west_found = make_rec(rside_i[WEST].low, rside_i[WEST].high, RING_NE);
      end else if (row_above == {1'b0, rside_i[WEST].low.y}) begin
        west_found = make_rec(rside_i[WEST].low, rside_i[WEST].high, RING_SE);
      end
    end
  end

  always_comb begin
    east_found = '0;
    if (enabled_i && !nbr_disabled_i[EAST] && rside_i[EAST].ring
        && col_right == {1'b0, rside_i[EAST].low.x}) begin
      if (row_below == {1'b0, rside_i[EAST].high.y}) begin
        east_found = make_rec(rside_i[EAST].low, rside_i[EAST].high, RING_NW);
      end else if (row_above == {1'b0, rside_i[EAST].low.y}) begin
        east_found = make_rec(rside_i[EAST].low, rside_i[EAST].high, RING_SW);
      end
    end
  end

  assign on_ring = role_q[ROLE_SIDE].valid || role_q[ROLE_WEST].valid || role_q[ROLE_EAST].valid;

  // Walk south from the south-west corner of FB-2 and FB-5 to M
  assign south_origin = role_q[ROLE_EAST].pos == RING_SW
                     && role_q[ROLE_EAST].rtype inside {FB_2, FB_5};
  assign south_self_ref = south_origin && (role_q[ROLE_SIDE].valid || role_q[ROLE_WEST].valid
                                           || coord_i.y == '0);
  assign south_in = enabled_i && !nbr_disabled_i[NORTH] && rside_i[NORTH].probe;
  assign south_in_ref = south_in && (on_ring || coord_i.y == '0);

  // The row of M climbs the extension and the west side up to its north-west corner
  assign south_path = south_probe_q || (role_q[ROLE_SIDE].pos == RING_WEST
                                        && role_q[ROLE_SIDE].rtype inside {FB_2, FB_5});
  assign south_end = role_q[ROLE_EAST].pos == RING_NW && role_q[ROLE_EAST].rtype == FB_5;
  assign south_take = enabled_i && !nbr_disabled_i[SOUTH] && rside_i[SOUTH].reply
                   && (south_path || south_end);

  // Walk north from the north-west corner of FB-8 and the north-east corner of FB-5 to m
  assign north_from_nw = role_q[ROLE_EAST].pos == RING_NW && role_q[ROLE_EAST].rtype == FB_8;
  assign north_from_ne = role_q[ROLE_WEST].pos == RING_NE && role_q[ROLE_WEST].rtype == FB_5;
  assign north_origin = north_from_nw || north_from_ne;
  assign north_self_ref = north_origin
                       && (role_q[ROLE_SIDE].valid || coord_i.y == TOP_ROW
                           || (north_from_nw && role_q[ROLE_WEST].valid)
                           || (north_from_ne && role_q[ROLE_EAST].valid));
  assign north_in = enabled_i && !nbr_disabled_i[SOUTH] && rside_i[SOUTH].probe;
  assign north_in_ref = north_in && (on_ring || coord_i.y == TOP_ROW);

  // The row of m descends the extension and the side in that column
  assign north_path = north_probe_q
                   || (role_q[ROLE_SIDE].pos == RING_WEST && role_q[ROLE_SIDE].rtype == FB_8)
                   || (role_q[ROLE_SIDE].pos == RING_EAST && role_q[ROLE_SIDE].rtype == FB_5);
  assign north_end = role_q[ROLE_WEST].pos == RING_SE && role_q[ROLE_WEST].rtype == FB_5;
  assign north_take = enabled_i && !nbr_disabled_i[NORTH] && rside_i[NORTH].reply
                   && (north_path || north_end);

  always_comb begin
    role_d        = role_q;
    south_probe_d = south_probe_q;
    south_low_d   = south_low_q;
    south_high_d  = south_high_q;
    north_probe_d = north_probe_q;
    north_low_d   = north_low_q;
    north_high_d  = north_high_q;
    south_reply_d = south_reply_q;
    south_ref_d   = south_ref_q;
    north_reply_d = north_reply_q;
    north_ref_d   = north_ref_q;

    if (clear_i || !enabled_i) begin
      role_d        = '0;
      south_probe_d = 1'b0;
      north_probe_d = 1'b0;
      south_reply_d = 1'b0;
      north_reply_d = 1'b0;
    end else if (class_i) begin
      role_d[ROLE_SIDE] = side_found;
      role_d[ROLE_WEST] = west_found;
      role_d[ROLE_EAST] = east_found;
    end else if (extend_i) begin
      // Forward the probes
      south_probe_d = (south_origin && !south_self_ref) || (south_in && !south_in_ref);
      south_low_d = south_origin ? role_q[ROLE_EAST].low : rside_i[NORTH].low;
      south_high_d = south_origin ? role_q[ROLE_EAST].high : rside_i[NORTH].high;
      north_probe_d = (north_origin && !north_self_ref) || (north_in && !north_in_ref);
      north_low_d   = north_from_nw ? role_q[ROLE_EAST].low
                    : north_from_ne ? role_q[ROLE_WEST].low : rside_i[SOUTH].low;
      north_high_d  = north_from_nw ? role_q[ROLE_EAST].high
                    : north_from_ne ? role_q[ROLE_WEST].high : rside_i[SOUTH].high;

      // Answer a probe at the reference node, else pass the answer on
      south_reply_d = south_self_ref || south_in_ref || (south_take && south_path);
      south_ref_d = (south_self_ref || south_in_ref) ? coord_i.y : rside_i[SOUTH].ref_row;
      north_reply_d = north_self_ref || north_in_ref || (north_take && north_path);
      north_ref_d = (north_self_ref || north_in_ref) ? coord_i.y : rside_i[NORTH].ref_row;

      // Record the row of M
      if (south_take) begin
        if (south_probe_q && south_origin || south_end) begin
          role_d[ROLE_EAST].ext_south = 1'b1;
          role_d[ROLE_EAST].ref_row   = rside_i[SOUTH].ref_row;
        end else if (south_probe_q) begin
          role_d[ROLE_SOUTH]           = make_rec(south_low_q, south_high_q, RING_NONE);
          role_d[ROLE_SOUTH].ext_south = 1'b1;
          role_d[ROLE_SOUTH].ref_row   = rside_i[SOUTH].ref_row;
        end else begin
          role_d[ROLE_SIDE].ext_south = 1'b1;
          role_d[ROLE_SIDE].ref_row   = rside_i[SOUTH].ref_row;
        end
      end

      // Record the row of m
      if (north_take) begin
        if (north_probe_q && north_from_nw) begin
          role_d[ROLE_EAST].ext_north = 1'b1;
          role_d[ROLE_EAST].ref_row   = rside_i[NORTH].ref_row;
        end else if (north_probe_q && north_from_ne || north_end) begin
          role_d[ROLE_WEST].ext_north = 1'b1;
          role_d[ROLE_WEST].ref_row   = rside_i[NORTH].ref_row;
        end else if (north_probe_q) begin
          role_d[ROLE_NORTH]           = make_rec(north_low_q, north_high_q, RING_NONE);
          role_d[ROLE_NORTH].ext_north = 1'b1;
          role_d[ROLE_NORTH].ref_row   = rside_i[NORTH].ref_row;
        end else begin
          role_d[ROLE_SIDE].ext_north = 1'b1;
          role_d[ROLE_SIDE].ref_row   = rside_i[NORTH].ref_row;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      role_q        <= '0;
      south_probe_q <= 1'b0;
      north_probe_q <= 1'b0;
      south_reply_q <= 1'b0;
      south_ref_q   <= '0;
      north_reply_q <= 1'b0;
      north_ref_q   <= '0;
    end else begin
      role_q        <= role_d;
      south_probe_q <= south_probe_d;
      north_probe_q <= north_probe_d;
      south_reply_q <= south_reply_d;
      south_ref_q   <= south_ref_d;
      north_reply_q <= north_reply_d;
      north_ref_q   <= north_ref_d;
    end
  end

  // Probe boxes are data, qualified by their probe bits
  always_ff @(posedge clk_i) begin
    south_low_q  <= south_low_d;
    south_high_q <= south_high_d;
    north_low_q  <= north_low_d;
    north_high_q <= north_high_d;
  end

  // Collect the mask runs that reach this node and those its records start
  always_comb begin
    mask_start_t local_runs;
    run_in = '0;
    if (enabled_i && coord_i.y != '0 && !nbr_disabled_i[SOUTH]) begin
      run_in.up      = rside_i[SOUTH].mask_run;
      run_in.up_stop = rside_i[SOUTH].mask_stop;
    end
    if (enabled_i && coord_i.y != TOP_ROW && !nbr_disabled_i[NORTH]) begin
      run_in.down      = rside_i[NORTH].mask_run;
      run_in.down_stop = rside_i[NORTH].mask_stop;
    end
    run_in.here = run_in.up | run_in.down;
    local_runs  = '0;
    for (int slot = 0; slot < REGION_RECORDS; slot++) begin
      local_runs = merge_runs(local_runs, record_runs(rec_o[slot], coord_i.y));
    end
    runs = merge_runs(run_in, local_runs);
  end

  // Mask this node and pass each run on until its stop row, in PHASE_EXTEND only
  always_comb begin
    mask_d      = mask_q;
    up_run_d    = up_run_q;
    up_stop_d   = up_stop_q;
    down_run_d  = down_run_q;
    down_stop_d = down_stop_q;
    if (clear_i || !enabled_i) begin
      mask_d      = '0;
      up_run_d    = '0;
      up_stop_d   = '0;
      down_run_d  = '0;
      down_stop_d = '0;
    end else if (extend_i) begin
      mask_d = runs.here;
      for (int turn = 0; turn < NUM_TURNS; turn++) begin
        up_run_d[turn]    = runs.up[turn] && coord_i.y < runs.up_stop[turn];
        up_stop_d[turn]   = up_run_d[turn] ? runs.up_stop[turn] : '0;
        down_run_d[turn]  = runs.down[turn] && coord_i.y > runs.down_stop[turn];
        down_stop_d[turn] = down_run_d[turn] ? runs.down_stop[turn] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q      <= '0;
      up_run_q    <= '0;
      up_stop_q   <= '0;
      down_run_q  <= '0;
      down_stop_q <= '0;
    end else begin
      mask_q      <= mask_d;
      up_run_q    <= up_run_d;
      up_stop_q   <= up_stop_d;
      down_run_q  <= down_run_d;
      down_stop_q <= down_stop_d;
    end
  end

  assign mask_o = mask_q;

  // Pin the beads beside the north and south sides of FB-5 and FB-6, bound the
  // cw bead at M and at the top of the FB-5 east side, and the ccw bead at m.
  // M and m are the nodes that answer a probe, and only FB-2 and FB-5 probe
  // south, only FB-5 and FB-8 north.
  assign pin_cw = role_q[ROLE_SIDE].pos == RING_NORTH && role_q[ROLE_SIDE].rtype inside {FB_5, FB_6};
  assign pin_ccw = role_q[ROLE_SIDE].pos == RING_SOUTH && role_q[ROLE_SIDE].rtype inside {FB_5, FB_6};
  assign east_top = role_q[ROLE_SIDE].pos == RING_EAST && role_q[ROLE_SIDE].rtype == FB_5
                 && coord_i.y == role_q[ROLE_SIDE].high.y;
  assign is_m_south = south_self_ref || south_in_ref;
  assign is_m_north = north_self_ref || north_in_ref;

  always_comb begin
    limit_d = limit_q;
    if (clear_i || !enabled_i) begin
      limit_d = '0;
    end else if (extend_i) begin
      limit_d.cw_stop_up    = limit_q.cw_stop_up || pin_cw || is_m_south || east_top;
      limit_d.cw_stop_down  = limit_q.cw_stop_down || pin_cw;
      limit_d.ccw_stop_up   = limit_q.ccw_stop_up || pin_ccw;
      limit_d.ccw_stop_down = limit_q.ccw_stop_down || pin_ccw || is_m_north;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else begin
      limit_q <= limit_d;
    end
  end

  assign limit_o = limit_q;

  assign change_o = (role_d != role_q) || (south_probe_d != south_probe_q)
                 || (north_probe_d != north_probe_q) || (south_reply_d != south_reply_q)
                 || (north_reply_d != north_reply_q)
                 || (south_probe_d && (south_low_d != south_low_q || south_high_d != south_high_q))
                 || (north_probe_d && (north_low_d != north_low_q || north_high_d != north_high_q))
                 || (south_reply_d && south_ref_d != south_ref_q)
                 || (north_reply_d && north_ref_d != north_ref_q)
                 || (mask_d != mask_q) || (up_run_d != up_run_q) || (up_stop_d != up_stop_q)
                 || (down_run_d != down_run_q) || (down_stop_d != down_stop_q)
                 || (limit_d != limit_q);

  // Drive the side region across and the probes and answers along the column.
  // The owner registers the next value, so a change reaches the neighbor one
  // cycle after it is made.
  assign rside_next_o = side_of(
      role_d[ROLE_SIDE].valid,
      role_d[ROLE_SIDE].low,
      role_d[ROLE_SIDE].high,
      south_probe_d,
      south_low_d,
      south_high_d,
      south_reply_d,
      south_ref_d,
      north_probe_d,
      north_low_d,
      north_high_d,
      north_reply_d,
      north_ref_d,
      up_run_d,
      up_stop_d,
      down_run_d,
      down_stop_d
  );


  // Pack the roles into two slots. A side node is a corner of no region, the two
  // corners of one node are opposite, and an extension node is on no ring.
  always_comb begin
    rec_o = '0;
    rec_o[0] = role_q[ROLE_SIDE].valid ? role_q[ROLE_SIDE]
             : role_q[ROLE_WEST].valid ? role_q[ROLE_WEST] : role_q[ROLE_SOUTH];
    rec_o[1] = role_q[ROLE_EAST].valid ? role_q[ROLE_EAST] : role_q[ROLE_NORTH];
  end

  always_comb begin
    role_count = '0;
    for (int role = 0; role < NUM_ROLES; role++) begin
      role_count = role_count + COUNT_W'(role_q[role].valid);
    end
  end

  // Records fit and none is lost in packing
  a_records_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(role_count) <= RECORD_SLOTS)
  else
    $error(
        "bk_region_ring: node (%0d,%0d) needs %0d records, %0d held",
        coord_i.x,
        coord_i.y,
        role_count,
        RECORD_SLOTS
    );

  a_slots_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {role_q[ROLE_SIDE].valid, role_q[ROLE_WEST].valid, role_q[ROLE_SOUTH].valid}
  ) && $onehot0(
      {role_q[ROLE_EAST].valid, role_q[ROLE_NORTH].valid}
  ))
  else
    $error(
        "bk_region_ring: node (%0d,%0d) roles side %b west %b east %b south %b north %b share a slot",
        coord_i.x,
        coord_i.y,
        role_q[ROLE_SIDE].valid,
        role_q[ROLE_WEST].valid,
        role_q[ROLE_EAST].valid,
        role_q[ROLE_SOUTH].valid,
        role_q[ROLE_NORTH].valid
    );

  // One disabled neighbor at most once formation has settled
  a_one_side :
  assert property (@(posedge clk_i) disable iff (!rst_ni) class_i && enabled_i |-> $onehot0(
      nbr_disabled_i
  ))
  else
    $error(
        "bk_region_ring: enabled node (%0d,%0d) has disabled neighbors %b",
        coord_i.x,
        coord_i.y,
        nbr_disabled_i
    );

  // Each column link carries one walk of each kind
  a_south_reply_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    extend_i |-> !((south_self_ref || south_in_ref) && south_take && south_path))
  else
    $error(
        "bk_region_ring: node (%0d,%0d) is M and also passes an answer north", coord_i.x, coord_i.y
    );

  a_north_reply_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    extend_i |-> !((north_self_ref || north_in_ref) && north_take && north_path))
  else
    $error(
        "bk_region_ring: node (%0d,%0d) is m and also passes an answer south", coord_i.x, coord_i.y
    );

  a_south_probe_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    extend_i |-> !(south_origin && south_in && !south_in_ref))
  else
    $error(
        "bk_region_ring: node (%0d,%0d) starts a south walk inside another", coord_i.x, coord_i.y
    );

  a_north_probe_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    extend_i |-> !(north_origin && north_in && !north_in_ref))
  else
    $error(
        "bk_region_ring: node (%0d,%0d) starts a north walk inside another", coord_i.x, coord_i.y
    );

  // Records only on enabled nodes, ring positions consistent with the box
  a_records_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enabled_i |=> (role_q == '0))
  else $error("bk_region_ring: disabled node (%0d,%0d) holds records", coord_i.x, coord_i.y);

  for (genvar slot = 0; slot < REGION_RECORDS; slot++) begin : g_slot_check
    a_ext_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rec_o[slot].ext_south && rec_o[slot].ext_north))
    else $error("bk_region_ring: node (%0d,%0d) record on both extensions", coord_i.x, coord_i.y);
  end

  // Masks run up for ES, EN and NW and down for EN and SW, each only into its own rows
  a_mask_run_turns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !up_run_q[TURN_SW] && !down_run_q[TURN_ES] && !down_run_q[TURN_NW])
  else
    $error(
        "bk_region_ring: node (%0d,%0d) runs a mask the wrong way, up %b down %b",
        coord_i.x,
        coord_i.y,
        up_run_q,
        down_run_q
    );

  for (genvar turn = 0; turn < NUM_TURNS; turn++) begin : g_run_check
    a_mask_run_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!up_run_q[turn] || coord_i.y < up_stop_q[turn])
      && (!down_run_q[turn] || coord_i.y > down_stop_q[turn]))
    else
      $error(
          "bk_region_ring: node (%0d,%0d) passes on a run of turn %0d that ends here",
          coord_i.x,
          coord_i.y,
          turn
      );

  end

  // Masks are kept from PHASE_EXTEND until the next formation
  a_mask_in_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && !extend_i && enabled_i |=> $stable(
      mask_q
  ) && $stable(
      up_run_q
  ) && $stable(
      down_run_q
  ))
  else
    $error(
        "bk_region_ring: node (%0d,%0d) changed its masks outside PHASE_EXTEND",
        coord_i.x,
        coord_i.y
    );

  // A pin holds a bead at the end of its segment, next to the region
  a_pin_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enabled_i && !clear_i |-> (!limit_q.cw_stop_down || nbr_disabled_i[SOUTH])
                             && (!limit_q.ccw_stop_up || nbr_disabled_i[NORTH]))
  else
    $error(
        "bk_region_ring: node (%0d,%0d) pins a bead away from its segment end, limits %b",
        coord_i.x,
        coord_i.y,
        limit_q
    );

  a_limit_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enabled_i |=> limit_q == '0)
  else $error("bk_region_ring: disabled node (%0d,%0d) holds bead limits", coord_i.x, coord_i.y);

  a_limit_in_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i && !extend_i && enabled_i |=> $stable(
      limit_q
  ))
  else
    $error(
        "bk_region_ring: node (%0d,%0d) changed its bead limits outside PHASE_EXTEND",
        coord_i.x,
        coord_i.y
    );

  a_mask_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enabled_i |=> mask_q == '0 && up_run_q == '0 && down_run_q == '0)
  else $error("bk_region_ring: disabled node (%0d,%0d) holds masks", coord_i.x, coord_i.y);

endmodule
