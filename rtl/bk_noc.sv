// Bukavu-NoC mesh top

module bk_noc
  import bk_pkg::*;
#(
  parameter  int unsigned COLS              = 12,
  parameter  int unsigned ROWS              = 8,
  parameter  int unsigned FLIT_W            = 256,
  parameter  int unsigned FIFO_DEPTH        = 4,
  parameter  int unsigned MAX_LEN           = DEFAULT_MAX_LEN,
  parameter  bit          BEAD_MIGRATION    = 1'b1,
  parameter  int unsigned BEAD_REQUEST_HOLD = DEFAULT_BEAD_REQUEST_HOLD,
  parameter  int unsigned BEAD_REST         = DEFAULT_BEAD_REST,
  parameter  int unsigned BEAD_FENCE_LIMIT  = DEFAULT_BEAD_FENCE_LIMIT,
  parameter  bit          RUNTIME_RETIRE    = 1'b1,
  localparam int unsigned TILES             = COLS * ROWS
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic         [       TILES-1:0]             inj_tvalid_i,
  output logic         [       TILES-1:0]             inj_tready_o,
  input  logic         [       TILES-1:0][FLIT_W-1:0] inj_tdata_i,
  input  logic         [       TILES-1:0]             inj_tlast_i,
  output logic         [       TILES-1:0]             ej_tvalid_o,
  input  logic         [       TILES-1:0]             ej_tready_i,
  output logic         [       TILES-1:0][FLIT_W-1:0] ej_tdata_o,
  output logic         [       TILES-1:0]             ej_tlast_o,
  output logic         [       TILES-1:0]             err_valid_o,
  input  logic         [       TILES-1:0]             err_ready_i,
  output err_resp_t    [       TILES-1:0]             err_data_o,
  input  logic         [       TILES-1:0]             harvest_i,
  input  logic         [       TILES-1:0]             retire_req_i,
  output logic         [       TILES-1:0]             retire_ack_o,
  output tile_status_t [       TILES-1:0]             tile_status_o,
  input  logic         [  APB_ADDR_W-1:0]             paddr_i,
  input  logic                                        psel_i,
  input  logic                                        penable_i,
  input  logic                                        pwrite_i,
  input  logic         [  APB_DATA_W-1:0]             pwdata_i,
  input  logic         [APB_DATA_W/8-1:0]             pstrb_i,
  input  logic         [             2:0]             pprot_i,
  output logic         [  APB_DATA_W-1:0]             prdata_o,
  output logic                                        pready_o,
  output logic                                        pslverr_o
);

  // Parameter range
  if (COLS < 2 || COLS > MAX_COLS || ROWS < 2 || ROWS > MAX_ROWS) begin : g_bad_size
    $error("bk_noc: COLS and ROWS must lie in 2 to 16");
  end
  if (FLIT_W < 64 || FLIT_W > 512) begin : g_bad_width
    $error("bk_noc: FLIT_W must lie in 64 to 512");
  end
  if (FIFO_DEPTH < 2 || FIFO_DEPTH > 16) begin : g_bad_depth
    $error("bk_noc: FIFO_DEPTH must lie in 2 to 16");
  end
  if (MAX_LEN < 16 || MAX_LEN > 31) begin : g_bad_len
    $error("bk_noc: MAX_LEN must lie in 16 to 31");
  end

  logic                                             rst_n;

  link_ctl_t  [TILES-1:0][NUM_DIRS-1:0]             link_in_ctl;
  logic       [TILES-1:0][NUM_DIRS-1:0][FLIT_W-1:0] link_in_data;
  logic       [TILES-1:0][NUM_DIRS-1:0]             credit_in;
  side_t      [TILES-1:0][NUM_DIRS-1:0]             side_in;
  link_ctl_t  [TILES-1:0][NUM_DIRS-1:0]             link_out_ctl;
  logic       [TILES-1:0][NUM_DIRS-1:0][FLIT_W-1:0] link_out_data;
  logic       [TILES-1:0][NUM_DIRS-1:0]             credit_out;
  side_t      [TILES-1:0][NUM_DIRS-1:0]             side_out;
  tree_down_t [TILES-1:0]                           tree_down_in;
  tree_down_t [TILES-1:0]                           tree_down_out;
  tree_up_t   [TILES-1:0]                           tree_up_east;
  tree_up_t   [TILES-1:0]                           tree_up_north;
  tree_up_t   [TILES-1:0]                           tree_up_out;
  tree_down_t                                       root_down;

  bk_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  bk_epoch_root #(
    .COLS          (COLS),
    .ROWS          (ROWS),
    .FLIT_W        (FLIT_W),
    .FIFO_DEPTH    (FIFO_DEPTH),
    .MAX_LEN       (MAX_LEN),
    .BEAD_MIGRATION(BEAD_MIGRATION),
    .RUNTIME_RETIRE(RUNTIME_RETIRE)
  ) u_root (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .paddr_i    (paddr_i),
    .psel_i     (psel_i),
    .penable_i  (penable_i),
    .pwrite_i   (pwrite_i),
    .pwdata_i   (pwdata_i),
    .pstrb_i    (pstrb_i),
    .pprot_i    (pprot_i),
    .prdata_o   (prdata_o),
    .pready_o   (pready_o),
    .pslverr_o  (pslverr_o),
    .tree_down_o(root_down),
    .tree_up_i  (tree_up_out[0])
  );

  for (genvar y = 0; y < ROWS; y++) begin : g_row
    for (genvar x = 0; x < COLS; x++) begin : g_col
      localparam int unsigned T = y * COLS + x;

      // North neighbor
      if (y < ROWS - 1) begin : g_north
        assign link_in_ctl[T][NORTH]  = link_out_ctl[T+COLS][SOUTH];
        assign link_in_data[T][NORTH] = link_out_data[T+COLS][SOUTH];
        assign credit_in[T][NORTH]    = credit_out[T+COLS][SOUTH];
        assign side_in[T][NORTH]      = side_out[T+COLS][SOUTH];
      end else begin : g_north_edge
        assign link_in_ctl[T][NORTH]  = '0;
        assign link_in_data[T][NORTH] = '0;
        assign credit_in[T][NORTH]    = 1'b0;
        assign side_in[T][NORTH]      = '0;
      end

      // East neighbor
      if (x < COLS - 1) begin : g_east
        assign link_in_ctl[T][EAST]  = link_out_ctl[T+1][WEST];
        assign link_in_data[T][EAST] = link_out_data[T+1][WEST];
        assign credit_in[T][EAST]    = credit_out[T+1][WEST];
        assign side_in[T][EAST]      = side_out[T+1][WEST];
      end else begin : g_east_edge
        assign link_in_ctl[T][EAST]  = '0;
        assign link_in_data[T][EAST] = '0;
        assign credit_in[T][EAST]    = 1'b0;
        assign side_in[T][EAST]      = '0;
      end

      // South neighbor
      if (y > 0) begin : g_south
        assign link_in_ctl[T][SOUTH]  = link_out_ctl[T-COLS][NORTH];
        assign link_in_data[T][SOUTH] = link_out_data[T-COLS][NORTH];
        assign credit_in[T][SOUTH]    = credit_out[T-COLS][NORTH];
        assign side_in[T][SOUTH]      = side_out[T-COLS][NORTH];
      end else begin : g_south_edge
        assign link_in_ctl[T][SOUTH]  = '0;
        assign link_in_data[T][SOUTH] = '0;
        assign credit_in[T][SOUTH]    = 1'b0;
        assign side_in[T][SOUTH]      = '0;
      end

      // West neighbor
      if (x > 0) begin : g_west
        assign link_in_ctl[T][WEST]  = link_out_ctl[T-1][EAST];
        assign link_in_data[T][WEST] = link_out_data[T-1][EAST];
        assign credit_in[T][WEST]    = credit_out[T-1][EAST];
        assign side_in[T][WEST]      = side_out[T-1][EAST];
      end else begin : g_west_edge
        assign link_in_ctl[T][WEST]  = '0;
        assign link_in_data[T][WEST] = '0;
        assign credit_in[T][WEST]    = 1'b0;
        assign side_in[T][WEST]      = '0;
      end

      // Control tree: up column 0, then along each row
      if (x > 0) begin : g_tree_from_west
        assign tree_down_in[T] = tree_down_out[T-1];
      end else if (y > 0) begin : g_tree_from_south
        assign tree_down_in[T] = tree_down_out[T-COLS];
      end else begin : g_tree_from_root
        assign tree_down_in[T] = root_down;
      end

      if (x < COLS - 1) begin : g_tree_east
        assign tree_up_east[T] = tree_up_out[T+1];
      end else begin : g_tree_east_leaf
        assign tree_up_east[T] = TREE_UP_NEUTRAL;
      end

      if (x == 0 && y < ROWS - 1) begin : g_tree_north
        assign tree_up_north[T] = tree_up_out[T+COLS];
      end else begin : g_tree_north_leaf
        assign tree_up_north[T] = TREE_UP_NEUTRAL;
      end

      bk_router #(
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
      ) u_router (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .coord_i        ('{y: COORD_W'(y), x: COORD_W'(x)}),
        .link_in_ctl_i  (link_in_ctl[T]),
        .link_in_data_i (link_in_data[T]),
        .credit_out_o   (credit_out[T]),
        .link_out_ctl_o (link_out_ctl[T]),
        .link_out_data_o(link_out_data[T]),
        .credit_in_i    (credit_in[T]),
        .side_i         (side_in[T]),
        .side_o         (side_out[T]),
        .tree_down_i    (tree_down_in[T]),
        .tree_down_o    (tree_down_out[T]),
        .tree_up_east_i (tree_up_east[T]),
        .tree_up_north_i(tree_up_north[T]),
        .tree_up_o      (tree_up_out[T]),
        .inj_tvalid_i   (inj_tvalid_i[T]),
        .inj_tready_o   (inj_tready_o[T]),
        .inj_tdata_i    (inj_tdata_i[T]),
        .inj_tlast_i    (inj_tlast_i[T]),
        .ej_tvalid_o    (ej_tvalid_o[T]),
        .ej_tready_i    (ej_tready_i[T]),
        .ej_tdata_o     (ej_tdata_o[T]),
        .ej_tlast_o     (ej_tlast_o[T]),
        .err_valid_o    (err_valid_o[T]),
        .err_ready_i    (err_ready_i[T]),
        .err_data_o     (err_data_o[T]),
        .harvest_i      (harvest_i[T]),
        .retire_req_i   (retire_req_i[T]),
        .retire_ack_o   (retire_ack_o[T]),
        .tile_status_o  (tile_status_o[T])
      );
    end
  end

endmodule
