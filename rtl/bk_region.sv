// Node status, connectivity and regions

module bk_region
  import bk_pkg::*;
#(
  parameter int unsigned COLS = 12,
  parameter int unsigned ROWS = 8
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  coord_t                           coord_i,
  input  logic                             harvest_i,
  input  logic                             retire_req_i,
  input  logic        [NUM_DIRS-1:0]       nbr_alive_i,
  output logic                             alive_o,
  output node_status_t                     status_o,
  output logic        [NUM_DIRS-1:0]       conn_o,
  output region_rec_t [REGION_RECORDS-1:0] rec_o,
  output logic                             bead_init_o,
  output bead_pos_e                        cw_init_o,
  output bead_pos_e                        ccw_init_o,
  output logic                             ready_o
);

  // Every router samples its fault at the first edge after reset and the
  // neighbors' alive registers arrive with it. conn_q takes them at the second
  // edge, so the bead pulse leaves its register at the third, one cycle after
  // the connectivity is final.
  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic                sampled_d;
  logic                sampled_q;
  logic                harvested_d;
  logic                harvested_q;
  logic                retired_d;
  logic                retired_q;
  logic                alive_d;
  logic                alive_q;
  logic [NUM_DIRS-1:0] inside_mesh;
  logic [NUM_DIRS-1:0] conn_d;
  logic [NUM_DIRS-1:0] conn_q;
  logic [SETTLE_W-1:0] settle_d;
  logic [SETTLE_W-1:0] settle_q;
  logic                bead_init_d;
  logic                bead_init_q;
  logic                ready_d;
  logic                ready_q;
  logic                segment_bottom;
  logic                segment_top;

  // Sample the boot fault set once
  always_comb begin
    sampled_d   = sampled_q;
    harvested_d = harvested_q;
    retired_d   = retired_q;
    if (!sampled_q) begin
      sampled_d   = 1'b1;
      harvested_d = harvest_i;
      retired_d   = retire_req_i;
    end
  end

  assign alive_d = sampled_d && !harvested_d && !retired_d;

  // Find neighbors inside the mesh
  assign inside_mesh[NORTH] = 32'(coord_i.y) < ROWS - 1;
  assign inside_mesh[EAST]  = 32'(coord_i.x) < COLS - 1;
  assign inside_mesh[SOUTH] = coord_i.y != '0;
  assign inside_mesh[WEST]  = coord_i.x != '0;

  assign conn_d = inside_mesh & nbr_alive_i;

  // Count to the bead pulse
  assign settle_d    = (settle_q == SETTLE_W'(SETTLE_CYCLES)) ? settle_q : settle_q + 1'b1;
  assign bead_init_d = settle_q == SETTLE_W'(SETTLE_CYCLES - 1);
  assign ready_d     = ready_q || bead_init_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q   <= 1'b0;
      harvested_q <= 1'b0;
      retired_q   <= 1'b0;
      alive_q     <= 1'b0;
      conn_q      <= '0;
      settle_q    <= '0;
      bead_init_q <= 1'b0;
      ready_q     <= 1'b0;
    end else begin
      sampled_q   <= sampled_d;
      harvested_q <= harvested_d;
      retired_q   <= retired_d;
      alive_q     <= alive_d;
      conn_q      <= conn_d;
      settle_q    <= settle_d;
      bead_init_q <= bead_init_d;
      ready_q     <= ready_d;
    end
  end

  // Status and sideband
  assign status_o = '{
    enabled: sampled_q && !harvested_q && !retired_q,
    harvested: harvested_q,
    retired: retired_q,
    sacrificed: 1'b0
  };
  assign alive_o  = alive_q;
  assign conn_o   = conn_q;
  assign rec_o    = '0;

  // Place the beads at the segment ends
  assign segment_bottom = !conn_q[SOUTH];
  assign segment_top    = !conn_q[NORTH];
  assign cw_init_o      = segment_bottom ? BEAD_HERE : BEAD_BELOW;
  assign ccw_init_o     = segment_top ? BEAD_HERE : BEAD_ABOVE;
  assign bead_init_o    = bead_init_q;
  assign ready_o        = ready_q;

  // Status consistency
  a_enabled_not_faulty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    status_o.enabled |-> !status_o.harvested && !status_o.retired && !status_o.sacrificed)
  else $error("bk_region: enabled node also marked harvested %b retired %b sacrificed %b",
               status_o.harvested, status_o.retired, status_o.sacrificed);

  a_alive_sampled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alive_o |-> sampled_q)
  else $error("bk_region: alive before the fault set was sampled");

  a_alive_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alive_o == status_o.enabled)
  else $error("bk_region: alive %b disagrees with enabled %b", alive_o, status_o.enabled);

  a_fault_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sampled_q |=> $stable(harvested_q) && $stable(retired_q))
  else $error("bk_region: sampled fault set changed before reset");

  // One bead pulse per reset
  a_bead_init_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bead_init_o |-> $rose(ready_o))
  else $error("bk_region: bead init pulse after ready");

  a_ready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |=> ready_o)
  else $error("bk_region: ready fell before reset");

  // Connectivity settled before the beads are placed
  a_conn_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ready_o |-> $stable(conn_o) && $stable(nbr_alive_i))
  else $error("bk_region: connectivity changed after bead init, conn %b alive %b",
               conn_o, nbr_alive_i);

  a_conn_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (conn_o & ~inside_mesh) == '0)
  else $error("bk_region: connected to a port outside the mesh, conn %b", conn_o);

endmodule
