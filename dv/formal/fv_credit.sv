// Credit conservation on the router outputs

module fv_credit
  import bk_pkg::*;
#(
  parameter  int unsigned FLIT_W     = 64,
  parameter  int unsigned FIFO_DEPTH = 2,
  localparam int unsigned CREDIT_W   = $clog2(FIFO_DEPTH + 1),
  localparam int unsigned OCC_W      = $clog2(FIFO_DEPTH + 2)
) (
  input logic                                     clk_i,
  input logic      [NUM_PORTS-1:0][NUM_PORTS-1:0] lock_i,
  input link_ctl_t [NUM_PORTS-1:0]                in_ctl_i,
  input logic      [NUM_PORTS-1:0][   FLIT_W-1:0] in_data_i,
  input logic      [ NUM_DIRS-1:0]                conn_i,
  input logic      [ NUM_DIRS-1:0]                pop_req_i,
  input logic                                     ej_tready_i
);

  logic                                    started_q = 1'b0;
  logic                                    rst_ni;
  logic      [NUM_PORTS-1:0]               pop;
  logic      [NUM_PORTS-1:0]               tail_pop;
  logic      [NUM_PORTS-1:0][CREDIT_W-1:0] credit_cnt;
  link_ctl_t [ NUM_DIRS-1:0]               link_ctl;
  logic      [ NUM_DIRS-1:0][  FLIT_W-1:0] link_data;
  logic      [ NUM_DIRS-1:0]               credit_q;
  logic      [ NUM_DIRS-1:0]               down_pop;
  logic      [ NUM_DIRS-1:0][   OCC_W-1:0] occupancy;
  logic                                    ej_tvalid;
  logic      [   FLIT_W-1:0]               ej_tdata;
  logic                                    ej_tlast;
  logic      [NUM_PORTS-1:0]               st;
  logic                                    idle;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  bk_xbar_out #(
    .FLIT_W    (FLIT_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .CREDIT_W  (CREDIT_W)
  ) u_xbar_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lock_i      (lock_i),
    .in_ctl_i    (in_ctl_i),
    .in_data_i   (in_data_i),
    .pop_o       (pop),
    .tail_pop_o  (tail_pop),
    .conn_i      (conn_i),
    .credit_i    (credit_q),
    .credit_cnt_o(credit_cnt),
    .link_ctl_o  (link_ctl),
    .link_data_o (link_data),
    .ej_tvalid_o (ej_tvalid),
    .ej_tready_i (ej_tready_i),
    .ej_tdata_o  (ej_tdata),
    .ej_tlast_o  (ej_tlast),
    .st_o        (st),
    .idle_o      (idle)
  );

  // Model each downstream FIFO, popped at random, with its credit register
  for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_down
    assign down_pop[dir] = pop_req_i[dir] && (occupancy[dir] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[dir] <= 1'b0;
      end else begin
        credit_q[dir] <= down_pop[dir];
      end
    end

    fv_credit_check #(
      .FIFO_DEPTH(FIFO_DEPTH)
    ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .count_i     (credit_cnt[dir]),
      .link_valid_i(link_ctl[dir].valid),
      .write_i     (link_ctl[dir].valid),
      .pop_i       (down_pop[dir]),
      .credit_i    (credit_q[dir]),
      .occupancy_o (occupancy[dir])
    );
  end

  // Check the local output against the ejection stream
  logic [1:0] ej_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ej_held_q <= '0;
    end else begin
      ej_held_q <= ej_held_q + 2'(st[PORT_LOCAL]) - 2'(ej_tvalid && ej_tready_i);
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_local_conserved : assert (3'(credit_cnt[PORT_LOCAL]) + 3'(ej_held_q) == 3'd2);
      a_local_valid : assert (ej_tvalid == (ej_held_q != '0));
    end
  end

endmodule
