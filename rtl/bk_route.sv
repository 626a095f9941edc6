// Route computation

module bk_route
  import bk_pkg::*;
#(
  parameter port_e       IN_PORT  = PORT_NORTH,
  parameter int unsigned CREDIT_W = 3
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  coord_t                              coord_i,
  input  logic        [NUM_DIRS-1:0]          conn_i,
  input  region_rec_t [REGION_RECORDS-1:0]    rec_i,
  input  coord_t                              wr_dst_i,
  output route_t                              wr_route_o,
  input  logic                                ra_valid_i,
  input  route_t                              ra_route_i,
  input  logic        [NUM_TURNS-1:0]         perm_i,
  input  logic        [NUM_DIRS-1:0]          nbr_left_i,
  input  logic        [NUM_DIRS-1:0]          nbr_right_i,
  input  logic        [NUM_PORTS-1:0][CREDIT_W-1:0] credit_cnt_i,
  input  logic                                tie_i,
  input  logic                                grant_i,
  output logic        [NUM_PORTS-1:0]         req_o
);

  // The local input has no direction of its own to exclude
  localparam logic [NUM_PORTS-1:0] BACK_PORT = (IN_PORT == PORT_LOCAL) ? '0 : port_bit(IN_PORT);

  coord_t                                     dst;
  logic                                       dst_here;
  logic                                       dst_north;
  logic                                       dst_east;
  logic                                       dst_south;
  logic                                       dst_west;
  logic   [     NUM_PORTS-1:0]                conn;
  logic   [     NUM_PORTS-1:0]                productive;
  logic   [     NUM_PORTS-1:0]                cand;
  logic   [     NUM_PORTS-1:0]                turn_ok;
  logic   [     NUM_PORTS-1:0]                nbr_ok;
  logic   [     NUM_PORTS-1:0]                legal;
  logic   [     NUM_PORTS-1:0][NUM_PORTS-1:0] beats;
  logic   [     NUM_PORTS-1:0]                pick;
  logic                                       keep;
  logic   [     NUM_PORTS-1:0]                choice_d;
  logic   [     NUM_PORTS-1:0]                choice_q;

  // Locate the destination
  assign dst       = wr_dst_i;
  assign dst_here  = (dst == coord_i);
  assign dst_north = (dst.y > coord_i.y);
  assign dst_east  = (dst.x > coord_i.x);
  assign dst_south = (dst.y < coord_i.y);
  assign dst_west  = (dst.x < coord_i.x);

  // Keep productive, connected directions other than the arrival side
  always_comb begin
    productive             = '0;
    productive[PORT_NORTH] = dst_north;
    productive[PORT_EAST]  = dst_east;
    productive[PORT_SOUTH] = dst_south;
    productive[PORT_WEST]  = dst_west;
  end

  assign conn = NUM_PORTS'(conn_i);

  always_comb begin
    cand             = productive & conn & ~BACK_PORT;
    cand[PORT_LOCAL] = dst_here;
  end

  // Name the neighbor bit each diagonal candidate depends on
  always_comb begin
    wr_route_o                              = '0;
    wr_route_o.cand                         = cand;
    wr_route_o.need_left[EAST]   = cand[PORT_EAST] && dst_north;
    wr_route_o.need_right[EAST]  = cand[PORT_EAST] && dst_south;
    wr_route_o.need_left[NORTH]  = cand[PORT_NORTH] && dst_west;
    wr_route_o.need_right[SOUTH] = cand[PORT_SOUTH] && dst_west;
  end

  // Look up the own-node turn of each output
  always_comb begin
    turn_ok = '1;
    if (IN_PORT == PORT_WEST) begin
      turn_ok[PORT_SOUTH] = perm_i[TURN_ES];
      turn_ok[PORT_NORTH] = perm_i[TURN_EN];
    end else if (IN_PORT == PORT_NORTH) begin
      turn_ok[PORT_WEST] = perm_i[TURN_SW];
    end else if (IN_PORT == PORT_SOUTH) begin
      turn_ok[PORT_WEST] = perm_i[TURN_NW];
    end
  end

  // Check the neighbor bits each candidate needs
  always_comb begin
    nbr_ok = '1;
    for (int unsigned dir = 0; dir < NUM_DIRS; dir++) begin
      nbr_ok[dir] = (!ra_route_i.need_left[dir] || nbr_left_i[dir])
                 && (!ra_route_i.need_right[dir] || nbr_right_i[dir]);
    end
  end

  assign legal = ra_route_i.cand & (ra_route_i.forced | turn_ok) & nbr_ok;

  // Rank every pair of outputs in parallel to keep RA shallow
  always_comb begin
    beats = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned other = 0; other < NUM_PORTS; other++) begin
        if (port < other) begin
          beats[port][other] = (credit_cnt_i[port] > credit_cnt_i[other])
                            || ((credit_cnt_i[port] == credit_cnt_i[other]) && tie_i);
        end else if (port > other) begin
          beats[port][other] = (credit_cnt_i[port] > credit_cnt_i[other])
                            || ((credit_cnt_i[port] == credit_cnt_i[other]) && !tie_i);
        end
      end
    end
  end

  // Pick the legal output that beats every other legal output
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      pick[port] = legal[port];
      for (int unsigned other = 0; other < NUM_PORTS; other++) begin
        if (other != port) begin
          pick[port] = pick[port] && (!legal[other] || beats[port][other]);
        end
      end
    end
  end

  // Hold the choice until grant, and drop it once it turns illegal
  assign keep     = ra_valid_i && |(choice_q & legal);
  assign req_o    = keep ? choice_q : (ra_valid_i ? pick : '0);
  assign choice_d = grant_i ? '0 : req_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_q <= '0;
    end else begin
      choice_q <= choice_d;
    end
  end

  // Request shape
  a_req_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_o))
  else $error("bk_route: request %b is not one-hot", req_o);

  a_req_in_cand :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_o & ~ra_route_i.cand) == '0)
  else $error("bk_route: request %b outside candidates %b", req_o, ra_route_i.cand);

  a_req_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_o & ~legal) == '0)
  else $error("bk_route: request %b outside legal set %b", req_o, legal);

  a_req_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ra_valid_i |-> (req_o == '0))
  else $error("bk_route: request %b without an offered head", req_o);

  // Every offered head must have somewhere to go
  a_legal_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ra_valid_i |-> (legal != '0))
  else
    $error(
        "bk_route: empty legal set (candidates %b, perm %b, left %b, right %b)",
        ra_route_i.cand,
        perm_i,
        nbr_left_i,
        nbr_right_i
    );

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> (req_o != '0))
  else $error("bk_route: grant without a request");

endmodule
