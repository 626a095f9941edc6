// Crossbar and output stage

module bk_xbar_out
  import bk_pkg::*;
#(
  parameter int unsigned FLIT_W     = 256,
  parameter int unsigned FIFO_DEPTH = 4,
  parameter int unsigned CREDIT_W   = 3
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic      [NUM_PORTS-1:0][NUM_PORTS-1:0] lock_i,
  input  link_ctl_t [NUM_PORTS-1:0]                in_ctl_i,
  input  logic      [NUM_PORTS-1:0][   FLIT_W-1:0] in_data_i,
  output logic      [NUM_PORTS-1:0]                pop_o,
  output logic      [NUM_PORTS-1:0]                tail_pop_o,
  input  logic      [ NUM_DIRS-1:0]                conn_i,
  input  logic      [ NUM_DIRS-1:0]                credit_i,
  output logic      [NUM_PORTS-1:0][ CREDIT_W-1:0] credit_cnt_o,
  output link_ctl_t [ NUM_DIRS-1:0]                link_ctl_o,
  output logic      [ NUM_DIRS-1:0][   FLIT_W-1:0] link_data_o,
  output logic                                     ej_tvalid_o,
  input  logic                                     ej_tready_i,
  output logic      [   FLIT_W-1:0]                ej_tdata_o,
  output logic                                     ej_tlast_o,
  output logic      [NUM_PORTS-1:0]                st_o,
  output logic                                     idle_o
);

  localparam int unsigned EJ_DEPTH = 2;
  localparam logic [CREDIT_W-1:0] FULL_COUNT = CREDIT_W'(FIFO_DEPTH);

  if (CREDIT_W != $clog2(FIFO_DEPTH + 1)) begin : g_bad_credit_w
    $error("bk_xbar_out: CREDIT_W %0d does not fit FIFO_DEPTH %0d", CREDIT_W, FIFO_DEPTH);
  end

  logic      [NUM_PORTS-1:0][NUM_PORTS-1:0] lock_by_out;
  logic      [NUM_PORTS-1:0]                out_conn;
  logic      [NUM_PORTS-1:0]                credit_ok;
  logic      [NUM_PORTS-1:0]                in_valid;
  logic      [NUM_PORTS-1:0]                owner_valid;
  logic      [NUM_PORTS-1:0]                st;
  link_ctl_t [NUM_PORTS-1:0]                out_ctl;
  logic      [NUM_PORTS-1:0][   FLIT_W-1:0] out_data;

  logic      [ NUM_DIRS-1:0][ CREDIT_W-1:0] count_d;
  logic      [ NUM_DIRS-1:0][ CREDIT_W-1:0] count_q;
  link_ctl_t [ NUM_DIRS-1:0]                link_ctl_q;
  logic      [ NUM_DIRS-1:0][   FLIT_W-1:0] link_data_q;

  logic      [ EJ_DEPTH-1:0]                ej_valid_d;
  logic      [ EJ_DEPTH-1:0]                ej_valid_q;
  logic      [ EJ_DEPTH-1:0]                ej_last_q;
  logic      [ EJ_DEPTH-1:0][   FLIT_W-1:0] ej_data_q;
  logic      [ EJ_DEPTH-1:0]                ej_slot;
  logic      [ EJ_DEPTH-1:0]                ej_take;
  logic      [ EJ_DEPTH-1:0]                ej_load;
  logic                                     ej_push;
  logic                                     ej_pop;
  logic      [ CREDIT_W-1:0]                ej_free;

  // Transpose the locks per output
  for (genvar out = 0; out < NUM_PORTS; out++) begin : g_lock_col
    for (genvar in = 0; in < NUM_PORTS; in++) begin : g_lock_row
      assign lock_by_out[out][in] = lock_i[in][out];
    end
  end

  // Gather credit and connectivity per output
  for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_mesh_ok
    assign out_conn[dir]  = conn_i[dir];
    assign credit_ok[dir] = (count_q[dir] != '0) || credit_i[dir];
  end
  assign out_conn[PORT_LOCAL]  = 1'b1;
  assign credit_ok[PORT_LOCAL] = !ej_valid_q[EJ_DEPTH-1];

  // Decide ST
  // The pop of an input is formed from its own lock row rather than from st,
  // which keeps credit_i to tail_pop_o at about four gates.
  for (genvar in = 0; in < NUM_PORTS; in++) begin : g_pop
    assign pop_o[in]      = in_ctl_i[in].valid && |(lock_i[in] & out_conn & credit_ok);
    assign tail_pop_o[in] = pop_o[in] && in_ctl_i[in].tail;
  end

  for (genvar in = 0; in < NUM_PORTS; in++) begin : g_in_valid
    assign in_valid[in] = in_ctl_i[in].valid;
  end

  for (genvar out = 0; out < NUM_PORTS; out++) begin : g_st
    assign owner_valid[out] = |(lock_by_out[out] & in_valid);
    assign st[out]          = owner_valid[out] && out_conn[out] && credit_ok[out];
  end

  assign st_o = st;

  // Switch the owner's front flit to each output
  always_comb begin
    for (int out = 0; out < NUM_PORTS; out++) begin
      out_ctl[out]  = '0;
      out_data[out] = '0;
      for (int in = 0; in < NUM_PORTS; in++) begin
        out_ctl[out] |= lock_i[in][out] ? in_ctl_i[in] : '0;
        out_data[out] |= {FLIT_W{lock_i[in][out]}} & in_data_i[in];
      end
    end
  end

  // Count downstream credits
  for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_credit
    assign count_d[dir] = count_q[dir] - CREDIT_W'(st[dir]) + CREDIT_W'(credit_i[dir]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[dir] <= FULL_COUNT;
      end else begin
        count_q[dir] <= count_d[dir];
      end
    end

    assign credit_cnt_o[dir] = count_q[dir];
  end

  // Load the link registers
  for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_link
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_ctl_q[dir] <= '0;
      end else begin
        link_ctl_q[dir].valid <= st[dir];
        if (st[dir]) begin
          link_ctl_q[dir].head <= out_ctl[dir].head;
          link_ctl_q[dir].tail <= out_ctl[dir].tail;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (st[dir]) begin
        link_data_q[dir] <= out_data[dir];
      end
    end
  end

  assign link_ctl_o  = link_ctl_q;
  assign link_data_o = link_data_q;

  // Ejection buffer, entry 0 drives the stream
  assign ej_push     = st[PORT_LOCAL];
  assign ej_pop      = ej_valid_q[0] && ej_tready_i;

  for (genvar i = 0; i < EJ_DEPTH; i++) begin : g_ej_slot
    logic valid_above;
    logic valid_below;

    if (i == EJ_DEPTH - 1) begin : g_top
      assign valid_above = 1'b0;
      assign ej_load[i]  = ej_take[i];
    end else begin : g_inner
      assign valid_above = ej_valid_q[i+1];
      assign ej_load[i]  = ej_take[i] || ej_pop;
    end

    if (i == 0) begin : g_front
      assign valid_below = 1'b1;
    end else begin : g_rest
      assign valid_below = ej_valid_q[i-1];
    end

    // The slot is chosen without the push so that ST only drives the enables
    assign ej_slot[i] = ej_pop ? (ej_valid_q[i] && !valid_above) : (!ej_valid_q[i] && valid_below);
    assign ej_take[i] = ej_push && ej_slot[i];
  end

  always_comb begin
    ej_valid_d = ej_valid_q;
    if (ej_pop && !ej_push) begin
      ej_valid_d = ej_valid_q >> 1;
    end else if (ej_push && !ej_pop) begin
      ej_valid_d = {ej_valid_q[EJ_DEPTH-2:0], 1'b1};
    end
  end

  for (genvar i = 0; i < EJ_DEPTH; i++) begin : g_ej_entry
    logic              next_last;
    logic [FLIT_W-1:0] next_data;

    if (i == EJ_DEPTH - 1) begin : g_top
      assign next_last = out_ctl[PORT_LOCAL].tail;
      assign next_data = out_data[PORT_LOCAL];
    end else begin : g_inner
      assign next_last = ej_slot[i] ? out_ctl[PORT_LOCAL].tail : ej_last_q[i+1];
      assign next_data = ej_slot[i] ? out_data[PORT_LOCAL] : ej_data_q[i+1];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ej_last_q[i] <= 1'b0;
      end else if (ej_load[i]) begin
        ej_last_q[i] <= next_last;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ej_load[i]) begin
        ej_data_q[i] <= next_data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ej_valid_q <= '0;
    end else begin
      ej_valid_q <= ej_valid_d;
    end
  end

  assign ej_tvalid_o = ej_valid_q[0];
  assign ej_tdata_o  = ej_data_q[0];
  assign ej_tlast_o  = ej_last_q[0];

  // Report free ejection entries as the local credits
  always_comb begin
    unique case (ej_valid_q)
      2'b00:   ej_free = CREDIT_W'(2);
      2'b01:   ej_free = CREDIT_W'(1);
      default: ej_free = '0;
    endcase
  end

  assign credit_cnt_o[PORT_LOCAL] = ej_free;

  // Report idle
  logic [NUM_DIRS-1:0] link_busy;
  logic [NUM_DIRS-1:0] count_short;

  for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_idle
    assign link_busy[dir]   = link_ctl_q[dir].valid;
    assign count_short[dir] = count_q[dir] != FULL_COUNT;
  end

  assign idle_o = !(|link_busy) && !ej_valid_q[0] && !(|count_short);

  // Track the open worm on every output
  logic [NUM_PORTS-1:0] worm_open_q;

  for (genvar out = 0; out < NUM_PORTS; out++) begin : g_worm
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        worm_open_q[out] <= 1'b0;
      end else if (st[out]) begin
        worm_open_q[out] <= !out_ctl[out].tail;
      end
    end
  end

  // Check locks and pops
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check_port
    a_lock_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lock_i[port]))
    else $error("bk_xbar_out: input %0d locked to several outputs", port);

    a_lock_col :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lock_by_out[port]))
    else $error("bk_xbar_out: output %0d locked by several inputs", port);

    a_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_o[port] |-> in_ctl_i[port].valid)
    else $error("bk_xbar_out: pop of an empty input %0d", port);

    a_head_outside_worm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      st[port] && out_ctl[port].head |-> !worm_open_q[port])
    else $error("bk_xbar_out: head sent on output %0d inside an open worm", port);

    a_body_inside_worm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      st[port] && !out_ctl[port].head |-> worm_open_q[port])
    else $error("bk_xbar_out: body sent on output %0d outside a worm", port);
  end

  // Check credit counts
  for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_check_credit
    // The count cannot exceed the depth when the depth is the largest value of the width
    if (FIFO_DEPTH < 2 ** CREDIT_W - 1) begin : g_count_max
      a_count_max :
      assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[dir] <= FULL_COUNT)
      else $error("bk_xbar_out: output %0d count %0d above depth", dir, count_q[dir]);
    end

    a_credit_surplus :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_i[dir] |-> count_q[dir] != FULL_COUNT)
    else $error("bk_xbar_out: credit on output %0d with every credit home", dir);

    a_count_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      st[dir] && !credit_i[dir] |-> count_q[dir] != '0)
    else $error("bk_xbar_out: output %0d sent without a credit", dir);

    a_send_connected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) st[dir] |-> conn_i[dir])
    else $error("bk_xbar_out: output %0d sent to an unconnected neighbor", dir);
  end

  // Check the ejection stream
  a_ej_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ej_push |-> !ej_valid_q[EJ_DEPTH-1])
  else $error("bk_xbar_out: write into a full ejection buffer");

  a_ej_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ej_tvalid_o && !ej_tready_i |=> ej_tvalid_o && $stable(
      ej_tdata_o
  ) && $stable(
      ej_tlast_o
  ))
  else $error("bk_xbar_out: ejection beat changed while stalled");

  a_ctl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {lock_i, in_valid, credit_i, conn_i, ej_tready_i}
  ))
  else $error("bk_xbar_out: unknown control input");

endmodule
