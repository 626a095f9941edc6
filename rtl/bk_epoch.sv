// Per-router epoch node and ingress

module bk_epoch
  import bk_pkg::*;
#(
  parameter int unsigned COLS       = 12,
  parameter int unsigned ROWS       = 8,
  parameter int unsigned FLIT_W     = 256,
  parameter int unsigned FIFO_DEPTH = 4
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  coord_t              coord_i,
  input  tree_down_t          tree_down_i,
  output tree_down_t          tree_down_o,
  input  tree_up_t            tree_up_east_i,
  input  tree_up_t            tree_up_north_i,
  output tree_up_t            tree_up_o,
  input  logic                inj_tvalid_i,
  output logic                inj_tready_o,
  input  logic [FLIT_W-1:0]   inj_tdata_i,
  input  logic                inj_tlast_i,
  output logic                err_valid_o,
  input  logic                err_ready_i,
  output err_resp_t           err_data_o,
  output link_ctl_t           loc_ctl_o,
  output logic [FLIT_W-1:0]   loc_data_o,
  input  logic                loc_credit_i,
  input  node_status_t        status_i,
  input  logic                region_ready_i,
  input  logic                idle_i,
  input  logic                retire_req_i,
  output logic                retire_ack_o
);

  localparam int unsigned COUNT_W = 16;

  tree_down_t         tree_down_q;
  tree_up_t           own_up;
  tree_up_t           tree_up_d;
  tree_up_t           tree_up_q;
  logic               resume;
  logic               open_q;
  logic               open_d;
  logic               ack_q;
  logic               ack_d;
  logic [COUNT_W-1:0] mismatch_count;

  // Relay commands one hop per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_down_q <= TREE_DOWN_IDLE;
    end else begin
      tree_down_q <= tree_down_i;
    end
  end

  assign tree_down_o = tree_down_q;

  // Reduce own state with both children
  assign own_up = '{
    idle: idle_i,
    stable: region_ready_i,
    retire: 1'b0,
    rvalid: 1'b0,
    rerr: 1'b0,
    rdata: '0
  };

  assign tree_up_d = '{
    idle: own_up.idle && tree_up_east_i.idle && tree_up_north_i.idle,
    stable: own_up.stable && tree_up_east_i.stable && tree_up_north_i.stable,
    retire: own_up.retire || tree_up_east_i.retire || tree_up_north_i.retire,
    rvalid: own_up.rvalid || tree_up_east_i.rvalid || tree_up_north_i.rvalid,
    rerr: own_up.rerr || tree_up_east_i.rerr || tree_up_north_i.rerr,
    rdata: own_up.rdata | tree_up_east_i.rdata | tree_up_north_i.rdata
  };

  // Report nothing settled until the first reduction is registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_up_q <= '0;
    end else begin
      tree_up_q <= tree_up_d;
    end
  end

  assign tree_up_o = tree_up_q;

  // Open the ingress when the resume command passes
  assign resume = tree_down_i.cmd == TREE_RESUME;
  assign open_d = open_q || resume;
  assign ack_d  = ack_q || (status_i.retired && open_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      ack_q  <= 1'b0;
    end else begin
      open_q <= open_d;
      ack_q  <= ack_d;
    end
  end

  assign retire_ack_o = ack_q;

  bk_ingress #(
    .COLS       (COLS),
    .ROWS       (ROWS),
    .FLIT_W     (FLIT_W),
    .FIFO_DEPTH (FIFO_DEPTH)
  ) u_ingress (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .coord_i          (coord_i),
    .open_i           (open_q),
    .enabled_i        (status_i.enabled),
    .inj_tvalid_i     (inj_tvalid_i),
    .inj_tready_o     (inj_tready_o),
    .inj_tdata_i      (inj_tdata_i),
    .inj_tlast_i      (inj_tlast_i),
    .err_valid_o      (err_valid_o),
    .err_ready_i      (err_ready_i),
    .err_data_o       (err_data_o),
    .loc_ctl_o        (loc_ctl_o),
    .loc_data_o       (loc_data_o),
    .loc_credit_i     (loc_credit_i),
    .mismatch_count_o (mismatch_count)
  );

  // Inputs kept for the router window and run-time retirement
  logic unused;
  assign unused = ^{mismatch_count, retire_req_i, status_i.harvested, status_i.sacrificed};

  // Assertions
  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ack_o |=> retire_ack_o)
  else $error("bk_epoch: retire_ack_o fell before reset");

  a_ack_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ack_o |-> open_q)
  else $error("bk_epoch: retire_ack_o raised before the ingress opened");

  a_ack_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q && status_i.retired |=> retire_ack_o)
  else $error("bk_epoch: retired tile not acknowledged after resume");

  a_cmd_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tree_down_i.cmd))
  else $error("bk_epoch: unknown tree command");

  a_relay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> tree_down_o == $past(tree_down_i))
  else $error("bk_epoch: tree command not relayed in one cycle");

endmodule
