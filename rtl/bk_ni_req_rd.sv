// NI read request engine

module bk_ni_req_rd
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned FLIT_W     = 288,
  parameter  int unsigned NI_SLOTS   = 16,
  localparam int unsigned SLOT_IDX_W = (NI_SLOTS > 1) ? $clog2(NI_SLOTS) : 1
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // Allocated reads in AR order
  input  logic                                  push_i,
  input  logic [         SLOT_W-1:0]            push_slot_i,
  output logic                                  push_room_o,
  // Slot table of bk_ni_rob
  input  logic [       NI_SLOTS-1:0]            slot_busy_i,
  input  logic [       NI_SLOTS-1:0]            slot_stop_i,
  input  logic [       NI_SLOTS-1:0][CHUNK_W:0] slot_done_i,
  // Chunk header of the current read
  output logic [         SLOT_W-1:0]            look_slot_o,
  output logic [        CHUNK_W-1:0]            look_chunk_o,
  input  logic [REQ_HEADER_BITS-1:0]            look_header_i,
  input  logic [          CHUNK_W:0]            look_chunks_i,
  input  logic                                  look_rule3_i,
  // Read-data block reservation
  output logic                                  rsv_valid_o,
  input  logic                                  rsv_ready_i,
  output logic [         SLOT_W-1:0]            rsv_slot_o,
  output logic [        CHUNK_W-1:0]            rsv_chunk_o,
  output logic                                  rsv_active_o,
  output logic [         SLOT_W-1:0]            rsv_active_slot_o,
  // Request packets
  output logic                                  pkt_tvalid_o,
  input  logic                                  pkt_tready_i,
  output logic [         FLIT_W-1:0]            pkt_tdata_o,
  output logic                                  pkt_tlast_o,
  // First offer of a head, one per cycle across both engines
  output logic                                  head_want_o,
  input  logic                                  head_grant_i,
  output logic [         SLOT_W-1:0]            head_slot_o,
  output logic                                  idle_o
);

  localparam int unsigned HEAD_FLITS = req_header_flits(FLIT_W);
  localparam int unsigned HEAD_IDX_W = (HEAD_FLITS > 1) ? $clog2(HEAD_FLITS) : 1;
  localparam int unsigned COUNT_W = $clog2(NI_SLOTS + 1);

  // Reads waiting for the engine
  logic [       NI_SLOTS-1:0][SLOT_W-1:0] queue_q;
  logic [       NI_SLOTS-1:0]             queue_stop_q;
  logic [     SLOT_IDX_W-1:0]             wr_ptr_q;
  logic [     SLOT_IDX_W-1:0]             rd_ptr_q;
  logic [        COUNT_W-1:0]             count_q;
  logic                                   enqueue;
  logic                                   dequeue;
  logic                                   head_stopped;

  // Current read
  logic                                   cur_valid_q;
  logic [         SLOT_W-1:0]             cur_slot_q;
  logic [        CHUNK_W-1:0]             chunk_q;
  logic                                   reserved_q;
  logic [     SLOT_IDX_W-1:0]             cur_index;
  logic                                   granted;
  logic                                   have;
  logic                                   stopped;
  logic                                   rule3_ok;
  logic                                   last_chunk;
  logic                                   advance;
  logic                                   send;
  logic                                   next_job;
  logic                                   load_job;

  // Packet output
  logic                                   out_valid_q;
  logic [     HEAD_IDX_W-1:0]             out_flit_q;
  logic [REQ_HEADER_BITS-1:0]             out_header_q;
  logic [         SLOT_W-1:0]             out_slot_q;
  logic                                   out_shown_q;
  logic                                   out_stop_q;
  logic                                   out_stopped;
  logic                                   first_go;
  logic                                   discard;
  logic                                   handshake;
  logic                                   out_last;
  logic                                   out_free;

  function automatic logic [SLOT_IDX_W-1:0] next_ptr(input logic [SLOT_IDX_W-1:0] ptr);
    return (32'(ptr) == NI_SLOTS - 1) ? '0 : ptr + SLOT_IDX_W'(1);
  endfunction

  // Reserve and send the chunks of the current read
  assign cur_index = cur_slot_q[SLOT_IDX_W-1:0];
  assign granted = rsv_valid_o && rsv_ready_i;
  assign have = reserved_q || granted;
  assign stopped = slot_stop_i[cur_index];
  assign rule3_ok    = !look_rule3_i || chunk_q == '0 ||
      slot_done_i[cur_index] == (CHUNK_W + 1)'(chunk_q);
  assign last_chunk = (CHUNK_W + 1)'(chunk_q) == look_chunks_i - (CHUNK_W + 1)'(1);

  // A read leaves the engine in the first cycle its slot shows stopped, with
  // its remaining chunks neither reserved nor sent. A reservation on offer in
  // that cycle is granted at once by the response side, which records no
  // block for a stopped slot. The slot stays stopped until its answer has
  // left, so the current read never outlives its slot.
  assign advance = cur_valid_q && (stopped || (have && rule3_ok && out_free));
  assign send = advance && !stopped;

  // Take the next read from the queue, or straight from the allocation. A
  // queued read whose slot stopped while it waited may have been answered,
  // and its slot freed and taken again: it leaves the queue without becoming
  // the current read.
  assign load_job = !cur_valid_q || (advance && (last_chunk || stopped));
  assign next_job = count_q != '0 || push_i;
  assign dequeue = load_job && count_q != '0;
  assign enqueue = push_i && !(load_job && count_q == '0);
  assign head_stopped = count_q != '0 && queue_stop_q[rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_slot_q  <= '0;
      chunk_q     <= '0;
      reserved_q  <= 1'b0;
    end else begin
      if (load_job) begin
        cur_valid_q <= next_job && !head_stopped;
        cur_slot_q  <= (count_q != '0) ? queue_q[rd_ptr_q] : push_slot_i;
        chunk_q     <= '0;
        reserved_q  <= 1'b0;
      end else if (advance) begin
        chunk_q    <= chunk_q + CHUNK_W'(1);
        reserved_q <= 1'b0;
      end else begin
        reserved_q <= have;
      end
    end
  end

  // Stop a queued read once its slot stops. The slot is answered and freed
  // only after it has shown stopped for a cycle, so the mark is kept before
  // the slot can be taken again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_stop_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NI_SLOTS; entry++) begin
        if (enqueue && SLOT_IDX_W'(entry) == wr_ptr_q) begin
          queue_stop_q[entry] <= 1'b0;
        end else begin
          queue_stop_q[entry] <= queue_stop_q[entry] || slot_stop_i[queue_q[entry][SLOT_IDX_W-1:0]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (enqueue) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (dequeue) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (enqueue && !dequeue) begin
        count_q <= count_q + COUNT_W'(1);
      end else if (dequeue && !enqueue) begin
        count_q <= count_q - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue) begin
      queue_q[wr_ptr_q] <= push_slot_i;
    end
  end

  // A stopped read keeps its entry until the engine reaches it, while its
  // slot may be freed and taken by a new read, so the queue can fill
  assign push_room_o       = 32'(count_q) < NI_SLOTS;

  assign look_slot_o       = cur_slot_q;
  assign look_chunk_o      = chunk_q;

  assign rsv_valid_o       = cur_valid_q && !reserved_q;
  assign rsv_slot_o        = cur_slot_q;
  assign rsv_chunk_o       = chunk_q;
  assign rsv_active_o      = cur_valid_q && !(reserved_q && last_chunk);
  assign rsv_active_slot_o = cur_slot_q;

  // Hold the packet until its tail leaves
  assign out_stopped       = out_stop_q || slot_stop_i[out_slot_q[SLOT_IDX_W-1:0]];
  assign head_want_o       = out_valid_q && !out_shown_q && !out_stopped;
  assign head_slot_o       = out_slot_q;
  assign first_go          = head_want_o && head_grant_i;
  assign discard           = out_valid_q && !out_shown_q && out_stopped;
  assign pkt_tvalid_o      = out_valid_q && (out_shown_q || first_go);
  assign handshake         = pkt_tvalid_o && pkt_tready_i;
  assign out_last          = 32'(out_flit_q) == HEAD_FLITS - 1;
  assign out_free          = !out_valid_q || (handshake && out_last) || discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_flit_q  <= '0;
      out_slot_q  <= '0;
      out_shown_q <= 1'b0;
      out_stop_q  <= 1'b0;
    end else begin
      if (send) begin
        out_valid_q <= 1'b1;
        out_flit_q  <= '0;
        out_slot_q  <= cur_slot_q;
        out_shown_q <= 1'b0;
        out_stop_q  <= 1'b0;
      end else begin
        if ((handshake && out_last) || discard) begin
          out_valid_q <= 1'b0;
        end
        if (handshake) begin
          out_flit_q <= out_last ? '0 : out_flit_q + HEAD_IDX_W'(1);
        end
        out_shown_q <= pkt_tvalid_o && !(handshake && out_last);
        out_stop_q  <= out_valid_q && out_stopped;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_header_q <= look_header_i;
    end
  end

  // Cut the header into flits
  logic [HEAD_FLITS-1:0][FLIT_W-1:0] header_flits;

  assign header_flits = (HEAD_FLITS * FLIT_W)'(out_header_q);

  always_comb begin
    pkt_tdata_o = header_flits[0];
    for (int unsigned flit = 1; flit < HEAD_FLITS; flit++) begin
      if (32'(out_flit_q) == flit) begin
        pkt_tdata_o = header_flits[flit];
      end
    end
  end

  assign pkt_tlast_o = out_last;

  assign idle_o      = !cur_valid_q && count_q == '0 && !out_valid_q;

  // Assertions
  localparam int unsigned LEN_LSB = HEAD_W - HEAD_RESERVED_W - LEN_W;

  logic [LEN_W-1:0] out_len;

  assign out_len = out_header_q[LEN_LSB+:LEN_W];

  a_pkt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_tvalid_o && !pkt_tready_i |=>
      pkt_tvalid_o && $stable(
      pkt_tdata_o
  ) && $stable(
      pkt_tlast_o
  ))
  else $error("bk_ni_req_rd: packet flit changed or withdrawn before READY");

  a_rsv_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsv_valid_o && !rsv_ready_i |=>
      rsv_valid_o && $stable(
      rsv_slot_o
  ) && $stable(
      rsv_chunk_o
  ))
  else $error("bk_ni_req_rd: reservation changed or withdrawn before READY");

  a_rsv_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsv_valid_o |-> slot_busy_i[cur_index])
  else $error("bk_ni_req_rd: reservation for slot %0d, which holds no transaction", cur_slot_q);

  a_chunks_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_valid_q |->
      look_chunks_i >= (CHUNK_W + 1)'(1) && look_chunks_i <= (CHUNK_W + 1)'(MAX_CHUNKS) &&
      (CHUNK_W + 1)'(chunk_q) < look_chunks_i)
  else $error("bk_ni_req_rd: chunk %0d of %0d", chunk_q, look_chunks_i);

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enqueue |-> 32'(count_q) < NI_SLOTS)
  else $error("bk_ni_req_rd: read queue overflow");

  a_sent_not_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_go |->
      !slot_stop_i[out_slot_q[SLOT_IDX_W-1:0]] && slot_busy_i[out_slot_q[SLOT_IDX_W-1:0]])
  else $error("bk_ni_req_rd: head offered for stopped or idle slot %0d", out_slot_q);

  a_pkt_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_tvalid_o |->
      32'(out_len) == HEAD_FLITS && 32'(out_flit_q) < HEAD_FLITS)
  else $error("bk_ni_req_rd: read packet of length %0d, %0d header flits", out_len, HEAD_FLITS);

  // Follow, for the checks only, whether the slot of each queued, current and
  // output read has been idle since the read was allocated. Such a slot no
  // longer holds that read, whatever its generation.
  logic [NI_SLOTS-1:0] queue_gone_q;
  logic                cur_gone_q;
  logic                out_gone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_gone_q <= '0;
      cur_gone_q   <= 1'b0;
      out_gone_q   <= 1'b0;
    end else begin
      for (int unsigned entry = 0; entry < NI_SLOTS; entry++) begin
        if (enqueue && SLOT_IDX_W'(entry) == wr_ptr_q) begin
          queue_gone_q[entry] <= 1'b0;
        end else begin
          queue_gone_q[entry] <= queue_gone_q[entry] ||
              !slot_busy_i[queue_q[entry][SLOT_IDX_W-1:0]];
        end
      end
      if (load_job) begin
        cur_gone_q <= count_q != '0 && (queue_gone_q[rd_ptr_q] ||
            !slot_busy_i[queue_q[rd_ptr_q][SLOT_IDX_W-1:0]]);
      end else begin
        cur_gone_q <= cur_gone_q || !slot_busy_i[cur_index];
      end
      if (send) begin
        out_gone_q <= cur_gone_q || !slot_busy_i[cur_index];
      end else begin
        out_gone_q <= out_gone_q || !slot_busy_i[out_slot_q[SLOT_IDX_W-1:0]];
      end
    end
  end

  a_queue_gone_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dequeue |->
      queue_stop_q[rd_ptr_q] || !queue_gone_q[rd_ptr_q])
  else $error("bk_ni_req_rd: queued read of slot %0d freed without a stop", queue_q[rd_ptr_q]);

  a_rsv_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsv_valid_o |->
      !cur_gone_q && slot_busy_i[cur_index])
  else $error("bk_ni_req_rd: reservation for slot %0d, which no longer holds the read", cur_slot_q);

  a_send_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |->
      !cur_gone_q && slot_busy_i[cur_index] && !slot_stop_i[cur_index])
  else $error("bk_ni_req_rd: chunk of slot %0d, which no longer holds a live read", cur_slot_q);

  a_head_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_go |->
      !out_gone_q && slot_busy_i[out_slot_q[SLOT_IDX_W-1:0]] &&
      !slot_stop_i[out_slot_q[SLOT_IDX_W-1:0]])
  else $error("bk_ni_req_rd: head of slot %0d, which no longer holds a live read", out_slot_q);

endmodule
