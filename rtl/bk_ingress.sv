// Tile ingress

module bk_ingress
  import bk_pkg::*;
#(
  parameter int unsigned COLS       = 12,
  parameter int unsigned ROWS       = 8,
  parameter int unsigned FLIT_W     = 256,
  parameter int unsigned FIFO_DEPTH = 4,
  parameter int unsigned MAX_LEN    = DEFAULT_MAX_LEN
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  coord_t                           coord_i,
  input  logic                             open_i,
  input  logic                             enabled_i,
  input  logic      [  ROWS-1:0][COLS-1:0] disabled_map_i,
  input  logic                             inj_tvalid_i,
  output logic                             inj_tready_o,
  input  logic      [FLIT_W-1:0]           inj_tdata_i,
  input  logic                             inj_tlast_i,
  output logic                             err_valid_o,
  input  logic                             err_ready_i,
  output err_resp_t                        err_data_o,
  output link_ctl_t                        loc_ctl_o,
  output logic      [FLIT_W-1:0]           loc_data_o,
  input  logic                             loc_credit_i,
  output logic                             idle_o,
  output logic                             busy_o,
  output logic                             inject_o,
  output logic                             refuse_o,
  output logic                             mismatch_o
);

  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FLITS_W = $clog2(MAX_LEN + 1);

  // Role of the oldest beat not yet consumed
  typedef enum logic [1:0] {
    BEAT_HEAD = 2'd0,
    BEAT_BODY = 2'd1,
    BEAT_DROP = 2'd2
  } beat_kind_e;

  // Beat registers
  logic                                    front_valid_q;
  logic                                    front_valid_d;
  logic       [  FLIT_W-1:0]               front_data_q;
  logic                                    front_last_q;
  logic                                    skid_valid_q;
  logic                                    skid_valid_d;
  logic       [  FLIT_W-1:0]               skid_data_q;
  logic                                    skid_last_q;
  logic                                    ready_q;
  logic                                    ready_d;
  logic                                    in_packet_q;
  logic                                    in_packet_d;
  logic                                    accept;
  logic                                    load_front;

  // Packet state
  beat_kind_e                              kind_q;
  beat_kind_e                              kind_d;
  logic       [   LEN_W-1:0]               remain_q;
  logic       [   LEN_W-1:0]               remain_d;
  head_t                                   head_q;

  // Disabled map padded to the coordinate range
  logic       [MAX_ROWS-1:0][MAX_COLS-1:0] map_full;

  // Beat decisions
  logic                                    dst_disabled;
  logic                                    too_long;
  head_t                                   front_head;
  head_t                                   forward_head;
  logic                                    is_head;
  err_code_e                               refuse_code;
  logic                                    at_len;
  logic                                    tail;
  logic                                    mismatch;
  logic                                    credit_ok;
  logic                                    err_free;
  logic                                    send;
  logic                                    refuse;
  logic                                    drop;
  logic                                    consume;
  logic                                    err_write;

  // Outputs and counters
  logic       [CREDIT_W-1:0]               credit_q;
  logic       [CREDIT_W-1:0]               credit_d;
  link_ctl_t                               loc_ctl_q;
  link_ctl_t                               loc_ctl_d;
  logic       [  FLIT_W-1:0]               loc_data_q;
  logic                                    err_valid_q;
  logic                                    err_valid_d;
  err_resp_t                               err_data_q;
  logic                                    busy_q;

  // Check the head in the front register
  assign front_head = head_t'(front_data_q[HEAD_W-1:0]);
  assign is_head    = kind_q == BEAT_HEAD;

  // Look up the destination, reading tiles outside the mesh as enabled
  always_comb begin
    map_full = '0;
    for (int unsigned row = 0; row < ROWS; row++) begin
      map_full[row][COLS-1:0] = disabled_map_i[row];
    end
  end

  assign dst_disabled = map_full[front_head.dst.y][front_head.dst.x];

  // Find a length above MAX_LEN. The field holds none at MAX_LEN 31, where the
  // compare would be constant.
  if (MAX_LEN < 2 ** LEN_W - 1) begin : g_len_limit
    assign too_long = 32'(front_head.len) > MAX_LEN;
  end else begin : g_len_full
    assign too_long = 1'b0;
  end

  always_comb begin
    if (!enabled_i) begin
      refuse_code = ERR_SRC_DISABLED;
    end else if (front_head.len == '0 || too_long) begin
      refuse_code = ERR_LEN_INVALID;
    end else if (32'(front_head.dst.x) >= COLS || 32'(front_head.dst.y) >= ROWS) begin
      refuse_code = ERR_DST_OUTSIDE;
    end else if (dst_disabled) begin
      refuse_code = ERR_DST_DISABLED;
    end else begin
      refuse_code = ERR_NONE;
    end
  end

  // Find the end of the worm
  assign at_len    = is_head ? (front_head.len == LEN_W'(1'b1)) : (remain_q == LEN_W'(1'b1));
  assign tail      = at_len || front_last_q;
  assign mismatch  = at_len != front_last_q;

  // Decide what happens to the front beat
  assign credit_ok = (credit_q != '0) || loc_credit_i;
  assign err_free  = !err_valid_q || err_ready_i;

  always_comb begin
    send   = 1'b0;
    refuse = 1'b0;
    drop   = 1'b0;
    if (front_valid_q) begin
      unique case (kind_q)
        BEAT_HEAD: begin
          if (open_i && refuse_code != ERR_NONE) begin
            refuse = err_free;
          end else if (open_i) begin
            send = credit_ok && (!mismatch || err_free);
          end
        end
        BEAT_BODY: send = credit_ok && (!mismatch || err_free);
        BEAT_DROP: drop = 1'b1;
      endcase
    end
  end

  assign consume   = send || refuse || drop;
  assign err_write = refuse || (send && mismatch);

  // Advance the packet state
  always_comb begin
    kind_d   = kind_q;
    remain_d = remain_q;
    if (consume) begin
      if (front_last_q) begin
        kind_d = BEAT_HEAD;
      end else if (send && !tail) begin
        kind_d = BEAT_BODY;
      end else begin
        kind_d = BEAT_DROP;
      end
    end
    if (send) begin
      remain_d = (is_head ? front_head.len : remain_q) - LEN_W'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q   <= BEAT_HEAD;
      remain_q <= '0;
    end else begin
      kind_q   <= kind_d;
      remain_q <= remain_d;
    end
  end

  // Keep the head as received for a later mismatch response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (send && is_head) begin
      head_q <= front_head;
    end
  end

  // Accept beats into the front register, or the skid entry behind it
  assign accept     = inj_tvalid_i && ready_q;
  assign load_front = !front_valid_q || consume;

  always_comb begin
    front_valid_d = front_valid_q;
    skid_valid_d  = skid_valid_q;
    if (skid_valid_q) begin
      if (consume) begin
        skid_valid_d = 1'b0;
      end
    end else if (load_front) begin
      front_valid_d = accept;
    end else if (accept) begin
      skid_valid_d = 1'b1;
    end
  end

  // Open for a new packet only while the ingress is open
  assign in_packet_d = accept ? !inj_tlast_i : in_packet_q;
  assign ready_d     = !skid_valid_d && (open_i || in_packet_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= 1'b0;
      front_last_q  <= 1'b0;
      skid_valid_q  <= 1'b0;
      skid_last_q   <= 1'b0;
      in_packet_q   <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      front_valid_q <= front_valid_d;
      skid_valid_q  <= skid_valid_d;
      in_packet_q   <= in_packet_d;
      ready_q       <= ready_d;
      if (skid_valid_q && consume) begin
        front_last_q <= skid_last_q;
      end else if (!skid_valid_q && load_front && accept) begin
        front_last_q <= inj_tlast_i;
      end
      if (!skid_valid_q && !load_front && accept) begin
        skid_last_q <= inj_tlast_i;
      end
    end
  end

  // Move beat payload without reset
  always_ff @(posedge clk_i) begin
    if (skid_valid_q && consume) begin
      front_data_q <= skid_data_q;
    end else if (!skid_valid_q && load_front && accept) begin
      front_data_q <= inj_tdata_i;
    end
    if (!skid_valid_q && !load_front && accept) begin
      skid_data_q <= inj_tdata_i;
    end
  end

  assign inj_tready_o = ready_q;

  // Count local FIFO credits
  assign credit_d     = credit_q - CREDIT_W'(send) + CREDIT_W'(loc_credit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(FIFO_DEPTH);
    end else begin
      credit_q <= credit_d;
    end
  end

  // Drive the local input port, with src set to this tile
  always_comb begin
    forward_head     = front_head;
    forward_head.src = coord_i;
  end

  assign loc_ctl_d = '{valid: send, head: send && is_head, tail: send && tail};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_ctl_q <= '0;
    end else begin
      loc_ctl_q <= loc_ctl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      loc_data_q <= is_head ? {front_data_q[FLIT_W-1:HEAD_W], forward_head} : front_data_q;
    end
  end

  assign loc_ctl_o   = loc_ctl_q;
  assign loc_data_o  = loc_data_q;

  // Hold one error response
  assign err_valid_d = err_write || (err_valid_q && !err_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_data_q  <= '0;
    end else begin
      err_valid_q <= err_valid_d;
      if (err_write) begin
        err_data_q.code <= refuse ? refuse_code : ERR_LEN_MISMATCH;
        err_data_q.head <= is_head ? front_head : head_q;
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_data_o  = err_data_q;

  // Flag a held beat or error response from the next state, so that the flag
  // is already high in the cycle after a beat's handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= front_valid_d || skid_valid_d || err_valid_d;
    end
  end

  assign busy_o     = busy_q;

  // Report packet events for the counters
  assign inject_o   = send && is_head;
  assign refuse_o   = refuse;
  assign mismatch_o = send && mismatch;

  // No worm part way into the local input port and every credit home. A held
  // head has not entered the network, so it does not count.
  assign idle_o     = kind_q != BEAT_BODY && !loc_ctl_q.valid && credit_q == CREDIT_W'(FIFO_DEPTH);

  // Track worms on the local port for the checks below
  logic               worm_open_q;
  logic [FLITS_W-1:0] worm_flits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      worm_open_q  <= 1'b0;
      worm_flits_q <= '0;
    end else if (loc_ctl_q.valid) begin
      worm_open_q  <= !loc_ctl_q.tail;
      worm_flits_q <= loc_ctl_q.head ? FLITS_W'(1'b1) : worm_flits_q + FLITS_W'(1'b1);
    end
  end

  // Keep last cycle's values for the assertions. These copies have no reset,
  // so each one equals $past of its signal in every cycle, and a compare with
  // === gives $stable.
  logic                   past_open_q;
  err_resp_t              past_err_data_q;
  logic      [FLIT_W-1:0] past_tdata_q;
  logic                   past_tlast_q;

  always_ff @(posedge clk_i) begin
    past_open_q     <= open_i;
    past_err_data_q <= err_data_o;
    past_tdata_q    <= inj_tdata_i;
    past_tlast_q    <= inj_tlast_i;
  end

  // Assertions
  a_err_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && !err_ready_i |=> err_valid_o && err_data_o === past_err_data_q)
  else $error("bk_ingress: error response changed while waiting");

  a_err_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_write |-> err_free)
  else $error("bk_ingress: error response overwritten");

  a_inj_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inj_tvalid_i && !inj_tready_o |=> inj_tvalid_i && inj_tdata_i === past_tdata_q
                                   && inj_tlast_i === past_tlast_q)
  else $error("bk_ingress: injection beat withdrawn or changed before it was taken");

  a_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !open_i && !in_packet_q && !past_open_q |-> !inj_tready_o)
  else $error("bk_ingress: ready for a new packet while closed");

  a_held_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_valid_q && is_head && !open_i |-> !consume)
  else $error("bk_ingress: head consumed while closed");

  a_skid_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid_q |-> front_valid_q && !ready_q)
  else $error("bk_ingress: skid entry without a front beat");

  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_o == (front_valid_q || skid_valid_q || err_valid_q))
  else
    $error(
        "bk_ingress: busy %b with front %b, skid %b, error response %b",
        busy_o,
        front_valid_q,
        skid_valid_q,
        err_valid_q
    );

  a_busy_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> busy_o)
  else $error("bk_ingress: busy low in the cycle after a beat was taken");

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CREDIT_W'(FIFO_DEPTH))
  else $error("bk_ingress: local credit count above FIFO_DEPTH");

  a_credit_spend :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> credit_ok)
  else $error("bk_ingress: flit sent without a credit");

  a_worm_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loc_ctl_o.valid |-> loc_ctl_o.head == !worm_open_q)
  else $error("bk_ingress: head inside a worm or body outside one");

  a_worm_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loc_ctl_o.valid && !loc_ctl_o.head |-> 32'(worm_flits_q) < MAX_LEN)
  else $error("bk_ingress: worm longer than MAX_LEN");

  a_worm_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    loc_ctl_o.valid && !loc_ctl_o.head && 32'(worm_flits_q) == MAX_LEN - 1 |-> loc_ctl_o.tail)
  else $error("bk_ingress: flit MAX_LEN is not a tail");

  a_dst_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send && is_head |-> !dst_disabled)
  else
    $error(
        "bk_ingress: packet for disabled tile (%0d,%0d) entered the network",
        front_head.dst.x,
        front_head.dst.y
    );

  a_src_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |-> enabled_i)
  else $error("bk_ingress: disabled tile sent a flit into the network");

  a_ctl_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !loc_ctl_o.valid |-> !loc_ctl_o.head && !loc_ctl_o.tail)
  else $error("bk_ingress: framing bits without a flit");

  c_busy_held_head :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    busy_o && front_valid_q && is_head && !credit_ok && open_i);

  // Cover every error code on the error channel
  c_err_dst_outside :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && err_ready_i && err_data_o.code == ERR_DST_OUTSIDE);

  c_err_dst_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && err_ready_i && err_data_o.code == ERR_DST_DISABLED);

  c_err_src_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && err_ready_i && err_data_o.code == ERR_SRC_DISABLED);

  c_err_len_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && err_ready_i && err_data_o.code == ERR_LEN_INVALID);

  c_err_len_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && err_ready_i && err_data_o.code == ERR_LEN_MISMATCH);

endmodule
