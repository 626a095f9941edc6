// Five-port mesh router

module bk_router
  import bk_pkg::*;
#(
  parameter int unsigned COLS              = 12,
  parameter int unsigned ROWS              = 8,
  parameter int unsigned FLIT_W            = 256,
  parameter int unsigned FIFO_DEPTH        = 4,
  parameter int unsigned MAX_LEN           = DEFAULT_MAX_LEN,
  parameter bit          BEAD_MIGRATION    = 1'b1,
  parameter int unsigned BEAD_REQUEST_HOLD = DEFAULT_BEAD_REQUEST_HOLD,
  parameter int unsigned BEAD_REST         = DEFAULT_BEAD_REST,
  parameter int unsigned BEAD_FENCE_LIMIT  = DEFAULT_BEAD_FENCE_LIMIT,
  parameter bit          RUNTIME_RETIRE    = 1'b1
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  coord_t                                  coord_i,
  input  link_ctl_t    [NUM_DIRS-1:0]             link_in_ctl_i,
  input  logic         [NUM_DIRS-1:0][FLIT_W-1:0] link_in_data_i,
  output logic         [NUM_DIRS-1:0]             credit_out_o,
  output link_ctl_t    [NUM_DIRS-1:0]             link_out_ctl_o,
  output logic         [NUM_DIRS-1:0][FLIT_W-1:0] link_out_data_o,
  input  logic         [NUM_DIRS-1:0]             credit_in_i,
  input  side_t        [NUM_DIRS-1:0]             side_i,
  output side_t        [NUM_DIRS-1:0]             side_o,
  input  tree_down_t                              tree_down_i,
  output tree_down_t                              tree_down_o,
  input  tree_up_t                                tree_up_east_i,
  input  tree_up_t                                tree_up_north_i,
  output tree_up_t                                tree_up_o,
  input  logic                                    inj_tvalid_i,
  output logic                                    inj_tready_o,
  input  logic         [  FLIT_W-1:0]             inj_tdata_i,
  input  logic                                    inj_tlast_i,
  output logic                                    ej_tvalid_o,
  input  logic                                    ej_tready_i,
  output logic         [  FLIT_W-1:0]             ej_tdata_o,
  output logic                                    ej_tlast_o,
  output logic                                    err_valid_o,
  input  logic                                    err_ready_i,
  output err_resp_t                               err_data_o,
  input  logic                                    harvest_i,
  input  logic                                    retire_req_i,
  output logic                                    retire_ack_o,
  output tile_status_t                            tile_status_o
);

  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);

  // Node state
  logic                                             alive;
  node_status_t                                     status;
  logic         [      NUM_DIRS-1:0]                conn;
  region_rec_t  [REGION_RECORDS-1:0]                records;
  logic                                             bead_init;
  bead_pos_e                                        cw_init;
  bead_pos_e                                        ccw_init;
  logic                                             region_ready;
  logic         [      NUM_DIRS-1:0]                nbr_alive;
  logic         [      NUM_DIRS-1:0]                nbr_left;
  logic         [      NUM_DIRS-1:0]                nbr_right;
  logic         [     NUM_TURNS-1:0]                perm;
  logic         [     NUM_TURNS-1:0]                mask;
  logic         [      NUM_DIRS-1:0]                exp_left;
  logic         [      NUM_DIRS-1:0]                exp_right;
  region_side_t [      NUM_DIRS-1:0]                rside_in;
  region_side_t [      NUM_DIRS-1:0]                rside_out;
  epoch_phase_e                                     phase;
  logic                                             poll;
  logic                                             quiet;
  bead_limit_t                                      bead_limit;
  bead_side_t   [      NUM_DIRS-1:0]                bead_in;
  bead_side_t   [      NUM_DIRS-1:0]                bead_out;
  bead_pos_e                                        bead_cw;
  bead_pos_e                                        bead_ccw;
  logic                                             bead_move;
  logic                                             retire;
  router_view_t                                     view;
  logic         [     NUM_PORTS-1:0]                out_locked;

  // Data path
  link_ctl_t    [     NUM_PORTS-1:0]                wr_ctl;
  logic         [     NUM_PORTS-1:0][   FLIT_W-1:0] wr_data;
  logic         [     NUM_PORTS-1:0]                in_enable;
  logic         [     NUM_PORTS-1:0]                in_credit;
  route_t       [     NUM_PORTS-1:0]                wr_route;
  link_ctl_t    [     NUM_PORTS-1:0]                head_ctl;
  logic         [     NUM_PORTS-1:0][   FLIT_W-1:0] head_data;
  logic         [     NUM_PORTS-1:0]                ra_valid;
  logic         [     NUM_PORTS-1:0]                ra_next;
  route_t       [     NUM_PORTS-1:0]                ra_route;
  logic         [     NUM_PORTS-1:0][NUM_TURNS-1:0] turn_cand;
  logic         [     NUM_PORTS-1:0][NUM_TURNS-1:0] here_demand;
  logic         [     NUM_PORTS-1:0][NUM_TURNS-1:0] next_demand;
  logic         [     NUM_PORTS-1:0][NUM_TURNS-1:0] front_turn;
  logic         [     NUM_PORTS-1:0]                in_empty;
  logic         [     NUM_PORTS-1:0][NUM_PORTS-1:0] req;
  logic         [     NUM_PORTS-1:0]                grant;
  logic         [     NUM_PORTS-1:0]                in_locked;
  logic         [     NUM_PORTS-1:0][NUM_PORTS-1:0] lock;
  logic         [     NUM_PORTS-1:0]                pop;
  logic         [     NUM_PORTS-1:0]                tail_pop;
  logic         [     NUM_PORTS-1:0][ CREDIT_W-1:0] credit_cnt;
  logic         [     NUM_PORTS-1:0]                st;
  logic                                             xbar_idle;
  logic         [     NUM_PORTS-1:0]                lfsr;
  link_ctl_t                                        loc_ctl;
  logic         [        FLIT_W-1:0]                loc_data;

  // Unpack the sideband
  for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_side
    assign nbr_alive[dir] = side_i[dir].alive;
    assign nbr_left[dir] = side_i[dir].perm_left;
    assign nbr_right[dir] = side_i[dir].perm_right;
    assign rside_in[dir] = side_i[dir].region;
    assign bead_in[dir] = side_i[dir].bead;
    assign side_o[dir] = '{
            alive: alive,
            perm_left: exp_left[dir],
            perm_right: exp_right[dir],
            bead: bead_out[dir],
            region: rside_out[dir]
        };
  end

  bk_region #(
    .COLS(COLS),
    .ROWS(ROWS)
  ) u_region (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .coord_i     (coord_i),
    .harvest_i   (harvest_i),
    .retire_req_i(retire_req_i),
    .retire_i    (retire),
    .nbr_alive_i (nbr_alive),
    .rside_i     (rside_in),
    .rside_o     (rside_out),
    .phase_i     (phase),
    .poll_i      (poll),
    .quiet_o     (quiet),
    .alive_o     (alive),
    .status_o    (status),
    .conn_o      (conn),
    .mask_o      (mask),
    .rec_o       (records),
    .bead_init_o (bead_init),
    .cw_init_o   (cw_init),
    .ccw_init_o  (ccw_init),
    .ready_o     (region_ready),
    .limit_o     (bead_limit)
  );

  // A disabled node takes no part in its neighbors' column segments
  logic [NUM_DIRS-1:0] bead_conn;
  assign bead_conn = alive ? conn : '0;

  bk_turn_ctl #(
    .BEAD_MIGRATION   (BEAD_MIGRATION),
    .BEAD_REQUEST_HOLD(BEAD_REQUEST_HOLD),
    .BEAD_REST        (BEAD_REST),
    .BEAD_FENCE_LIMIT (BEAD_FENCE_LIMIT)
  ) u_turn_ctl (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_i       (bead_init),
    .cw_init_i    (cw_init),
    .ccw_init_i   (ccw_init),
    .mask_i       (mask),
    .conn_i       (bead_conn),
    .perm_o       (perm),
    .exp_left_o   (exp_left),
    .exp_right_o  (exp_right),
    .limit_i      (bead_limit),
    .turn_cand_i  (turn_cand),
    .here_demand_i(here_demand),
    .next_demand_i(next_demand),
    .front_turn_i (front_turn),
    .lock_i       (lock),
    .bead_side_i  (bead_in),
    .bead_side_o  (bead_out),
    .cw_o         (bead_cw),
    .ccw_o        (bead_ccw),
    .move_o       (bead_move)
  );

  bk_lfsr u_lfsr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .coord_i(coord_i),
    .tie_o  (lfsr)
  );

  // Input sources: mesh links, then the ingress
  for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_link_in
    assign wr_ctl[dir]       = link_in_ctl_i[dir];
    assign wr_data[dir]      = link_in_data_i[dir];
    assign in_enable[dir]    = alive && conn[dir];
    assign credit_out_o[dir] = in_credit[dir];
  end
  assign wr_ctl[PORT_LOCAL]    = loc_ctl;
  assign wr_data[PORT_LOCAL]   = loc_data;
  assign in_enable[PORT_LOCAL] = alive;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_input
    coord_t wr_dst;

    // The destination is the lowest field of head_t
    assign wr_dst = coord_t'(wr_data[port][$bits(coord_t)-1:0]);

    bk_route #(
      .IN_PORT (port_e'(port)),
      .CREDIT_W(CREDIT_W)
    ) u_route (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .coord_i      (coord_i),
      .conn_i       (conn),
      .mask_i       (mask),
      .rec_i        (records),
      .wr_dst_i     (wr_dst),
      .wr_route_o   (wr_route[port]),
      .ra_valid_i   (ra_valid[port]),
      .ra_route_i   (ra_route[port]),
      .perm_i       (perm),
      .nbr_left_i   (nbr_left),
      .nbr_right_i  (nbr_right),
      .credit_cnt_i (credit_cnt),
      .tie_i        (lfsr[port]),
      .grant_i      (grant[port]),
      .out_locked_i (out_locked),
      .req_o        (req[port]),
      .here_demand_o(here_demand[port]),
      .next_demand_o(next_demand[port])
    );

    bk_in_port #(
      .FLIT_W    (FLIT_W),
      .FIFO_DEPTH(FIFO_DEPTH),
      .IN_PORT   (port_e'(port))
    ) u_in_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (in_enable[port]),
      .wr_ctl_i    (wr_ctl[port]),
      .wr_data_i   (wr_data[port]),
      .wr_route_i  (wr_route[port]),
      .credit_o    (in_credit[port]),
      .locked_i    (in_locked[port]),
      .pop_i       (pop[port]),
      .head_ctl_o  (head_ctl[port]),
      .head_data_o (head_data[port]),
      .ra_valid_o  (ra_valid[port]),
      .ra_next_o   (ra_next[port]),
      .ra_route_o  (ra_route[port]),
      .turn_cand_o (turn_cand[port]),
      .front_turn_o(front_turn[port]),
      .empty_o     (in_empty[port])
    );
  end

  bk_alloc u_alloc (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req),
    .req_next_i (ra_next),
    .tail_pop_i (tail_pop),
    .grant_o    (grant),
    .in_locked_o(in_locked),
    .lock_o     (lock)
  );

  bk_xbar_out #(
    .FLIT_W    (FLIT_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .CREDIT_W  (CREDIT_W)
  ) u_xbar_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lock_i      (lock),
    .in_ctl_i    (head_ctl),
    .in_data_i   (head_data),
    .pop_o       (pop),
    .tail_pop_o  (tail_pop),
    .conn_i      (conn),
    .credit_i    (credit_in_i),
    .credit_cnt_o(credit_cnt),
    .link_ctl_o  (link_out_ctl_o),
    .link_data_o (link_out_data_o),
    .ej_tvalid_o (ej_tvalid_o),
    .ej_tready_i (ej_tready_i),
    .ej_tdata_o  (ej_tdata_o),
    .ej_tlast_o  (ej_tlast_o),
    .st_o        (st),
    .idle_o      (xbar_idle)
  );

  bk_epoch #(
    .COLS          (COLS),
    .ROWS          (ROWS),
    .FLIT_W        (FLIT_W),
    .FIFO_DEPTH    (FIFO_DEPTH),
    .MAX_LEN       (MAX_LEN),
    .RUNTIME_RETIRE(RUNTIME_RETIRE)
  ) u_epoch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .coord_i        (coord_i),
    .tree_down_i    (tree_down_i),
    .tree_down_o    (tree_down_o),
    .tree_up_east_i (tree_up_east_i),
    .tree_up_north_i(tree_up_north_i),
    .tree_up_o      (tree_up_o),
    .inj_tvalid_i   (inj_tvalid_i),
    .inj_tready_o   (inj_tready_o),
    .inj_tdata_i    (inj_tdata_i),
    .inj_tlast_i    (inj_tlast_i),
    .err_valid_o    (err_valid_o),
    .err_ready_i    (err_ready_i),
    .err_data_o     (err_data_o),
    .loc_ctl_o      (loc_ctl),
    .loc_data_o     (loc_data),
    .loc_credit_i   (in_credit[PORT_LOCAL]),
    .status_i       (status),
    .region_ready_i (region_ready),
    .phase_o        (phase),
    .poll_o         (poll),
    .quiet_i        (quiet),
    .idle_i         (xbar_idle && (&in_empty)),
    .retire_req_i   (retire_req_i),
    .retire_ack_o   (retire_ack_o),
    .retire_o       (retire),
    .tile_status_o  (tile_status_o),
    .view_i         (view)
  );

  // Outputs held by a worm
  always_comb begin
    out_locked = '0;
    for (int unsigned in = 0; in < NUM_PORTS; in++) begin
      out_locked |= lock[in];
    end
  end

  // Collect the state shown in the router window. A disabled neighbor still drives its
  // LBDR bits, which routing ignores because its port is closed, so the view masks them.
  assign view = '{
          status: status,
          conn: conn,
          mask: mask,
          cw: bead_cw,
          ccw: bead_ccw,
          limit: bead_limit,
          perm: perm,
          lbdr_left: nbr_left & conn,
          lbdr_right: nbr_right & conn,
          rec: records,
          flit: st,
          eject: ej_tvalid_o && ej_tready_i && ej_tlast_o,
          bead_move: bead_move
      };

endmodule
