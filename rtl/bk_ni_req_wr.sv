// NI write request engine

module bk_ni_req_wr
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned DATA_W     = 256,
  parameter  int unsigned FLIT_W     = 288,
  parameter  int unsigned NI_SLOTS   = 16,
  parameter  int unsigned W_BLOCKS   = 2,
  localparam int unsigned SLOT_IDX_W = (NI_SLOTS > 1) ? $clog2(NI_SLOTS) : 1
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // AW handshakes, which open W beats
  input  logic                                  aw_accept_i,
  input  logic [      AXI_LEN_W-1:0]            aw_len_i,
  // AXI4 W channel
  input  logic                                  s_wvalid_i,
  output logic                                  s_wready_o,
  input  logic [         DATA_W-1:0]            s_wdata_i,
  input  logic [       DATA_W/8-1:0]            s_wstrb_i,
  input  logic                                  s_wlast_i,
  // Allocated writes in AW order
  input  logic                                  push_i,
  input  logic [         SLOT_W-1:0]            push_slot_i,
  input  logic [      AXI_LEN_W-1:0]            push_len_i,
  input  logic                                  push_drop_i,
  output logic                                  push_room_o,
  // Slot table of bk_ni_rob
  input  logic [       NI_SLOTS-1:0]            slot_busy_i,
  input  logic [       NI_SLOTS-1:0]            slot_stop_i,
  input  logic [       NI_SLOTS-1:0][CHUNK_W:0] slot_done_i,
  // Chunk header of the next packet
  output logic [         SLOT_W-1:0]            look_slot_o,
  output logic [        CHUNK_W-1:0]            look_chunk_o,
  input  logic [REQ_HEADER_BITS-1:0]            look_header_i,
  input  logic                                  look_rule3_i,
  // Request packets
  output logic                                  pkt_tvalid_o,
  input  logic                                  pkt_tready_i,
  output logic [         FLIT_W-1:0]            pkt_tdata_o,
  output logic                                  pkt_tlast_o,
  // First offer of a head, one per cycle across both engines
  output logic                                  head_want_o,
  input  logic                                  head_grant_i,
  output logic [         SLOT_W-1:0]            head_slot_o,
  output logic                                  wdone_o,
  output logic [         SLOT_W-1:0]            wdone_slot_o,
  output logic                                  idle_o
);

  localparam int unsigned HEAD_FLITS = req_header_flits(FLIT_W);
  localparam int unsigned BEAT_DATA_W = DATA_W + DATA_W / 8;
  localparam int unsigned BLOCK_W = $clog2(W_BLOCKS);
  localparam int unsigned RAM_DEPTH = W_BLOCKS * CHUNK_BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned USED_W = $clog2(W_BLOCKS + 1);
  localparam int unsigned COUNT_W = $clog2(NI_SLOTS + 1);
  localparam int unsigned LEFT_W = AXI_LEN_W + 1;
  localparam int unsigned SKID_DEPTH = 2;

  // Bound the W credit by every AW that can sit between the port and the end
  // of its W burst, at 256 beats each
  localparam int unsigned MAX_OPEN_AWS = NI_SLOTS + 4;
  localparam int unsigned CREDIT_W = $clog2(MAX_OPEN_AWS * 256 + 1);

  typedef struct packed {
    logic [DATA_W/8-1:0] strb;
    logic [DATA_W-1:0]   data;
  } beat_t;

  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [AXI_LEN_W-1:0] len;
    logic                 drop;
  } job_t;

  function automatic logic [BLOCK_W-1:0] next_block(input logic [BLOCK_W-1:0] block);
    return (32'(block) == W_BLOCKS - 1) ? '0 : block + BLOCK_W'(1);
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] next_ptr(input logic [SLOT_IDX_W-1:0] ptr);
    return (32'(ptr) == NI_SLOTS - 1) ? '0 : ptr + SLOT_IDX_W'(1);
  endfunction

  // Count the W beats that accepted AWs still owe
  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] credit_d;
  logic                w_accept;

  assign w_accept = s_wvalid_i && s_wready_o;

  always_comb begin
    credit_d = credit_q;
    if (aw_accept_i) begin
      credit_d = credit_d + CREDIT_W'(aw_len_i) + CREDIT_W'(1);
    end
    if (w_accept) begin
      credit_d = credit_d - CREDIT_W'(1);
    end
  end

  // Take W beats into two input registers, READY from a flop
  beat_t [SKID_DEPTH-1:0] skid_q;
  logic  [SKID_DEPTH-1:0] skid_last_q;
  logic  [           1:0] skid_count_q;
  logic  [           1:0] skid_count_d;
  logic                   wready_q;
  logic                   pop;
  beat_t                  incoming;

  assign incoming = '{strb: s_wstrb_i, data: s_wdata_i};

  always_comb begin
    skid_count_d = skid_count_q;
    if (w_accept && !pop) begin
      skid_count_d = skid_count_q + 2'd1;
    end else if (pop && !w_accept) begin
      skid_count_d = skid_count_q - 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q     <= '0;
      skid_count_q <= '0;
      wready_q     <= 1'b0;
    end else begin
      credit_q     <= credit_d;
      skid_count_q <= skid_count_d;
      wready_q     <= skid_count_d < 2'(SKID_DEPTH) && credit_d != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      skid_q[0]      <= (skid_count_q == 2'd2) ? skid_q[1] : incoming;
      skid_last_q[0] <= (skid_count_q == 2'd2) ? skid_last_q[1] : s_wlast_i;
      if (w_accept) begin
        skid_q[1]      <= incoming;
        skid_last_q[1] <= s_wlast_i;
      end
    end else if (w_accept) begin
      if (skid_count_q == 2'd0) begin
        skid_q[0]      <= incoming;
        skid_last_q[0] <= s_wlast_i;
      end else begin
        skid_q[1]      <= incoming;
        skid_last_q[1] <= s_wlast_i;
      end
    end
  end

  assign s_wready_o = wready_q;

  // Writes waiting for their W beats
  job_t [  NI_SLOTS-1:0]              queue_q;
  logic [  NI_SLOTS-1:0]              queue_drop_q;
  logic [SLOT_IDX_W-1:0]              wr_ptr_q;
  logic [SLOT_IDX_W-1:0]              rd_ptr_q;
  logic [   COUNT_W-1:0]              count_q;
  logic                               enqueue;
  logic                               dequeue;

  // Current write of the W stream
  logic                               job_valid_q;
  logic [    SLOT_W-1:0]              job_slot_q;
  logic [    LEFT_W-1:0]              job_left_q;
  logic [   CHUNK_W-1:0]              job_chunk_q;
  logic                               job_drop_q;
  logic                               job_drop_now;
  logic                               load_job;
  logic                               job_last;

  // Buffer blocks, filled and sent in ring order
  logic [   BLOCK_W-1:0]              fill_ptr_q;
  logic [    BEAT_W-1:0]              fill_beat_q;
  logic [   BLOCK_W-1:0]              send_ptr_q;
  logic [    USED_W-1:0]              used_q;
  logic                               block_open;
  logic                               store;
  logic                               chunk_end;
  logic                               block_done;
  logic                               block_free;

  logic [  W_BLOCKS-1:0][ SLOT_W-1:0] block_slot_q;
  logic [  W_BLOCKS-1:0][CHUNK_W-1:0] block_chunk_q;
  logic [  W_BLOCKS-1:0][ BEAT_W-1:0] block_last_q;
  logic [  W_BLOCKS-1:0]              block_drop_q;

  // Stop the whole write once its slot times out. The slot may be freed and
  // taken again before the beats arrive, so the stop is kept per queued write,
  // per current write and per filled block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_drop_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NI_SLOTS; entry++) begin
        if (enqueue && SLOT_IDX_W'(entry) == wr_ptr_q) begin
          queue_drop_q[entry] <= push_drop_i;
        end else begin
          queue_drop_q[entry] <= queue_drop_q[entry] ||
              slot_stop_i[queue_q[entry].slot[SLOT_IDX_W-1:0]];
        end
      end
    end
  end

  assign load_job = !job_valid_q || (pop && job_last);
  assign dequeue  = load_job && count_q != '0;
  assign enqueue  = push_i && !(load_job && count_q == '0);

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
      queue_q[wr_ptr_q] <= '{slot: push_slot_i, len: push_len_i, drop: push_drop_i};
    end
  end

  assign push_room_o  = 32'(count_q) < NI_SLOTS;

  // Fill the blocks, or drop the beats of a stopped or locally answered write
  assign job_drop_now = job_drop_q || slot_stop_i[job_slot_q[SLOT_IDX_W-1:0]];
  assign block_open   = 32'(used_q) < W_BLOCKS;
  assign pop          = skid_count_q != '0 && job_valid_q && (job_drop_now || block_open);
  assign store        = pop && !job_drop_now;
  assign job_last     = job_left_q == LEFT_W'(1);
  assign chunk_end    = fill_beat_q == '1 || job_last;
  assign block_done   = store && chunk_end;

  // Report the last beat of each write, kept or dropped, because its B may
  // not be offered before it
  assign wdone_o      = pop && job_last;
  assign wdone_slot_o = job_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_slot_q  <= '0;
      job_left_q  <= '0;
      job_chunk_q <= '0;
      job_drop_q  <= 1'b0;
    end else begin
      if (load_job) begin
        job_valid_q <= count_q != '0 || push_i;
        job_chunk_q <= '0;
        if (count_q != '0) begin
          job_slot_q <= queue_q[rd_ptr_q].slot;
          job_left_q <= LEFT_W'(queue_q[rd_ptr_q].len) + LEFT_W'(1);
          job_drop_q <= queue_drop_q[rd_ptr_q] ||
              slot_stop_i[queue_q[rd_ptr_q].slot[SLOT_IDX_W-1:0]];
        end else begin
          job_slot_q <= push_slot_i;
          job_left_q <= LEFT_W'(push_len_i) + LEFT_W'(1);
          job_drop_q <= push_drop_i;
        end
      end else begin
        if (pop) begin
          job_left_q <= job_left_q - LEFT_W'(1);
        end
        if (block_done) begin
          job_chunk_q <= job_chunk_q + CHUNK_W'(1);
        end
        job_drop_q <= job_drop_now;
      end
    end
  end

  // A dropped beat abandons the partly filled block, which the next write
  // fills again from its first beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q  <= '0;
      fill_beat_q <= '0;
    end else if (block_done) begin
      fill_ptr_q  <= next_block(fill_ptr_q);
      fill_beat_q <= '0;
    end else if (store) begin
      fill_beat_q <= fill_beat_q + BEAT_W'(1);
    end else if (pop) begin
      fill_beat_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_drop_q <= '0;
    end else begin
      for (int unsigned block = 0; block < W_BLOCKS; block++) begin
        if (block_done && BLOCK_W'(block) == fill_ptr_q) begin
          block_drop_q[block] <= 1'b0;
        end else begin
          block_drop_q[block] <= block_drop_q[block] ||
              slot_stop_i[block_slot_q[block][SLOT_IDX_W-1:0]];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_done) begin
      block_slot_q[fill_ptr_q]  <= job_slot_q;
      block_chunk_q[fill_ptr_q] <= job_chunk_q;
      block_last_q[fill_ptr_q]  <= fill_beat_q;
    end
  end

  // Send header flits from registers and beats from the buffer
  logic                       out_valid_q;
  logic                       out_data_q;
  logic [         BEAT_W-1:0] out_index_q;
  logic [         BEAT_W-1:0] out_last_beat_q;
  logic [REQ_HEADER_BITS-1:0] out_header_q;
  logic [         SLOT_W-1:0] out_slot_q;
  logic                       out_shown_q;
  logic                       out_stop_q;
  logic                       out_own_q;
  logic                       out_stopped;
  logic                       first_go;
  logic                       discard;
  logic                       handshake;
  logic                       tail;
  logic                       out_free;
  logic                       read_beat;
  logic [         BEAT_W-1:0] read_index;
  logic                       send_ready;
  logic                       send_stopped;
  logic                       rule3_ok;
  logic                       skip;
  logic                       send;
  logic [     SLOT_IDX_W-1:0] send_index;

  assign send_index = block_slot_q[send_ptr_q][SLOT_IDX_W-1:0];
  assign send_ready = used_q != '0 && !out_own_q;
  assign send_stopped = block_drop_q[send_ptr_q] || slot_stop_i[send_index];
  assign rule3_ok = !look_rule3_i || block_chunk_q[send_ptr_q] == '0 ||
      slot_done_i[send_index] == (CHUNK_W + 1)'(block_chunk_q[send_ptr_q]);
  assign skip = send_ready && send_stopped;
  assign send = send_ready && !send_stopped && rule3_ok && out_free;

  assign look_slot_o = block_slot_q[send_ptr_q];
  assign look_chunk_o = block_chunk_q[send_ptr_q];

  assign out_stopped = out_stop_q || slot_stop_i[out_slot_q[SLOT_IDX_W-1:0]];
  assign head_want_o = out_valid_q && !out_shown_q && !out_stopped;
  assign head_slot_o = out_slot_q;
  assign first_go = head_want_o && head_grant_i;
  assign discard = out_valid_q && !out_shown_q && out_stopped;
  assign pkt_tvalid_o = out_valid_q && (out_shown_q || first_go);
  assign handshake = pkt_tvalid_o && pkt_tready_i;
  assign tail = out_data_q && out_index_q == out_last_beat_q;
  assign out_free = !out_valid_q || (handshake && tail);

  // Read the next beat as the current flit leaves, so the buffer output
  // register holds the flit on offer
  always_comb begin
    read_beat  = 1'b0;
    read_index = '0;
    if (handshake) begin
      if (!out_data_q && 32'(out_index_q) == HEAD_FLITS - 1) begin
        read_beat = 1'b1;
      end else if (out_data_q && !tail) begin
        read_beat  = 1'b1;
        read_index = out_index_q + BEAT_W'(1);
      end
    end
  end

  // Free the block with its last read, or when its chunk is dropped
  assign block_free = skip || discard || (read_beat && read_index == out_last_beat_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_ptr_q <= '0;
      used_q     <= '0;
    end else begin
      if (block_free) begin
        send_ptr_q <= next_block(send_ptr_q);
      end
      if (block_done && !block_free) begin
        used_q <= used_q + USED_W'(1);
      end else if (block_free && !block_done) begin
        used_q <= used_q - USED_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q     <= 1'b0;
      out_data_q      <= 1'b0;
      out_index_q     <= '0;
      out_last_beat_q <= '0;
      out_slot_q      <= '0;
      out_shown_q     <= 1'b0;
      out_stop_q      <= 1'b0;
      out_own_q       <= 1'b0;
    end else begin
      if (send) begin
        out_valid_q     <= 1'b1;
        out_data_q      <= 1'b0;
        out_index_q     <= '0;
        out_last_beat_q <= block_last_q[send_ptr_q];
        out_slot_q      <= block_slot_q[send_ptr_q];
        out_shown_q     <= 1'b0;
        out_stop_q      <= 1'b0;
        out_own_q       <= 1'b1;
      end else begin
        if ((handshake && tail) || discard) begin
          out_valid_q <= 1'b0;
        end
        if (block_free && !skip) begin
          out_own_q <= 1'b0;
        end
        if (read_beat) begin
          out_data_q  <= 1'b1;
          out_index_q <= read_index;
        end else if (handshake) begin
          out_index_q <= out_index_q + BEAT_W'(1);
        end
        out_shown_q <= pkt_tvalid_o && !(handshake && tail);
        out_stop_q  <= out_valid_q && out_stopped;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_header_q <= look_header_i;
    end
  end

  // Write-data buffer
  logic  [RAM_ADDR_W-1:0] ram_waddr;
  logic  [RAM_ADDR_W-1:0] ram_raddr;
  beat_t                  ram_rdata;

  assign ram_waddr = {fill_ptr_q, fill_beat_q};
  assign ram_raddr = {send_ptr_q, read_index};

  bk_ram #(
    .WIDTH(BEAT_DATA_W),
    .DEPTH(RAM_DEPTH)
  ) u_buffer (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (store),
    .waddr_i(ram_waddr),
    .wdata_i(skid_q[0]),
    .re_i   (read_beat),
    .raddr_i(ram_raddr),
    .rdata_o(ram_rdata)
  );

  // Cut the header into flits
  logic [HEAD_FLITS-1:0][FLIT_W-1:0] header_flits;
  logic [    FLIT_W-1:0]             header_flit;

  assign header_flits = (HEAD_FLITS * FLIT_W)'(out_header_q);

  always_comb begin
    header_flit = header_flits[0];
    for (int unsigned flit = 1; flit < HEAD_FLITS; flit++) begin
      if (32'(out_index_q) == flit) begin
        header_flit = header_flits[flit];
      end
    end
  end

  assign pkt_tdata_o = out_data_q ? FLIT_W'(ram_rdata) : header_flit;
  assign pkt_tlast_o = tail;

  assign idle_o      = skid_count_q == '0 && used_q == '0 && fill_beat_q == '0 && !out_valid_q;

  // Assertions
  localparam int unsigned LEN_LSB = HEAD_W - HEAD_RESERVED_W - LEN_W;
  localparam int unsigned BEATS_LSB = HEAD_W + MAX_ADDR_W + MAX_ID_W;

  logic [ LEN_W-1:0] out_len;
  logic [ LEN_W-1:0] look_len;
  logic [BEAT_W-1:0] look_beats;
  logic [ LEN_W-1:0] flits_q;

  assign out_len    = out_header_q[LEN_LSB+:LEN_W];
  assign look_len   = look_header_i[LEN_LSB+:LEN_W];
  assign look_beats = look_header_i[BEATS_LSB+:BEAT_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flits_q <= '0;
    end else if (handshake) begin
      flits_q <= tail ? '0 : flits_q + LEN_W'(1);
    end
  end

  a_pkt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_tvalid_o && !pkt_tready_i |=>
      pkt_tvalid_o && $stable(
      pkt_tdata_o
  ) && $stable(
      pkt_tlast_o
  ))
  else $error("bk_ni_req_wr: packet flit changed or withdrawn before READY");

  a_pkt_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handshake && tail |->
      flits_q + LEN_W'(1) == out_len)
  else $error("bk_ni_req_wr: write packet of %0d flits, header length %0d", flits_q + 1, out_len);

  a_header_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send |->
      look_beats == block_last_q[send_ptr_q] &&
      32'(look_len) == HEAD_FLITS + 32'(block_last_q[send_ptr_q]) + 1)
  else
    $error(
        "bk_ni_req_wr: header of %0d beats for a block of %0d",
        look_beats + 1,
        block_last_q[send_ptr_q] + 1
    );

  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> skid_last_q[0] == job_last)
  else
    $error("bk_ni_req_wr: WLAST %0d with %0d beats left of the burst", skid_last_q[0], job_left_q);

  a_w_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_accept |-> credit_q != '0)
  else $error("bk_ni_req_wr: W beat taken without an accepted AW");

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q) <= MAX_OPEN_AWS * 256)
  else $error("bk_ni_req_wr: W credit overflow");

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_wvalid_i && !s_wready_o |=>
      s_wvalid_i && $stable(
      incoming
  ) && $stable(
      s_wlast_i
  ))
  else $error("bk_ni_req_wr: W beat changed or withdrawn before WREADY");

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enqueue |-> 32'(count_q) < NI_SLOTS)
  else $error("bk_ni_req_wr: write queue overflow");

  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_q) <= W_BLOCKS)
  else $error("bk_ni_req_wr: %0d blocks in use", used_q);

  a_ram_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store && read_beat |->
      ram_waddr != ram_raddr)
  else $error("bk_ni_req_wr: buffer read and write of one address in one cycle");

  a_sent_not_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_go |->
      !slot_stop_i[out_slot_q[SLOT_IDX_W-1:0]] && slot_busy_i[out_slot_q[SLOT_IDX_W-1:0]])
  else $error("bk_ni_req_wr: head offered for stopped or idle slot %0d", out_slot_q);

endmodule
