// Worm contiguity through the router data path

module fv_worm
  import bk_pkg::*;
#(
  parameter  int unsigned FLIT_W     = 64,
  parameter  int unsigned FIFO_DEPTH = 2,
  localparam int unsigned CREDIT_W   = $clog2(FIFO_DEPTH + 1),
  localparam int unsigned TAG_W      = 8
) (
  input logic                                   clk_i,
  input logic [NUM_PORTS-1:0]                   send_i,
  input logic [NUM_PORTS-1:0]                   tail_i,
  input logic [NUM_PORTS-1:0][FLIT_W-TAG_W-1:0] payload_i,
  input logic [NUM_PORTS-1:0][      PORT_W-1:0] choice_i,
  input logic [ NUM_DIRS-1:0]                   conn_i,
  input logic [ NUM_DIRS-1:0]                   credit_i,
  input logic                                   ej_tready_i
);

  // Tag in the low bits of every flit: head flag, sequence number per input, input
  localparam int unsigned SEQ_W = 4;

  typedef struct packed {
    logic              head;
    logic [SEQ_W-1:0]  seq;
    logic [PORT_W-1:0] src;
  } tag_t;

  logic                                     started_q = 1'b0;
  logic                                     rst_ni;
  logic      [NUM_PORTS-1:0]                enable_q;

  link_ctl_t [NUM_PORTS-1:0]                wr_ctl;
  logic      [NUM_PORTS-1:0][   FLIT_W-1:0] wr_data;
  route_t    [NUM_PORTS-1:0]                wr_route;
  logic      [NUM_PORTS-1:0]                in_credit;
  link_ctl_t [NUM_PORTS-1:0]                head_ctl;
  logic      [NUM_PORTS-1:0][   FLIT_W-1:0] head_data;
  logic      [NUM_PORTS-1:0]                ra_valid;
  logic      [NUM_PORTS-1:0]                ra_next;
  route_t    [NUM_PORTS-1:0]                ra_route;
  logic      [NUM_PORTS-1:0][NUM_TURNS-1:0] turn_cand;
  logic      [NUM_PORTS-1:0]                in_empty;
  logic      [NUM_PORTS-1:0][NUM_PORTS-1:0] req;
  logic      [NUM_PORTS-1:0]                grant;
  logic      [NUM_PORTS-1:0]                in_locked;
  logic      [NUM_PORTS-1:0][NUM_PORTS-1:0] lock;
  logic      [NUM_PORTS-1:0]                pop;
  logic      [NUM_PORTS-1:0]                tail_pop;
  logic      [NUM_PORTS-1:0][ CREDIT_W-1:0] credit_cnt;
  link_ctl_t [ NUM_DIRS-1:0]                link_ctl;
  logic      [ NUM_DIRS-1:0][   FLIT_W-1:0] link_data;
  logic                                     ej_tvalid;
  logic      [   FLIT_W-1:0]                ej_tdata;
  logic                                     ej_tlast;
  logic      [NUM_PORTS-1:0]                st;
  logic                                     idle;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Fence each input for good or never, from a free start value
  always_ff @(posedge clk_i) enable_q <= enable_q;

  // Send well-framed worms on credits, tagged with source and sequence
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_source
    logic [CREDIT_W-1:0] count_q;
    logic                open_q;
    logic [   SEQ_W-1:0] seq_q;
    logic                send;
    tag_t                tag;

    assign send           = send_i[port] && ((count_q != '0) || in_credit[port]);
    assign tag            = '{head: !open_q, seq: seq_q, src: PORT_W'(port)};
    assign wr_ctl[port]   = '{valid: send, head: !open_q, tail: tail_i[port]};
    assign wr_data[port]  = {payload_i[port], TAG_W'(tag)};
    assign wr_route[port] = '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= CREDIT_W'(FIFO_DEPTH);
        open_q  <= 1'b0;
        seq_q   <= '0;
      end else begin
        count_q <= count_q - CREDIT_W'(send) + CREDIT_W'(in_credit[port]);
        if (send) begin
          open_q <= !tail_i[port];
        end
        if (send && enable_q[port]) begin
          seq_q <= seq_q + SEQ_W'(1);
        end
      end
    end

    bk_in_port #(
      .FLIT_W    (FLIT_W),
      .FIFO_DEPTH(FIFO_DEPTH),
      .IN_PORT   (port_e'(port))
    ) u_in_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (enable_q[port]),
      .wr_ctl_i   (wr_ctl[port]),
      .wr_data_i  (wr_data[port]),
      .wr_route_i (wr_route[port]),
      .credit_o   (in_credit[port]),
      .locked_i   (in_locked[port]),
      .pop_i      (pop[port]),
      .head_ctl_o (head_ctl[port]),
      .head_data_o(head_data[port]),
      .ra_valid_o (ra_valid[port]),
      .ra_next_o  (ra_next[port]),
      .ra_route_o (ra_route[port]),
      .turn_cand_o(turn_cand[port]),
      .empty_o    (in_empty[port])
    );

    // Request any output for an offered head
    for (genvar out = 0; out < NUM_PORTS; out++) begin : g_req
      assign req[port][out] = ra_valid[port] && (choice_i[port] == PORT_W'(out));
    end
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
    .conn_i      (conn_i),
    .credit_i    (credit_i),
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

  fv_worm_check u_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .lock_i  (lock),
    .in_ctl_i(head_ctl),
    .pop_o   (pop),
    .st_o    (st)
  );

  // Follow the worm on every output by the tags of its flits
  for (genvar out = 0; out < NUM_PORTS; out++) begin : g_out
    logic valid;
    logic head;
    logic tail;
    tag_t tag;
    logic open_q;
    tag_t last_q;

    if (out < NUM_DIRS) begin : g_link
      assign valid = link_ctl[out].valid;
      assign head  = link_ctl[out].head;
      assign tail  = link_ctl[out].tail;
      assign tag   = tag_t'(link_data[out][TAG_W-1:0]);
    end else begin : g_eject
      assign valid = ej_tvalid && ej_tready_i;
      assign tag   = tag_t'(ej_tdata[TAG_W-1:0]);
      assign head  = tag.head;
      assign tail  = ej_tlast;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q <= 1'b0;
        last_q <= '0;
      end else if (valid) begin
        open_q <= !tail;
        last_q <= tag;
      end
    end

    always_comb begin
      if (rst_ni && valid) begin
        a_head_framing : assert (head == tag.head);
        a_head_outside_worm : assert (!head || !open_q);
        a_body_inside_worm : assert (head || open_q);
        a_same_input : assert (head || (tag.src == last_q.src));
        a_in_order : assert (head || (tag.seq == last_q.seq + SEQ_W'(1)));
      end
    end
  end

endmodule
