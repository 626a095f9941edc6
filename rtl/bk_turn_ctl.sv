// Bead state and turn permissions

module bk_turn_ctl
  import bk_pkg::*;
#(
  parameter bit BEAD_MIGRATION = 1'b1
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic                                       init_i,
  input  bead_pos_e                                  cw_init_i,
  input  bead_pos_e                                  ccw_init_i,
  input  logic        [NUM_TURNS-1:0]                mask_i,
  input  logic        [ NUM_DIRS-1:0]                conn_i,
  output logic        [NUM_TURNS-1:0]                perm_o,
  output logic        [ NUM_DIRS-1:0]                exp_left_o,
  output logic        [ NUM_DIRS-1:0]                exp_right_o,
  input  bead_limit_t                                limit_i,
  input  logic        [NUM_PORTS-1:0][NUM_TURNS-1:0] turn_cand_i,
  input  logic        [NUM_PORTS-1:0][NUM_PORTS-1:0] lock_i,
  input  bead_side_t  [ NUM_DIRS-1:0]                bead_side_i,
  output bead_side_t  [ NUM_DIRS-1:0]                bead_side_o,
  output bead_pos_e                                  cw_o,
  output bead_pos_e                                  ccw_o,
  output logic                                       move_o
);

  // Reset parks cw below and ccw above every node, which forbids ES and EN
  // everywhere. That is acyclic on its own and a subset of every initial placement.
  localparam bead_pos_e CW_RESET = BEAD_BELOW;
  localparam bead_pos_e CCW_RESET = BEAD_ABOVE;

  bead_pos_e                 cw_d;
  bead_pos_e                 cw_q;
  bead_pos_e                 ccw_d;
  bead_pos_e                 ccw_q;
  logic      [NUM_TURNS-1:0] perm_d;
  logic      [NUM_TURNS-1:0] perm_q;
  logic      [NUM_TURNS-1:0] open_d;
  logic      [NUM_TURNS-1:0] bead_allowed;
  logic      [ NUM_DIRS-1:0] exp_left_d;
  logic      [ NUM_DIRS-1:0] exp_left_q;
  logic      [ NUM_DIRS-1:0] exp_right_d;
  logic      [ NUM_DIRS-1:0] exp_right_q;

  // Turns permitted by a bead placement
  function automatic logic [NUM_TURNS-1:0] bead_perm(input bead_pos_e cw, input bead_pos_e ccw);
    logic [NUM_TURNS-1:0] allowed;
    allowed[TURN_ES] = (cw == BEAD_HERE) || (cw == BEAD_ABOVE);
    allowed[TURN_SW] = (cw == BEAD_HERE) || (cw == BEAD_BELOW);
    allowed[TURN_EN] = (ccw == BEAD_HERE) || (ccw == BEAD_BELOW);
    allowed[TURN_NW] = (ccw == BEAD_HERE) || (ccw == BEAD_ABOVE);
    return allowed;
  endfunction

  // Turns whose output port leads to an enabled node
  function automatic logic [NUM_TURNS-1:0] turn_open(input logic [NUM_DIRS-1:0] links);
    logic [NUM_TURNS-1:0] open;
    open[TURN_ES] = links[SOUTH];
    open[TURN_SW] = links[WEST];
    open[TURN_EN] = links[NORTH];
    open[TURN_NW] = links[WEST];
    return open;
  endfunction

  // Left turns by arrival side (SE, WS, NW, EN)
  function automatic logic [NUM_DIRS-1:0] export_left(input logic en, input logic nw);
    logic [NUM_DIRS-1:0] left;
    left        = '1;
    left[WEST]  = en;
    left[SOUTH] = nw;
    return left;
  endfunction

  // Right turns by arrival side (SW, WN, NE, ES)
  function automatic logic [NUM_DIRS-1:0] export_right(input logic es, input logic sw);
    logic [NUM_DIRS-1:0] right;
    right        = '1;
    right[WEST]  = es;
    right[NORTH] = sw;
    return right;
  endfunction

  localparam logic [NUM_TURNS-1:0] PERM_RESET = bead_perm(CW_RESET, CCW_RESET);
  // Connectivity resets to no neighbor, so reset exports no restricted turn
  localparam logic [NUM_TURNS-1:0] OPEN_RESET = PERM_RESET & turn_open('0);

  // Load the beads
  always_comb begin
    cw_d  = cw_q;
    ccw_d = ccw_q;
    if (init_i) begin
      cw_d  = cw_init_i;
      ccw_d = ccw_init_i;
    end
  end

  // Permit what the next bead state allows and the masks leave
  assign perm_d      = bead_perm(cw_d, ccw_d) & ~mask_i;

  // Export the permitted turns a packet from each neighbor could take here and leave by
  assign open_d      = perm_d & turn_open(conn_i);
  assign exp_left_d  = export_left(open_d[TURN_EN], open_d[TURN_NW]);
  assign exp_right_d = export_right(open_d[TURN_ES], open_d[TURN_SW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cw_q        <= CW_RESET;
      ccw_q       <= CCW_RESET;
      perm_q      <= PERM_RESET;
      exp_left_q  <= export_left(OPEN_RESET[TURN_EN], OPEN_RESET[TURN_NW]);
      exp_right_q <= export_right(OPEN_RESET[TURN_ES], OPEN_RESET[TURN_SW]);
    end else begin
      cw_q        <= cw_d;
      ccw_q       <= ccw_d;
      perm_q      <= perm_d;
      exp_left_q  <= exp_left_d;
      exp_right_q <= exp_right_d;
    end
  end

  assign perm_o      = perm_q;
  assign cw_o        = cw_q;
  assign ccw_o       = ccw_q;

  // Migration is not built yet
  assign bead_side_o = '0;
  assign move_o      = 1'b0;
  logic unused_migration;
  assign unused_migration = ^{BEAD_MIGRATION, limit_i, turn_cand_i, lock_i, bead_side_i};
  assign exp_left_o       = exp_left_q;
  assign exp_right_o      = exp_right_q;

  assign bead_allowed     = bead_perm(cw_q, ccw_q);

  // Bead encodings
  a_init_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_i |-> (cw_init_i inside {BEAD_BELOW, BEAD_HERE, BEAD_ABOVE})
            && (ccw_init_i inside {BEAD_BELOW, BEAD_HERE, BEAD_ABOVE}))
  else $error("bk_turn_ctl: illegal initial bead position");

  a_bead_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cw_q inside {BEAD_BELOW, BEAD_HERE, BEAD_ABOVE})
    && (ccw_q inside {BEAD_BELOW, BEAD_HERE, BEAD_ABOVE}))
  else $error("bk_turn_ctl: illegal bead state");

  // Permissions follow the beads and masks, exports the permissions and connectivity
  a_perm_follows_beads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> perm_o == (bead_allowed & ~$past(
      mask_i
  )))
  else
    $error(
        "bk_turn_ctl: permissions %b disagree with beads cw %s ccw %s and mask %b",
        perm_o,
        cw_q.name(),
        ccw_q.name(),
        $past(
            mask_i
        )
    );

  a_exp_follows_perm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> exp_left_o[WEST] == (perm_o[TURN_EN] && $past(
      conn_i[NORTH]
  )) && exp_right_o[WEST] == (perm_o[TURN_ES] && $past(
      conn_i[SOUTH]
  )) && exp_right_o[NORTH] == (perm_o[TURN_SW] && $past(
      conn_i[WEST]
  )) && exp_left_o[SOUTH] == (perm_o[TURN_NW] && $past(
      conn_i[WEST]
  )) && exp_left_o[NORTH] && exp_right_o[SOUTH] && exp_left_o[EAST] && exp_right_o[EAST])
  else
    $error(
        "bk_turn_ctl: exported bits left %b right %b disagree with permissions %b, conn %b",
        exp_left_o,
        exp_right_o,
        perm_o,
        $past(
            conn_i
        )
    );

  // A masked turn is never permitted or exported
  a_mask_forbids :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> (perm_o & $past(
      mask_i
  )) == '0 && !(exp_right_o[WEST] && $past(
      mask_i[TURN_ES]
  )) && !(exp_right_o[NORTH] && $past(
      mask_i[TURN_SW]
  )) && !(exp_left_o[WEST] && $past(
      mask_i[TURN_EN]
  )) && !(exp_left_o[SOUTH] && $past(
      mask_i[TURN_NW]
  )))
  else
    $error(
        "bk_turn_ctl: masked turns %b permitted %b or exported, left %b right %b",
        $past(
            mask_i
        ),
        perm_o,
        exp_left_o,
        exp_right_o
    );

  // No restricted turn is exported toward a missing or disabled output
  a_exp_connected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> !(exp_right_o[WEST] && !$past(
      conn_i[SOUTH]
  )) && !(exp_left_o[WEST] && !$past(
      conn_i[NORTH]
  )) && !(exp_right_o[NORTH] && !$past(
      conn_i[WEST]
  )) && !(exp_left_o[SOUTH] && !$past(
      conn_i[WEST]
  )))
  else
    $error(
        "bk_turn_ctl: turn exported toward a closed port, left %b right %b conn %b",
        exp_left_o,
        exp_right_o,
        $past(
            conn_i
        )
    );

  // A right boundary needs ES above SW, or EN below NW, in one segment. One bead
  // of each kind per segment rules that out, so a node holds both turns of a
  // bead only at the bead.
  a_cw_pair_at_bead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (perm_o[TURN_ES] && perm_o[TURN_SW]) |-> (cw_q == BEAD_HERE))
  else $error("bk_turn_ctl: ES and SW both permitted away from the cw bead");

  a_ccw_pair_at_bead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (perm_o[TURN_EN] && perm_o[TURN_NW]) |-> (ccw_q == BEAD_HERE))
  else $error("bk_turn_ctl: EN and NW both permitted away from the ccw bead");

  a_cw_exports_at_bead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (exp_right_o[WEST] && exp_right_o[NORTH]) |-> (cw_q == BEAD_HERE))
  else $error("bk_turn_ctl: ES and SW both exported away from the cw bead");

  a_ccw_exports_at_bead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (exp_left_o[WEST] && exp_left_o[SOUTH]) |-> (ccw_q == BEAD_HERE))
  else $error("bk_turn_ctl: EN and NW both exported away from the ccw bead");

  // Each bead permits one of its turns before the masks
  a_cw_one_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bead_allowed[TURN_ES] || bead_allowed[TURN_SW])
  else $error("bk_turn_ctl: cw bead %s permits neither ES nor SW", cw_q.name());

  a_ccw_one_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bead_allowed[TURN_EN] || bead_allowed[TURN_NW])
  else $error("bk_turn_ctl: ccw bead %s permits neither EN nor NW", ccw_q.name());

  // Beads move only on init
  a_beads_static :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_i |=> $stable(
      cw_q
  ) && $stable(
      ccw_q
  ))
  else $error("bk_turn_ctl: bead moved without init");

endmodule
