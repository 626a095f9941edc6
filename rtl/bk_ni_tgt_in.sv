// NI target request intake and W beats

module bk_ni_tgt_in
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned DATA_W     = 256,
  parameter  int unsigned FLIT_W     = 288,
  parameter  int unsigned TGT_SLOTS  = 16,
  localparam int unsigned SLOT_IDX_W = $clog2(TGT_SLOTS)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  coord_t                     coord_i,
  // Requests from the request mesh
  input  logic                       req_ej_tvalid_i,
  output logic                       req_ej_tready_o,
  input  logic      [    FLIT_W-1:0] req_ej_tdata_i,
  input  logic                       req_ej_tlast_i,
  input  logic                       isolated_i,
  // Room for a new request and where it goes
  input  logic                       slot_room_i,
  input  logic                       iso_room_i,
  input  logic      [SLOT_IDX_W-1:0] alloc_index_i,
  output logic                       alloc_o,
  output logic                       iso_push_o,
  output head_t                      head_o,
  output req_attr_t                  attr_o,
  output logic                       head_waiting_o,
  output logic                       busy_o,
  // The oldest write still owing W beats
  input  logic                       w_valid_i,
  input  logic      [SLOT_IDX_W-1:0] w_slot_i,
  input  logic      [    BEAT_W-1:0] w_beats_i,
  input  logic                       w_zero_i,
  output logic                       w_finish_o,
  output logic                       w_stop_o,
  output logic      [SLOT_IDX_W-1:0] w_stop_slot_o,
  output logic                       w_cleared_o,
  output logic      [SLOT_IDX_W-1:0] w_cleared_slot_o,
  output logic                       w_last_taken_o,
  output logic      [SLOT_IDX_W-1:0] w_last_slot_o,
  // W channel toward the slave
  output logic                       m_wvalid_o,
  input  logic                       m_wready_i,
  output logic      [    DATA_W-1:0] m_wdata_o,
  output logic      [  DATA_W/8-1:0] m_wstrb_o,
  output logic                       m_wlast_o
);

  localparam int unsigned HEAD_FLITS = req_header_flits(FLIT_W);
  localparam int unsigned HEAD_IDX_W = HEAD_FLITS > 1 ? $clog2(HEAD_FLITS) : 1;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef enum logic [1:0] {
    INTAKE_HEAD = 2'd0,
    INTAKE_DATA = 2'd1,
    INTAKE_DROP = 2'd2
  } intake_e;

  intake_e                         intake_q;
  logic    [       HEAD_IDX_W-1:0] head_index_q;
  logic                            head_iso_q;
  logic    [       SLOT_IDX_W-1:0] intake_slot_q;
  logic    [HEAD_FLITS*FLIT_W-1:0] header_bits;
  ni_tag_t                         tag;
  logic                            take;
  logic                            head_take;
  logic                            head_first;
  logic                            head_end;
  logic                            route_iso;
  logic                            w_room;
  logic                            w_for_intake;

  assign take       = req_ej_tvalid_i && req_ej_tready_o;
  assign head_take  = take && intake_q == INTAKE_HEAD;
  assign head_first = head_index_q == '0;
  assign head_end   = head_take && 32'(head_index_q) == HEAD_FLITS - 1;
  assign route_iso  = head_first ? isolated_i : head_iso_q;
  assign alloc_o    = head_end && !route_iso;
  assign iso_push_o = head_end && route_iso;

  // Gather the header flits
  if (HEAD_FLITS > 1) begin : g_multi_flit_head
    logic [HEAD_FLITS-2:0][FLIT_W-1:0] stored_q;

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < HEAD_FLITS - 1; i++) begin
        if (head_take && 32'(head_index_q) == i) begin
          stored_q[i] <= req_ej_tdata_i;
        end
      end
    end

    assign header_bits = {req_ej_tdata_i, stored_q};
  end else begin : g_one_flit_head
    assign header_bits = req_ej_tdata_i;
  end

  assign head_o = head_t'(header_bits[HEAD_W-1:0]);
  assign attr_o = req_attr_t'(header_bits[HEAD_W+:$bits(req_attr_t)]);
  assign tag    = head_tag(head_o);

  // Take a head only with room for its answer
  always_comb begin
    unique case (intake_q)
      INTAKE_HEAD: begin
        if (!head_first) begin
          req_ej_tready_o = 1'b1;
        end else begin
          req_ej_tready_o = isolated_i ? iso_room_i : slot_room_i;
        end
      end
      INTAKE_DATA: req_ej_tready_o = isolated_i || (w_room && w_for_intake);
      default:     req_ej_tready_o = 1'b1;
    endcase
  end

  // Advance through the packet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_q      <= INTAKE_HEAD;
      head_index_q  <= '0;
      head_iso_q    <= 1'b0;
      intake_slot_q <= '0;
    end else begin
      unique case (intake_q)
        INTAKE_HEAD: begin
          if (head_take && head_first) begin
            head_iso_q <= isolated_i;
          end
          if (head_end) begin
            head_index_q <= '0;
            if (tag.kind == KIND_WRITE && !req_ej_tlast_i) begin
              intake_q <= route_iso ? INTAKE_DROP : INTAKE_DATA;
            end
            intake_slot_q <= alloc_index_i;
          end else if (head_take) begin
            head_index_q <= head_index_q + HEAD_IDX_W'(1);
          end
        end
        INTAKE_DATA: begin
          if (take && req_ej_tlast_i) begin
            intake_q <= INTAKE_HEAD;
          end else if (isolated_i) begin
            intake_q <= INTAKE_DROP;
          end
        end
        default: begin
          if (take && req_ej_tlast_i) begin
            intake_q <= INTAKE_HEAD;
          end
        end
      endcase
    end
  end

  assign head_waiting_o = req_ej_tvalid_i && intake_q == INTAKE_HEAD && head_first;
  assign busy_o         = intake_q != INTAKE_HEAD || !head_first;

  // Stream W beats in AW order
  logic                                     w_real;
  logic                                     w_fill;
  logic                                     w_push;
  logic                                     w_last;
  logic                                     w_pop;
  logic [       BEAT_W-1:0]                 w_beat_q;
  logic [QUEUE_COUNT_W-1:0]                 wq_count_q;
  logic [QUEUE_COUNT_W-1:0]                 wq_write_at;
  logic [  QUEUE_DEPTH-1:0][    DATA_W-1:0] wq_data_q;
  logic [  QUEUE_DEPTH-1:0][    STRB_W-1:0] wq_strb_q;
  logic [  QUEUE_DEPTH-1:0]                 wq_last_q;
  logic [  QUEUE_DEPTH-1:0][SLOT_IDX_W-1:0] wq_slot_q;

  assign w_for_intake  = w_valid_i && w_slot_i == intake_slot_q && !w_zero_i;
  assign w_room        = wq_count_q != QUEUE_COUNT_W'(QUEUE_DEPTH);

  // Push the packet's beat, or a beat without strobes once its data is dropped
  assign w_real        = take && intake_q == INTAKE_DATA && !isolated_i;
  assign w_fill        = w_valid_i && w_zero_i && w_room;
  assign w_push        = w_real || w_fill;
  assign w_last        = w_beat_q == w_beats_i;
  assign w_finish_o    = w_push && w_last;

  // Drop the rest of the write being streamed once isolated
  assign w_stop_o      = intake_q == INTAKE_DATA && isolated_i;
  assign w_stop_slot_o = intake_slot_q;

  // Empty the queued beats behind the one at the port, which must stay as
  // offered: those of the stopped write, always the newest entries, and as
  // isolation begins those of the burst under way at the port, whose packet
  // may already have been taken in full.
  logic                   isolated_q;
  logic                   iso_begin;
  logic [QUEUE_DEPTH-1:0] wq_empty;
  logic [QUEUE_DEPTH-1:0] wq_port_burst;
  logic [     BEAT_W-1:0] stop_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isolated_q <= 1'b0;
    end else begin
      isolated_q <= isolated_i;
    end
  end

  assign iso_begin  = isolated_i && !isolated_q;
  assign stop_beats = w_valid_i && w_slot_i == intake_slot_q ? w_beat_q : '0;

  // Mark the queued beats of the burst at the port
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      wq_port_burst[i] = i < 32'(wq_count_q) && (wq_last_q & QUEUE_DEPTH'((1 << i) - 1)) == '0;
    end
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      wq_empty[i] = i > 0 && i < 32'(wq_count_q)
          && ((w_stop_o && i + 32'(stop_beats) >= 32'(wq_count_q))
              || (iso_begin && wq_port_burst[i]));
    end
  end

  // Name the write at the port whose queued beats isolation clears. Every
  // entry of the burst at the port belongs to the write of entry 0.
  assign w_cleared_o      = iso_begin && wq_port_burst[1];
  assign w_cleared_slot_o = wq_slot_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_push) begin
      w_beat_q <= w_last ? '0 : w_beat_q + BEAT_W'(1);
    end
  end

  // Queue beats toward the slave, entry 0 at the port
  assign w_pop       = m_wvalid_o && m_wready_i;
  assign wq_write_at = wq_count_q - QUEUE_COUNT_W'(w_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_count_q <= '0;
      wq_last_q  <= '0;
      wq_slot_q  <= '0;
    end else begin
      wq_count_q <= wq_write_at + QUEUE_COUNT_W'(w_push);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (w_push && 32'(wq_write_at) == i) begin
          wq_last_q[i] <= w_last;
          wq_slot_q[i] <= w_slot_i;
        end else if (w_pop && i < QUEUE_DEPTH - 1) begin
          wq_last_q[i] <= wq_last_q[i+1];
          wq_slot_q[i] <= wq_slot_q[i+1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (w_push && 32'(wq_write_at) == i) begin
        wq_data_q[i] <= w_real ? req_ej_tdata_i[DATA_W-1:0] : '0;
        wq_strb_q[i] <= w_real ? req_ej_tdata_i[DATA_W+:STRB_W] : '0;
      end else if (w_pop && i < QUEUE_DEPTH - 1) begin
        wq_data_q[i] <= wq_empty[i+1] ? '0 : wq_data_q[i+1];
        wq_strb_q[i] <= wq_empty[i+1] ? '0 : wq_strb_q[i+1];
      end else if (wq_empty[i]) begin
        wq_data_q[i] <= '0;
        wq_strb_q[i] <= '0;
      end
    end
  end

  assign m_wvalid_o     = wq_count_q != '0;
  assign m_wdata_o      = wq_data_q[0];
  assign m_wstrb_o      = wq_strb_q[0];
  assign m_wlast_o      = wq_last_q[0];

  // Name the write whose last beat the slave takes
  assign w_last_taken_o = w_pop && wq_last_q[0];
  assign w_last_slot_o  = wq_slot_q[0];

  logic unused;
  assign unused = ^{header_bits, tag};

  // Check the destination of each head as it arrives
  coord_t first_dst;

  assign first_dst = coord_t'(req_ej_tdata_i[$bits(coord_t)-1:0]);

  // Keep last cycle's values for the assertions. These copies have no reset,
  // so each one equals $past of its signal in every cycle.
  logic [DATA_W-1:0] past_wdata_q;
  logic [STRB_W-1:0] past_wstrb_q;
  logic              past_wlast_q;

  always_ff @(posedge clk_i) begin
    past_wdata_q <= m_wdata_o;
    past_wstrb_q <= m_wstrb_o;
    past_wlast_q <= m_wlast_o;
  end

  // Follow the burst at the W port for the isolation check. A burst is under
  // way at isolation once a beat of it has been offered, and every beat after
  // the one offered as isolation begins must leave without strobes.
  logic w_open_q;
  logic iso_keep_q;
  logic iso_due_q;
  logic iso_keep;
  logic iso_due;

  assign iso_keep = iso_keep_q || (iso_begin && m_wvalid_o && !iso_due_q);
  assign iso_due  = iso_due_q || (iso_begin && w_open_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_open_q   <= 1'b0;
      iso_keep_q <= 1'b0;
      iso_due_q  <= 1'b0;
    end else begin
      if (w_pop) begin
        w_open_q  <= !m_wlast_o;
        iso_due_q <= (iso_due || iso_keep) && !m_wlast_o;
      end else begin
        iso_due_q <= iso_due;
      end
      iso_keep_q <= iso_keep && !w_pop;
    end
  end

  // Check that the queued beats of the burst at the port share its slot
  logic port_burst_one_slot;

  always_comb begin
    port_burst_one_slot = 1'b1;
    for (int i = 1; i < QUEUE_DEPTH; i++) begin
      if (wq_port_burst[i] && wq_slot_q[i] != wq_slot_q[0]) port_burst_one_slot = 1'b0;
    end
  end

  // Assertions
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_wvalid_o && !m_wready_i |=> m_wvalid_o && m_wdata_o === past_wdata_q
                               && m_wstrb_o === past_wstrb_q && m_wlast_o === past_wlast_q)
  else $error("bk_ni_tgt_in: W beat withdrawn or changed before WREADY");

  a_w_zero_in_isolation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_pop && iso_due && !iso_keep |-> m_wstrb_o == '0)
  else $error("bk_ni_tgt_in: W beat with strobes after isolation began within its burst");

  a_w_cleared_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_cleared_o |-> port_burst_one_slot)
  else $error("bk_ni_tgt_in: burst at the W port spans two writes");

  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_real |-> req_ej_tlast_i == w_last)
  else $error("bk_ni_tgt_in: write packet length differs from its burst");

  a_w_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_real |-> w_for_intake && w_room)
  else $error("bk_ni_tgt_in: W beat taken out of AW order or into a full queue");

  a_head_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_take && head_first |-> first_dst == coord_i)
  else $error("bk_ni_tgt_in: request for tile %h ejected here", first_dst);

  a_packet_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_end |-> req_ej_tlast_i == (tag.kind == KIND_READ))
  else $error("bk_ni_tgt_in: request packet ends at the wrong flit");

  a_slot_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_o |-> slot_room_i)
  else $error("bk_ni_tgt_in: request taken without a free slot");

endmodule
