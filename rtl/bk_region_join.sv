// Shadow join of west-edge regions

module bk_region_join
  import bk_pkg::*;
#(
  parameter int unsigned COLS = 12,
  parameter int unsigned ROWS = 8
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  coord_t                            coord_i,
  input  logic                              clear_i,
  input  logic                              join_i,
  input  logic                              cut_i,
  input  logic                              enabled_i,
  input  logic         [      NUM_DIRS-1:0] nbr_disabled_i,
  input  region_side_t [      NUM_DIRS-1:0] rside_i,
  input  region_rec_t  [REGION_RECORDS-1:0] rec_i,
  output region_side_t [      NUM_DIRS-1:0] rside_next_o,
  output logic                              disable_o,
  output logic                              change_o
);

  localparam logic [COORD_W-1:0] TOP_ROW = COORD_W'(ROWS - 1);

  // This node's place on the ring of an FB-4, from its records
  typedef struct packed {
    logic               valid;
    logic               other;
    logic [COORD_W-1:0] y_lo;
    logic [COORD_W-1:0] y_hi;
  } place_t;

  // The same on a side, where the region rows are not needed
  typedef struct packed {
    logic valid;
    logic other;
  } side_place_t;

  side_place_t north_side;
  side_place_t south_side;
  logic        east_side;
  place_t      ne_corner;
  place_t      se_corner;
  logic        on_ring;
  logic        north_open;
  logic        south_open;
  logic        west_open;
  logic        east_open;
  logic        ring_above;
  logic        ring_below;
  logic        row_found;
  logic        north_found;
  logic        south_found;
  logic        join_north;
  logic        both_found;
  logic        start_north;
  logic        start_south;
  logic        flood_from_south;
  logic        flood_from_north;

  logic        ring_above_d;
  logic        ring_above_q;
  logic        ring_below_d;
  logic        ring_below_q;
  logic        row_d;
  logic        row_q;
  logic        total_up_d;
  logic        total_up_q;
  logic        total_down_d;
  logic        total_down_q;
  logic        side_d;
  logic        side_q;
  logic        chosen_d;
  logic        chosen_q;
  logic        flood_up_d;
  logic        flood_up_q;
  logic        flood_down_d;
  logic        flood_down_q;

  // A place with the FB-4 record at one position, and whether the other slot
  // holds the record of another region
  function automatic place_t place_of(input region_rec_t [REGION_RECORDS-1:0] slots,
                                      input ring_pos_e pos);
    place_t place;
    place = '0;
    for (int slot = 0; slot < REGION_RECORDS; slot++) begin
      if (slots[slot].valid && slots[slot].rtype == FB_4 && slots[slot].pos == pos) begin
        place.valid = 1'b1;
        place.y_lo  = slots[slot].low.y;
        place.y_hi  = slots[slot].high.y;
        for (int other = 0; other < REGION_RECORDS; other++) begin
          if (other != slot && slots[other].valid) place.other = 1'b1;
        end
      end
    end
    return place;
  endfunction

  function automatic side_place_t side_place_of(input region_rec_t [REGION_RECORDS-1:0] slots,
                                                input ring_pos_e pos);
    side_place_t place;
    place = '0;
    for (int slot = 0; slot < REGION_RECORDS; slot++) begin
      if (slots[slot].valid && slots[slot].rtype == FB_4 && slots[slot].pos == pos) begin
        place.valid = 1'b1;
        for (int other = 0; other < REGION_RECORDS; other++) begin
          if (other != slot && slots[other].valid) place.other = 1'b1;
        end
      end
    end
    return place;
  endfunction

  // Find the node's places
  assign north_side = side_place_of(rec_i, RING_NORTH);
  assign south_side = side_place_of(rec_i, RING_SOUTH);
  assign east_side = side_place_of(rec_i, RING_EAST).valid;
  assign ne_corner = place_of(rec_i, RING_NE);
  assign se_corner = place_of(rec_i, RING_SE);
  assign on_ring = rec_i[0].valid || rec_i[1].valid;

  // Neighbors in the same segment or row, inside the mesh
  assign north_open = coord_i.y != TOP_ROW && !nbr_disabled_i[NORTH];
  assign south_open = coord_i.y != '0 && !nbr_disabled_i[SOUTH];
  assign west_open = coord_i.x != '0 && !nbr_disabled_i[WEST];
  assign east_open = 32'(coord_i.x) != COLS - 1 && !nbr_disabled_i[EAST];

  // Rings beyond this node along its column segment
  assign ring_above = north_open && rside_i[NORTH].join_ring;
  assign ring_below = south_open && rside_i[SOUTH].join_ring;

  // A run from a north or south side, or from a corner up or down column e,
  // finds a ring of another region anywhere along it
  assign row_found = west_open && rside_i[WEST].join_row;
  assign north_found = (north_side.valid && (ring_above || north_side.other || row_found))
                    || (ne_corner.valid && (ring_above || ne_corner.other || row_found));
  assign south_found = (south_side.valid && (ring_below || south_side.other || row_found))
                    || (se_corner.valid && (ring_below || se_corner.other || row_found));

  // Decide at the corners once both sides are known, toward the nearer mesh
  // edge and north on a tie
  always_comb begin
    join_north = 1'b0;
    both_found = 1'b0;
    if (ne_corner.valid) begin
      both_found = north_found && south_open && rside_i[SOUTH].join_total;
      join_north = (ROWS - 1) - 32'(ne_corner.y_hi) <= 32'(ne_corner.y_lo);
    end else if (se_corner.valid) begin
      both_found = south_found && north_open && rside_i[NORTH].join_total;
      join_north = (ROWS - 1) - 32'(se_corner.y_hi) <= 32'(se_corner.y_lo);
    end
  end

  // Take a flood from a neighbor that it has just disabled, so the segment
  // test is this node's own state: a node disabled before never passes one on
  assign flood_from_south = coord_i.y != '0 && rside_i[SOUTH].join_flood;
  assign flood_from_north = coord_i.y != TOP_ROW && rside_i[NORTH].join_flood;

  // Start the joined columns where the decision reaches a side node
  assign start_north      = north_side.valid && chosen_q;
  assign start_south      = south_side.valid && chosen_q;

  always_comb begin
    ring_above_d = ring_above_q;
    ring_below_d = ring_below_q;
    row_d        = row_q;
    total_up_d   = total_up_q;
    total_down_d = total_down_q;
    side_d       = side_q;
    chosen_d     = chosen_q;
    flood_up_d   = flood_up_q;
    flood_down_d = flood_down_q;
    if (clear_i) begin
      ring_above_d = 1'b0;
      ring_below_d = 1'b0;
      row_d        = 1'b0;
      total_up_d   = 1'b0;
      total_down_d = 1'b0;
      side_d       = 1'b0;
      chosen_d     = 1'b0;
      flood_up_d   = 1'b0;
      flood_down_d = 1'b0;
    end else if (join_i && enabled_i) begin
      // Gather the rings along each column segment, toward both ends
      ring_above_d = on_ring || ring_above;
      ring_below_d = on_ring || ring_below;

      // Gather along the side rows toward the corners, and carry each corner's
      // finding along the east column to the other corner
      row_d = (north_side.valid && north_found) || (south_side.valid && south_found);
      total_up_d   = (se_corner.valid && south_found)
                  || (east_side && south_open && rside_i[SOUTH].join_total);
      total_down_d = (ne_corner.valid && north_found)
                  || (east_side && north_open && rside_i[NORTH].join_total);

      // Send the decision back along the chosen side row
      side_d       = (ne_corner.valid && both_found && join_north)
                  || (se_corner.valid && both_found && !join_north)
                  || ((north_side.valid || south_side.valid) && east_open
                      && rside_i[EAST].join_side);
      chosen_d = (north_side.valid || south_side.valid) && east_open && rside_i[EAST].join_side;
    end else if (cut_i) begin
      // Disable the chosen columns from the side row to the end of the segment
      flood_up_d   = flood_up_q || (enabled_i && (start_north || flood_from_south));
      flood_down_d = flood_down_q || (enabled_i && (start_south || flood_from_north));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_above_q <= 1'b0;
      ring_below_q <= 1'b0;
      row_q        <= 1'b0;
      total_up_q   <= 1'b0;
      total_down_q <= 1'b0;
      side_q       <= 1'b0;
      chosen_q     <= 1'b0;
      flood_up_q   <= 1'b0;
      flood_down_q <= 1'b0;
    end else begin
      ring_above_q <= ring_above_d;
      ring_below_q <= ring_below_d;
      row_q        <= row_d;
      total_up_q   <= total_up_d;
      total_down_q <= total_down_d;
      side_q       <= side_d;
      chosen_q     <= chosen_d;
      flood_up_q   <= flood_up_d;
      flood_down_q <= flood_down_d;
    end
  end

  // A node joins when the flood starts at it or reaches it
  assign disable_o = enabled_i && ((flood_up_d && !flood_up_q) || (flood_down_d && !flood_down_q));

  assign change_o = (ring_above_d != ring_above_q) || (ring_below_d != ring_below_q)
                 || (row_d != row_q) || (total_up_d != total_up_q)
                 || (total_down_d != total_down_q) || (side_d != side_q)
                 || (chosen_d != chosen_q) || (flood_up_d != flood_up_q)
                 || (flood_down_d != flood_down_q);

  // Drive the next exchange: rings and totals along the column, the row chain
  // east, the decision west, the floods away from the region
  always_comb begin
    rside_next_o                   = '0;
    rside_next_o[SOUTH].join_ring  = ring_above_d;
    rside_next_o[NORTH].join_ring  = ring_below_d;
    rside_next_o[EAST].join_row    = row_d;
    rside_next_o[NORTH].join_total = total_up_d;
    rside_next_o[SOUTH].join_total = total_down_d;
    rside_next_o[WEST].join_side   = side_d;
    rside_next_o[NORTH].join_flood = flood_up_d;
    rside_next_o[SOUTH].join_flood = flood_down_d;
  end

  // A node is on at most one side row and at most one corner of an FB-4
  a_one_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {north_side.valid, south_side.valid, east_side, ne_corner.valid, se_corner.valid}
  ))
  else
    $error("bk_region_join: node (%0d,%0d) holds two places of FB-4 rings", coord_i.x, coord_i.y);

  // Floods run only in the cut phase, and never both ways at one node
  a_flood_in_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cut_i && !clear_i |=> $stable(
      flood_up_q
  ) && $stable(
      flood_down_q
  ))
  else $error("bk_region_join: node (%0d,%0d) flooded outside PHASE_CUT", coord_i.x, coord_i.y);

  a_flood_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(flood_up_q && flood_down_q))
  else $error("bk_region_join: node (%0d,%0d) joined both ways", coord_i.x, coord_i.y);

endmodule
