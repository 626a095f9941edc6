// Reorder buffer with a modelled request side and a free response stream

module fv_rob
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned DATA_W     = 8,
  parameter  int unsigned FLIT_W     = 34,
  parameter  int unsigned ID_W       = 1,
  parameter  int unsigned NI_SLOTS   = 4,
  parameter  int unsigned ROB_BLOCKS = 2,
  parameter  int unsigned MAX_LEN    = 1,
  parameter  int unsigned USED_SLOTS = 4,
  parameter  bit          TIMEOUTS   = 1'b1,
  localparam int unsigned INDEX_W    = $clog2(NI_SLOTS)
) (
  input logic                      clk_i,
  // Master
  input logic                      s_bready_i,
  input logic                      s_rready_i,
  // Requests, their W beats and the engines' progress
  input logic                      alloc_valid_i,
  input logic      [  INDEX_W-1:0] alloc_slot_i,
  input ni_kind_e                  alloc_kind_i,
  input logic      [     ID_W-1:0] alloc_id_i,
  input logic      [AXI_LEN_W-1:0] alloc_len_i,
  input logic                      alloc_lock_i,
  input logic                      alloc_local_i,
  input logic                      alloc_decerr_i,
  input logic                      read_go_i,
  input logic                      read_send_i,
  input logic                      write_data_i,
  input logic                      write_send_i,
  // Response mesh and refusal echoes
  input logic                      rsp_valid_i,
  input logic      [  INDEX_W-1:0] rsp_slot_i,
  input logic                      rsp_gen_i,
  input axi_resp_e                 rsp_resp_i,
  input logic                      echo_valid_i,
  input logic      [  INDEX_W-1:0] echo_slot_i,
  input logic                      echo_gen_i,
  input logic                      echo_src_i,
  // Timer
  input logic                      tick_i,
  input logic                      paused_i,
  input logic      [          1:0] timeout_i,
  input logic                      req_disabled_i
);

  localparam int unsigned GENS = 2;
  localparam int unsigned QUEUE_W = INDEX_W + 1;

  logic started_q = 1'b0;
  logic rst_ni;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // Ports of the reorder buffer
  logic                                    s_bvalid;
  logic      [      ID_W-1:0]              s_bid;
  logic      [AXI_RESP_W-1:0]              s_bresp;
  logic                                    s_rvalid;
  logic      [      ID_W-1:0]              s_rid;
  logic      [    DATA_W-1:0]              s_rdata;
  logic      [AXI_RESP_W-1:0]              s_rresp;
  logic                                    s_rlast;
  logic                                    rsp_tvalid;
  logic                                    rsp_tready;
  logic      [    FLIT_W-1:0]              rsp_tdata;
  logic                                    rsp_tlast;
  err_resp_t                               echo;
  logic      [  NI_SLOTS-1:0]              slot_free;
  logic      [  NI_SLOTS-1:0]              slot_busy;
  logic      [  NI_SLOTS-1:0]              slot_gen;
  logic      [  NI_SLOTS-1:0]              slot_stop;
  logic      [  NI_SLOTS-1:0][  CHUNK_W:0] slot_done;
  logic                                    sent_valid;
  logic      [    SLOT_W-1:0]              sent_slot;
  logic                                    rsv_valid;
  logic                                    rsv_ready;
  logic                                    rsv_active;
  logic                                    wdone;
  logic      [    SLOT_W-1:0]              wdone_slot;
  logic      [  NI_SLOTS-1:0]              live;
  logic      [ AXI_LEN_W-1:0]              r_beat;
  logic      [   INDEX_W-1:0]              r_slot;
  logic                                    r_burst;
  logic      [   INDEX_W-1:0]              b_slot;

  // Read engine: one read at a time in allocation order, as the request side
  logic      [  NI_SLOTS-1:0][INDEX_W-1:0] read_queue_q;
  logic      [   QUEUE_W-1:0]              read_count_q;
  logic                                    read_cur_q;
  logic      [   INDEX_W-1:0]              read_slot_q;
  logic                                    read_rsv_q;
  logic                                    read_out_q;
  logic      [   INDEX_W-1:0]              read_out_slot_q;
  logic                                    read_push;
  logic                                    read_load;
  logic                                    read_advance;
  logic                                    read_have;
  logic                                    read_stopped;
  logic                                    read_sent;

  // Write engine: W data and the one chunk of each write in AW order
  logic      [  NI_SLOTS-1:0][INDEX_W-1:0] write_queue_q;
  logic      [   QUEUE_W-1:0]              write_count_q;
  logic                                    write_cur_q;
  logic      [   INDEX_W-1:0]              write_slot_q;
  logic                                    write_full_q;
  logic                                    write_push;
  logic                                    write_load;
  logic                                    write_end;
  logic                                    write_sent;
  logic                                    write_mesh;

  // Ghost state of each transaction
  logic      [  NI_SLOTS-1:0]              local_q;
  axi_resp_e [  NI_SLOTS-1:0]              local_resp_q;
  logic      [  NI_SLOTS-1:0]              lock_q;
  logic      [  NI_SLOTS-1:0]              mesh_q;
  logic      [  NI_SLOTS-1:0]              gen_q;
  logic      [  NI_SLOTS-1:0]              gen_now;
  logic      [  NI_SLOTS-1:0]              stop_q;
  logic      [  NI_SLOTS-1:0]              wdone_q;
  logic      [  NI_SLOTS-1:0]              done_q;
  logic      [  NI_SLOTS-1:0]              refused_q;
  axi_resp_e [  NI_SLOTS-1:0]              resp_q;
  logic      [  NI_SLOTS-1:0][        1:0] arrived_q;
  logic      [  NI_SLOTS-1:0]              sent_gen_q;

  // Chunks in the meshes, one at most per slot and generation
  logic      [  NI_SLOTS-1:0][   GENS-1:0] flight_q;
  ni_kind_e  [  NI_SLOTS-1:0][   GENS-1:0] flight_kind_q;
  logic      [  NI_SLOTS-1:0][   GENS-1:0] flight_len_q;

  // Response stream
  logic                                    stream_q;
  logic                                    stream_busy_q;
  logic      [   INDEX_W-1:0]              stream_slot_q;
  logic                                    stream_gen_q;
  logic                                    stream_beat_q;
  logic                                    stream_len_q;
  logic                                    stream_own_q;
  axi_resp_e                               stream_resp_q;
  ni_kind_e                                rsp_kind;
  ni_tag_t                                 rsp_tag;
  ni_tag_t                                 echo_tag;
  logic                                    head_take;
  logic                                    beat_take;
  logic                                    rsp_own;
  logic                                    echo_own;
  logic      [    DATA_W-1:0]              beat_data;

  bk_ni_rob #(
    .DATA_W    (DATA_W),
    .FLIT_W    (FLIT_W),
    .ID_W      (ID_W),
    .NI_SLOTS  (NI_SLOTS),
    .ROB_BLOCKS(ROB_BLOCKS)
  ) u_rob (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .s_bvalid_o            (s_bvalid),
    .s_bready_i            (s_bready_i),
    .s_bid_o               (s_bid),
    .s_bresp_o             (s_bresp),
    .s_rvalid_o            (s_rvalid),
    .s_rready_i            (s_rready_i),
    .s_rid_o               (s_rid),
    .s_rdata_o             (s_rdata),
    .s_rresp_o             (s_rresp),
    .s_rlast_o             (s_rlast),
    .rsp_ej_tvalid_i       (rsp_tvalid),
    .rsp_ej_tready_o       (rsp_tready),
    .rsp_ej_tdata_i        (rsp_tdata),
    .rsp_ej_tlast_i        (rsp_tlast),
    .req_err_valid_i       (echo_valid_i),
    .req_err_ready_o       (),
    .req_err_data_i        (echo),
    .slot_free_o           (slot_free),
    .slot_busy_o           (slot_busy),
    .slot_gen_o            (slot_gen),
    .slot_stop_o           (slot_stop),
    .slot_done_o           (slot_done),
    .alloc_valid_i         (alloc_valid_i),
    .alloc_slot_i          (SLOT_W'(alloc_slot_i)),
    .alloc_kind_i          (alloc_kind_i),
    .alloc_id_i            (alloc_id_i),
    .alloc_dst_i           ('0),
    .alloc_len_i           (alloc_len_i),
    .alloc_chunks_i        (alloc_local_i ? '0 : (CHUNK_W + 1)'(1)),
    .alloc_lock_i          (alloc_lock_i),
    .alloc_local_i         (alloc_local_i),
    .alloc_local_resp_i    (alloc_decerr_i ? RESP_DECERR : RESP_SLVERR),
    .sent_valid_i          (sent_valid),
    .sent_slot_i           (sent_slot),
    .rsv_valid_i           (rsv_valid),
    .rsv_ready_o           (rsv_ready),
    .rsv_slot_i            (SLOT_W'(read_slot_q)),
    .rsv_chunk_i           ('0),
    .rsv_active_i          (rsv_active),
    .rsv_active_slot_i     (SLOT_W'(read_slot_q)),
    .wdone_i               (wdone),
    .wdone_slot_i          (wdone_slot),
    .tick_i                (tick_i),
    .paused_i              (paused_i),
    .timeout_i             (16'(timeout_i)),
    .dead_insert_o         (),
    .dead_tile_o           (),
    .release_i             (1'b0),
    .release_tile_i        ('0),
    .release_pending_o     (),
    .release_waiting_o     (),
    .release_waiting_tile_o(),
    .req_inj_idle_i        (1'b1),
    .req_paused_i          (1'b0),
    .req_busy_i            (1'b0),
    .req_disabled_i        (req_disabled_i),
    .drained_o             (),
    .req_inj_hold_o        (),
    .response_o            (),
    .refusal_o             (),
    .timeout_o             (),
    .late_drop_o           (),
    .idle_o                ()
  );

  fv_rob_check #(
    .DATA_W  (DATA_W),
    .ID_W    (ID_W),
    .NI_SLOTS(NI_SLOTS)
  ) u_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s_bvalid_o    (s_bvalid),
    .s_bready_i    (s_bready_i),
    .s_bid_o       (s_bid),
    .s_rvalid_o    (s_rvalid),
    .s_rready_i    (s_rready_i),
    .s_rid_o       (s_rid),
    .s_rlast_o     (s_rlast),
    .alloc_valid_i (alloc_valid_i),
    .alloc_slot_i  (SLOT_W'(alloc_slot_i)),
    .alloc_kind_i  (alloc_kind_i),
    .alloc_id_i    (alloc_id_i),
    .alloc_len_i   (alloc_len_i),
    .slot_busy_o   (slot_busy),
    .slot_stop_o   (slot_stop),
    .slot_done_o   (slot_done),
    .alloc_chunks_i(alloc_local_i ? '0 : (CHUNK_W + 1)'(1)),
    .alloc_local_i (alloc_local_i),
    .wdone_i       (wdone),
    .wdone_slot_i  (wdone_slot),
    .live_o        (live),
    .r_beat_o      (r_beat),
    .r_slot_o      (r_slot),
    .r_burst_o     (r_burst),
    .b_slot_o      (b_slot)
  );

  // Take a read into the engine, reserve its block, then send its chunk
  assign read_push    = alloc_valid_i && alloc_kind_i == KIND_READ && !alloc_local_i;
  assign read_have    = read_rsv_q || (rsv_valid && rsv_ready);
  assign read_stopped = slot_stop[read_slot_q];
  assign read_advance = read_cur_q && read_have && (read_stopped || (read_go_i && !read_out_q));
  assign read_load    = !read_cur_q || read_advance;
  assign rsv_valid    = read_cur_q && !read_rsv_q;
  assign rsv_active   = read_cur_q && !read_rsv_q;
  assign read_sent    = read_out_q && read_send_i && !slot_stop[read_out_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q    <= '0;
      read_cur_q      <= 1'b0;
      read_slot_q     <= '0;
      read_rsv_q      <= 1'b0;
      read_out_q      <= 1'b0;
      read_out_slot_q <= '0;
    end else begin
      if (read_load) begin
        read_cur_q  <= read_count_q != '0 || read_push;
        read_slot_q <= read_count_q != '0 ? read_queue_q[0] : alloc_slot_i;
        read_rsv_q  <= 1'b0;
      end else begin
        read_rsv_q <= read_have;
      end
      if (read_load && read_count_q != '0) begin
        read_count_q <= read_count_q - QUEUE_W'(1) + QUEUE_W'(read_push);
      end else if (read_push && !(read_load && read_count_q == '0)) begin
        read_count_q <= read_count_q + QUEUE_W'(1);
      end
      if (read_advance && !read_stopped) begin
        read_out_q      <= 1'b1;
        read_out_slot_q <= read_slot_q;
      end else if (read_out_q && (read_sent || slot_stop[read_out_slot_q])) begin
        read_out_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_queue_q <= '0;
    end else begin
      if (read_load && read_count_q != '0) begin
        for (int i = 0; i < NI_SLOTS - 1; i++) read_queue_q[i] <= read_queue_q[i+1];
        if (read_push) read_queue_q[read_count_q-QUEUE_W'(1)] <= alloc_slot_i;
      end else if (read_push && !(read_load && read_count_q == '0)) begin
        read_queue_q[read_count_q] <= alloc_slot_i;
      end
    end
  end

  // Take each write's W beats in AW order, then send its chunk
  assign write_push = alloc_valid_i && alloc_kind_i == KIND_WRITE;
  assign wdone      = write_cur_q && !write_full_q && write_data_i;
  assign wdone_slot = SLOT_W'(write_slot_q);
  assign write_mesh = !local_q[write_slot_q] && !slot_stop[write_slot_q];
  assign write_sent = write_cur_q && write_full_q && write_mesh && write_send_i && !read_sent;
  assign write_end  = write_cur_q && write_full_q && (!write_mesh || write_sent);
  assign write_load = !write_cur_q || write_end;
  assign sent_valid = read_sent || write_sent;
  assign sent_slot  = SLOT_W'(read_sent ? read_out_slot_q : write_slot_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_count_q <= '0;
      write_cur_q   <= 1'b0;
      write_slot_q  <= '0;
      write_full_q  <= 1'b0;
    end else begin
      if (write_load) begin
        write_cur_q  <= write_count_q != '0 || write_push;
        write_slot_q <= write_count_q != '0 ? write_queue_q[0] : alloc_slot_i;
        write_full_q <= 1'b0;
      end else if (wdone) begin
        write_full_q <= 1'b1;
      end
      if (write_load && write_count_q != '0) begin
        write_count_q <= write_count_q - QUEUE_W'(1) + QUEUE_W'(write_push);
      end else if (write_push && !(write_load && write_count_q == '0)) begin
        write_count_q <= write_count_q + QUEUE_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_queue_q <= '0;
    end else begin
      if (write_load && write_count_q != '0) begin
        for (int i = 0; i < NI_SLOTS - 1; i++) write_queue_q[i] <= write_queue_q[i+1];
        if (write_push) write_queue_q[write_count_q-QUEUE_W'(1)] <= alloc_slot_i;
      end else if (write_push && !(write_load && write_count_q == '0)) begin
        write_queue_q[write_count_q] <= alloc_slot_i;
      end
    end
  end

  // Offer one response packet at a time for a chunk in the meshes. A read
  // packet is its head and one flit per beat. Refusal echoes take any other
  // chunk in the meshes.
  ni_kind_e  [NI_SLOTS-1:0] kind_q;
  logic      [NI_SLOTS-1:0] len_q;
  logic      [NI_SLOTS-1:0] stop_seen_q;
  logic                     offered_q;
  logic      [ INDEX_W-1:0] offered_slot_q;
  logic                     offered_gen_q;
  axi_resp_e                offered_resp_q;

  // The generation moves on in the cycle that a timeout shows
  assign gen_now = gen_q ^ (slot_stop & ~stop_seen_q);
  assign rsp_kind = flight_kind_q[rsp_slot_i][rsp_gen_i];
  assign rsp_tag = '{gen: rsp_gen_i, chunk: '0, slot: SLOT_W'(rsp_slot_i), kind: rsp_kind};
  assign echo_tag = '{
          gen: echo_gen_i,
          chunk: '0,
          slot: SLOT_W'(echo_slot_i),
          kind: flight_kind_q[echo_slot_i][echo_gen_i]
      };
  assign beat_data = {stream_slot_q, stream_gen_q, stream_beat_q, {(DATA_W - INDEX_W - 2) {1'b1}}};
  assign rsp_tvalid = rsp_valid_i;
  assign rsp_tlast = stream_busy_q ? stream_beat_q == stream_len_q : rsp_kind == KIND_WRITE;
  assign head_take = rsp_tvalid && rsp_tready && !stream_busy_q;
  assign beat_take = rsp_tvalid && rsp_tready && stream_busy_q;
  assign rsp_own = live[rsp_slot_i] && !slot_stop[rsp_slot_i] && gen_now[rsp_slot_i] == rsp_gen_i;
  assign echo_own   = live[echo_slot_i] && !slot_stop[echo_slot_i] && gen_now[echo_slot_i] == echo_gen_i;

  always_comb begin
    rsp_tdata = '0;
    if (stream_busy_q) begin
      rsp_tdata[DATA_W-1:0]         = beat_data;
      rsp_tdata[DATA_W+:AXI_RESP_W] = stream_resp_q;
    end else begin
      rsp_tdata[HEAD_W-1:0]            = tag_head('0, '0, rsp_tag, '0);
      rsp_tdata[BRESP_LSB+:AXI_RESP_W] = rsp_resp_i;
    end
    echo      = '0;
    echo.code = echo_src_i ? ERR_SRC_DISABLED : ERR_DST_DISABLED;
    echo.head = tag_head('0, '0, echo_tag, '0);
  end

  // Follow each transaction and the chunks in the meshes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q         <= '0;
      stop_seen_q   <= '0;
      flight_q      <= '0;
      stream_busy_q <= 1'b0;
      stream_beat_q <= 1'b0;
      offered_q     <= 1'b0;
    end else begin
      stop_seen_q <= slot_stop;
      gen_q       <= gen_now;
      offered_q   <= rsp_tvalid && !rsp_tready;
      if (sent_valid) begin
        flight_q[sent_slot[INDEX_W-1:0]][gen_now[sent_slot[INDEX_W-1:0]]] <= 1'b1;
      end
      if (head_take) begin
        flight_q[rsp_slot_i][rsp_gen_i] <= 1'b0;
        stream_busy_q                   <= rsp_kind == KIND_READ;
        stream_beat_q                   <= 1'b0;
      end else if (beat_take) begin
        stream_busy_q <= !rsp_tlast;
        stream_beat_q <= 1'b1;
      end
      if (echo_valid_i) flight_q[echo_slot_i][echo_gen_i] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_slot_q <= '0;
      offered_gen_q  <= '0;
      offered_resp_q <= RESP_OKAY;
      flight_kind_q  <= '0;
      flight_len_q   <= '0;
      sent_gen_q     <= '0;
      stream_slot_q  <= '0;
      stream_gen_q   <= '0;
      stream_len_q   <= '0;
      stream_own_q   <= '0;
      stream_resp_q  <= RESP_OKAY;
      kind_q         <= '0;
      len_q          <= '0;
      local_q        <= '0;
      local_resp_q   <= '0;
      lock_q         <= '0;
      wdone_q        <= '0;
      done_q         <= '0;
      refused_q      <= '0;
      arrived_q      <= '0;
      resp_q         <= '0;
    end else begin
      offered_slot_q <= rsp_slot_i;
      offered_gen_q  <= rsp_gen_i;
      offered_resp_q <= rsp_resp_i;
      if (sent_valid) begin
        flight_kind_q[sent_slot[INDEX_W-1:0]][gen_now[sent_slot[INDEX_W-1:0]]] <= kind_q[sent_slot[INDEX_W-1:0]];
        flight_len_q[sent_slot[INDEX_W-1:0]][gen_now[sent_slot[INDEX_W-1:0]]]  <= len_q[sent_slot[INDEX_W-1:0]];
        sent_gen_q[sent_slot[INDEX_W-1:0]] <= gen_now[sent_slot[INDEX_W-1:0]];
      end
      if (head_take) begin
        stream_slot_q <= rsp_slot_i;
        stream_gen_q  <= rsp_gen_i;
        stream_len_q  <= flight_len_q[rsp_slot_i][rsp_gen_i];
        stream_own_q  <= rsp_own;
        stream_resp_q <= rsp_resp_i;
      end
      for (int s = 0; s < NI_SLOTS; s++) begin
        if (alloc_valid_i && alloc_slot_i == INDEX_W'(s)) begin
          kind_q[s]       <= alloc_kind_i;
          len_q[s]        <= alloc_len_i[0];
          local_q[s]      <= alloc_local_i;
          local_resp_q[s] <= alloc_decerr_i ? RESP_DECERR : RESP_SLVERR;
          lock_q[s]       <= alloc_lock_i;
          wdone_q[s]      <= 1'b0;
          done_q[s]       <= 1'b0;
          refused_q[s]    <= 1'b0;
          arrived_q[s]    <= '0;
        end else begin
          if (wdone && write_slot_q == INDEX_W'(s)) wdone_q[s] <= 1'b1;
          if (head_take && rsp_own && rsp_slot_i == INDEX_W'(s) && rsp_kind == KIND_WRITE) begin
            done_q[s] <= 1'b1;
            resp_q[s] <= rsp_resp_i;
          end
          if (beat_take && stream_own_q && stream_slot_q == INDEX_W'(s)) begin
            arrived_q[s] <= arrived_q[s] + 2'd1;
            resp_q[s]    <= stream_resp_q;
            if (rsp_tlast) done_q[s] <= 1'b1;
          end
          if (echo_valid_i && echo_own && echo_slot_i == INDEX_W'(s)) begin
            done_q[s]    <= 1'b1;
            refused_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Keep the environment within the protocol
  always_comb begin
    if (!rst_ni) begin
      assume (!alloc_valid_i && !rsp_valid_i && !echo_valid_i);
    end else begin
      assume (!alloc_valid_i || (slot_free[alloc_slot_i] && 32'(alloc_len_i) <= MAX_LEN
              && 32'(alloc_slot_i) < USED_SLOTS));
      assume (!rsp_valid_i || stream_busy_q || flight_q[rsp_slot_i][rsp_gen_i]);
      assume (!offered_q || (rsp_valid_i && (stream_busy_q || (rsp_slot_i == offered_slot_q
              && rsp_gen_i == offered_gen_q && rsp_resp_i == offered_resp_q))));
      assume (!echo_valid_i || (flight_q[echo_slot_i][echo_gen_i]
              && !(rsp_valid_i && !stream_busy_q && rsp_slot_i == echo_slot_i
                   && rsp_gen_i == echo_gen_i)));
    end
  end

  logic [1:0] timeout_q;
  always_ff @(posedge clk_i) timeout_q <= timeout_i;
  always_comb if (rst_ni) assume (timeout_i == timeout_q && (TIMEOUTS || timeout_i == '0));

  // Answer a write after its last W beat, once its chunk completed or it
  // timed out, with the worst response
  axi_resp_e b_expect;
  axi_resp_e r_expect;
  logic      r_zero;
  logic      r_avail;
  logic      b_take;
  logic      r_take;

  assign b_take = s_bvalid && s_bready_i;
  assign r_take = s_rvalid && s_rready_i;

  always_comb begin
    b_expect = local_q[b_slot] ? local_resp_q[b_slot]
             : slot_stop[b_slot] ? RESP_SLVERR
             : refused_q[b_slot] ? RESP_DECERR
             : (!lock_q[b_slot] && resp_q[b_slot] == RESP_EXOKAY) ? RESP_OKAY : resp_q[b_slot];
    r_zero = 1'b1;
    r_avail = 1'b1;
    r_expect = RESP_OKAY;
    if (local_q[r_slot]) begin
      r_expect = local_resp_q[r_slot];
    end else if (refused_q[r_slot]) begin
      r_expect = RESP_DECERR;
    end else if (32'(arrived_q[r_slot]) > 32'(r_beat)) begin
      r_zero   = 1'b0;
      r_expect = (!lock_q[r_slot] && resp_q[r_slot] == RESP_EXOKAY) ? RESP_OKAY : resp_q[r_slot];
    end else if (slot_stop[r_slot]) begin
      r_expect = RESP_SLVERR;
    end else begin
      r_avail = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      a_rob_b_wdone : assert (!b_take || wdone_q[b_slot]);
      a_rob_b_complete : assert (!b_take || local_q[b_slot] || slot_stop[b_slot] || done_q[b_slot]);
      a_rob_b_resp : assert (!b_take || s_bresp == b_expect);
      a_rob_r_ready : assert (!r_take || r_avail);
      a_rob_r_data :
      assert (!r_take || s_rdata == (r_zero ? '0
                             : {r_slot, sent_gen_q[r_slot], r_beat[0], {(DATA_W - INDEX_W - 2) {1'b1}}}));
      a_rob_r_resp : assert (!r_take || s_rresp == r_expect);
      a_rob_gen : assert (slot_gen == gen_now);
    end
  end

  // Count the answers of each slot to show the depth that two transactions
  // per slot need
  logic [NI_SLOTS-1:0][1:0] answers_q;
  logic [NI_SLOTS-1:0]      answered_twice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answers_q <= '0;
    end else begin
      for (int s = 0; s < NI_SLOTS; s++) begin
        if (((b_take && b_slot == INDEX_W'(s)) || (r_take && s_rlast && r_slot == INDEX_W'(s)))
            && answers_q[s] != 2'd3) begin
          answers_q[s] <= answers_q[s] + 2'd1;
        end
      end
    end
  end

  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_twice
    assign answered_twice[s] = 32'(s) >= USED_SLOTS || answers_q[s] >= 2'd2;
  end

  always_comb begin
    if (rst_ni) begin
      c_rob_read : cover (r_take && s_rlast && local_q[r_slot] == 1'b0);
      c_rob_write : cover (b_take && local_q[b_slot] == 1'b0);
      c_rob_timeout : cover (r_take && s_rlast && slot_stop[r_slot]);
      c_rob_twice : cover (answered_twice == '1);
    end
  end

endmodule
