// NI response side and reorder buffer

module bk_ni_rob
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned FLIT_W     = 288,
  parameter int unsigned ID_W       = 6,
  parameter int unsigned NI_SLOTS   = 16,
  parameter int unsigned ROB_BLOCKS = 16
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  // AXI4 slave port (from the tile's master)
  output logic                                    s_bvalid_o,
  input  logic                                    s_bready_i,
  output logic      [        ID_W-1:0]            s_bid_o,
  output logic      [  AXI_RESP_W-1:0]            s_bresp_o,
  output logic                                    s_rvalid_o,
  input  logic                                    s_rready_i,
  output logic      [        ID_W-1:0]            s_rid_o,
  output logic      [      DATA_W-1:0]            s_rdata_o,
  output logic      [  AXI_RESP_W-1:0]            s_rresp_o,
  output logic                                    s_rlast_o,
  // Responses from the response mesh and refusal echoes from the request mesh
  input  logic                                    rsp_ej_tvalid_i,
  output logic                                    rsp_ej_tready_o,
  input  logic      [      FLIT_W-1:0]            rsp_ej_tdata_i,
  input  logic                                    rsp_ej_tlast_i,
  input  logic                                    req_err_valid_i,
  output logic                                    req_err_ready_o,
  input  err_resp_t                               req_err_data_i,
  // Slot table toward bk_ni_req
  output logic      [    NI_SLOTS-1:0]            slot_free_o,
  output logic      [    NI_SLOTS-1:0]            slot_busy_o,
  output logic      [    NI_SLOTS-1:0]            slot_gen_o,
  output logic      [    NI_SLOTS-1:0]            slot_stop_o,
  output logic      [    NI_SLOTS-1:0][CHUNK_W:0] slot_done_o,
  input  logic                                    alloc_valid_i,
  input  logic      [      SLOT_W-1:0]            alloc_slot_i,
  input  ni_kind_e                                alloc_kind_i,
  input  logic      [        ID_W-1:0]            alloc_id_i,
  input  coord_t                                  alloc_dst_i,
  input  logic      [   AXI_LEN_W-1:0]            alloc_len_i,
  input  logic      [       CHUNK_W:0]            alloc_chunks_i,
  input  logic                                    alloc_lock_i,
  input  logic                                    alloc_local_i,
  input  axi_resp_e                               alloc_local_resp_i,
  input  logic                                    sent_valid_i,
  input  logic      [      SLOT_W-1:0]            sent_slot_i,
  input  logic                                    rsv_valid_i,
  output logic                                    rsv_ready_o,
  input  logic      [      SLOT_W-1:0]            rsv_slot_i,
  input  logic      [     CHUNK_W-1:0]            rsv_chunk_i,
  input  logic                                    rsv_active_i,
  input  logic      [      SLOT_W-1:0]            rsv_active_slot_i,
  input  logic                                    wdone_i,
  input  logic      [      SLOT_W-1:0]            wdone_slot_i,
  // Timeouts and the dead list
  input  logic                                    tick_i,
  input  logic                                    paused_i,
  input  logic      [            15:0]            timeout_i,
  output logic                                    dead_insert_o,
  output coord_t                                  dead_tile_o,
  input  logic                                    release_i,
  input  coord_t                                  release_tile_i,
  output logic                                    release_pending_o,
  output logic      [DEAD_ENTRIES-1:0]            release_waiting_o,
  output coord_t    [DEAD_ENTRIES-1:0]            release_waiting_tile_o,
  // Request injection state, for a release
  input  logic                                    req_inj_idle_i,
  input  logic                                    req_paused_i,
  input  logic                                    req_busy_i,
  input  logic                                    req_disabled_i,
  output logic                                    drained_o,
  output logic                                    req_inj_hold_o,
  output logic                                    response_o,
  output logic                                    refusal_o,
  output logic                                    timeout_o,
  output logic                                    late_drop_o,
  output logic                                    idle_o
);

  localparam int unsigned INDEX_W = (NI_SLOTS > 1) ? $clog2(NI_SLOTS) : 1;
  localparam int unsigned BLOCK_W = (ROB_BLOCKS > 1) ? $clog2(ROB_BLOCKS) : 1;
  localparam int unsigned COUNT_W = CHUNK_W + 1;
  localparam int unsigned RAM_W = DATA_W + AXI_RESP_W;
  localparam int unsigned RAM_ADDR_W = BLOCK_W + BEAT_W;
  localparam int unsigned PENDING_W = SLOT_W + 1;
  localparam logic [ROB_BLOCKS-1:0] LOWEST_BLOCK = {{(ROB_BLOCKS - 1) {1'b0}}, 1'b1};

  if (NI_SLOTS < 4 || NI_SLOTS > MAX_NI_SLOTS) begin : g_bad_slots
    $error("bk_ni_rob: NI_SLOTS %0d outside 4..%0d", NI_SLOTS, MAX_NI_SLOTS);
  end
  if (ROB_BLOCKS < 2 || ROB_BLOCKS > 32) begin : g_bad_blocks
    $error("bk_ni_rob: ROB_BLOCKS %0d outside 2..32", ROB_BLOCKS);
  end
  if (FLIT_W < DATA_W + AXI_RESP_W || FLIT_W < HEAD_W + AXI_RESP_W) begin : g_bad_flit
    $error("bk_ni_rob: FLIT_W %0d too narrow for DATA_W %0d", FLIT_W, DATA_W);
  end

  // Slot table
  logic      [  NI_SLOTS-1:0]                live_q;
  ni_kind_e  [  NI_SLOTS-1:0]                kind_q;
  logic      [  NI_SLOTS-1:0][     ID_W-1:0] id_q;
  coord_t    [  NI_SLOTS-1:0]                dst_q;
  logic      [  NI_SLOTS-1:0][AXI_LEN_W-1:0] len_q;
  logic      [  NI_SLOTS-1:0]                lock_q;
  logic      [  NI_SLOTS-1:0]                local_q;
  logic      [  NI_SLOTS-1:0]                wdone_q;
  logic      [  NI_SLOTS-1:0]                early_q;
  logic      [  NI_SLOTS-1:0]                owing;
  logic      [  NI_SLOTS-1:0]                wdone_hit;
  axi_resp_e [  NI_SLOTS-1:0]                local_resp_q;
  logic      [  NI_SLOTS-1:0][  COUNT_W-1:0] total_q;
  logic      [  NI_SLOTS-1:0][  COUNT_W-1:0] sent_q;
  logic      [  NI_SLOTS-1:0][  COUNT_W-1:0] done_q;
  logic      [  NI_SLOTS-1:0][  COUNT_W-1:0] rsv_q;
  logic      [  NI_SLOTS-1:0]                open_q;
  axi_resp_e [  NI_SLOTS-1:0]                resp_q;
  logic      [  NI_SLOTS-1:0]                gen;
  logic      [  NI_SLOTS-1:0]                timed_out_q;
  logic      [  NI_SLOTS-1:0]                picked_q;
  logic      [  NI_SLOTS-1:0][ NI_SLOTS-1:0] dep_q;

  // Block records
  logic      [ROB_BLOCKS-1:0]                blk_valid_q;
  logic      [ROB_BLOCKS-1:0][  INDEX_W-1:0] blk_slot_q;
  logic      [ROB_BLOCKS-1:0][  CHUNK_W-1:0] blk_chunk_q;
  logic      [ROB_BLOCKS-1:0][  COUNT_W-1:0] blk_arrived_q;
  logic      [ROB_BLOCKS-1:0]                blk_refused_q;

  // Intake of a read-data packet
  logic                                      in_busy_q;
  logic                                      in_own_q;
  logic      [   INDEX_W-1:0]                in_slot_q;
  logic      [   BLOCK_W-1:0]                in_block_q;
  logic      [    BEAT_W-1:0]                in_beat_q;
  logic      [    BEAT_W-1:0]                in_end_q;
  logic                                      in_lock_q;

  // Per-slot events of this cycle
  logic      [  NI_SLOTS-1:0]                alloc_hit;
  logic      [  NI_SLOTS-1:0]                sent_hit;
  logic      [  NI_SLOTS-1:0]                rsv_hit;
  logic      [  NI_SLOTS-1:0]                done_hit;
  logic      [  NI_SLOTS-1:0]                open_hit;
  logic      [  NI_SLOTS-1:0]                progress;
  logic      [  NI_SLOTS-1:0]                expire;
  logic      [  NI_SLOTS-1:0]                free_hit;
  logic      [  NI_SLOTS-1:0]                ready;
  logic      [  NI_SLOTS-1:0]                cand;
  logic      [  NI_SLOTS-1:0]                is_write;

  // Completion intake
  ni_tag_t                                   echo_tag;
  head_t                                     flit_head;
  ni_tag_t                                   head_tag_in;
  logic                                      echo_take;
  logic                                      flit_take;
  logic                                      head_take;
  logic                                      beat_take;
  logic                                      arrival;
  ni_tag_t                                   arr_tag;
  logic      [   INDEX_W-1:0]                arr_slot;
  logic                                      arr_own;
  logic                                      arr_late;
  logic                                      arr_write;
  axi_resp_e                                 arr_resp;
  logic                                      tail_own;
  logic                                      done_valid;
  logic      [   INDEX_W-1:0]                done_slot;
  logic      [ROB_BLOCKS-1:0]                arr_match;
  logic      [   BLOCK_W-1:0]                arr_block;
  logic      [   COUNT_W-1:0]                arr_chunk_end;
  axi_resp_e                                 beat_resp;

  // Reservation
  logic      [ROB_BLOCKS-1:0]                blk_empty;
  logic      [ROB_BLOCKS-1:0]                blk_first;
  logic                                      rsv_grant;
  logic                                      rsv_record;
  logic      [   INDEX_W-1:0]                rsv_index;
  logic      [   INDEX_W-1:0]                alloc_index;
  logic      [   INDEX_W-1:0]                sent_index;
  logic      [   INDEX_W-1:0]                active_index;

  // Answer pick and delivery
  logic      [  NI_SLOTS-1:0]                pick_b;
  logic      [  NI_SLOTS-1:0]                pick_r;
  logic                                      b_valid;
  logic      [   INDEX_W-1:0]                b_slot;
  logic                                      b_take;
  logic      [      ID_W-1:0]                b_id_q;
  axi_resp_e                                 b_resp_q;
  logic      [      ID_W-1:0]                b_id_next;
  axi_resp_e                                 b_resp_next;
  logic                                      r_pick_valid;
  logic      [   INDEX_W-1:0]                r_pick_slot;
  logic                                      r_take;
  logic      [  NI_SLOTS-1:0]                r_busy;
  logic                                      r_blk_free;
  logic      [   BLOCK_W-1:0]                r_blk_index;
  logic                                      r_done;
  logic      [   INDEX_W-1:0]                r_done_slot;
  logic                                      ram_we;
  logic      [RAM_ADDR_W-1:0]                ram_waddr;
  logic      [     RAM_W-1:0]                ram_wdata;

  // Timeouts and event pulses
  logic      [  NI_SLOTS-1:0]                waiting;
  logic      [  NI_SLOTS-1:0][  COUNT_W-1:0] unanswered;
  logic      [  NI_SLOTS-1:0]                owes;
  logic      [  NI_SLOTS-1:0]                reporting;
  logic                                      release_safe;
  logic      [ PENDING_W-1:0]                resp_pending_q;
  logic      [ PENDING_W-1:0]                resp_pending_d;
  logic      [           1:0]                resp_now;
  logic                                      response_q;
  logic                                      refusal_q;
  logic                                      late_drop_q;

  assign alloc_index = alloc_slot_i[INDEX_W-1:0];
  assign sent_index = sent_slot_i[INDEX_W-1:0];
  assign rsv_index = rsv_slot_i[INDEX_W-1:0];
  assign active_index = rsv_active_slot_i[INDEX_W-1:0];

  // Decode the echo and the ejected flit, the echo first
  assign echo_tag = head_tag(req_err_data_i.head);
  assign flit_head = head_t'(rsp_ej_tdata_i[HEAD_W-1:0]);
  assign head_tag_in = head_tag(flit_head);
  assign req_err_ready_o = 1'b1;
  assign rsp_ej_tready_o = !req_err_valid_i;
  assign echo_take = req_err_valid_i;
  assign flit_take = rsp_ej_tvalid_i && !req_err_valid_i;
  assign head_take = flit_take && !in_busy_q;
  assign beat_take = flit_take && in_busy_q;

  // Classify a head or an echo by the slot's generation
  assign arrival = echo_take || head_take;
  assign arr_tag = echo_take ? echo_tag : head_tag_in;
  assign arr_slot = arr_tag.slot[INDEX_W-1:0];
  assign arr_own = arrival && live_q[arr_slot] && !timed_out_q[arr_slot]
                && gen[arr_slot] == arr_tag.gen;
  assign arr_late = arrival && !arr_own;
  assign arr_write = arr_tag.kind == KIND_WRITE;
  assign arr_resp = echo_take ? RESP_DECERR : axi_resp_e'(rsp_ej_tdata_i[BRESP_LSB+:AXI_RESP_W]);

  // Find the block of an arriving read chunk
  for (genvar b = 0; b < ROB_BLOCKS; b++) begin : g_arr_match
    assign arr_match[b] = blk_valid_q[b] && blk_slot_q[b] == arr_slot
                       && blk_chunk_q[b] == arr_tag.chunk;
  end

  always_comb begin
    arr_block = '0;
    for (int b = 0; b < ROB_BLOCKS; b++) begin
      if (arr_match[b]) arr_block = BLOCK_W'(b);
    end
  end

  // Last beat index of the arriving chunk
  assign arr_chunk_end = (COUNT_W'(arr_tag.chunk) == total_q[arr_slot] - COUNT_W'(1))
                       ? COUNT_W'(len_q[arr_slot][BEAT_W-1:0]) : COUNT_W'(CHUNK_BEATS - 1);

  // A chunk completes at a write head, an echo or the tail of a read packet
  assign tail_own = beat_take && in_own_q && rsp_ej_tlast_i;
  assign done_valid = (arr_own && (echo_take || arr_write)) || tail_own;
  assign done_slot = tail_own ? in_slot_q : arr_slot;

  // Track the read packet in the intake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_busy_q  <= 1'b0;
      in_own_q   <= 1'b0;
      in_slot_q  <= '0;
      in_block_q <= '0;
      in_beat_q  <= '0;
      in_end_q   <= '0;
      in_lock_q  <= 1'b0;
    end else if (head_take) begin
      in_busy_q  <= !arr_write;
      in_own_q   <= arr_own;
      in_slot_q  <= arr_slot;
      in_block_q <= arr_block;
      in_beat_q  <= '0;
      in_end_q   <= arr_chunk_end[BEAT_W-1:0];
      in_lock_q  <= lock_q[arr_slot];
    end else if (beat_take) begin
      in_busy_q <= !rsp_ej_tlast_i;
      in_beat_q <= in_beat_q + BEAT_W'(1);
    end
  end

  // Write read data into the chunk's block. EXOKAY is passed only for an
  // exclusive read.
  assign beat_resp = (!in_lock_q && rsp_ej_tdata_i[DATA_W+:AXI_RESP_W] == RESP_EXOKAY)
                   ? RESP_OKAY : axi_resp_e'(rsp_ej_tdata_i[DATA_W+:AXI_RESP_W]);
  assign ram_we = beat_take && in_own_q;
  assign ram_waddr = {in_block_q, in_beat_q};
  assign ram_wdata = {beat_resp, rsp_ej_tdata_i[DATA_W-1:0]};

  // Reserve the lowest free block
  assign blk_empty = ~blk_valid_q;
  assign blk_first = blk_empty & ~(blk_empty - LOWEST_BLOCK);
  assign rsv_grant = rsv_valid_i && rsv_ready_o;

  // Grant a reservation for a timed-out read at once and record nothing. Its
  // delivery may already have passed the chunk, and waiting for a block could
  // outlast the slot.
  assign rsv_ready_o = |blk_empty || (rsv_valid_i && timed_out_q[rsv_index]);
  assign rsv_record = rsv_grant && !timed_out_q[rsv_index];

  // Update the block records
  for (genvar b = 0; b < ROB_BLOCKS; b++) begin : g_block
    logic take;
    logic free;
    logic refuse;
    logic beat;

    assign take   = rsv_record && blk_first[b];
    assign free   = r_blk_free && r_blk_index == BLOCK_W'(b);
    assign refuse = echo_take && arr_own && !arr_write && arr_match[b];
    assign beat   = ram_we && in_block_q == BLOCK_W'(b);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        blk_valid_q[b]   <= 1'b0;
        blk_slot_q[b]    <= '0;
        blk_chunk_q[b]   <= '0;
        blk_arrived_q[b] <= '0;
        blk_refused_q[b] <= 1'b0;
      end else if (take) begin
        blk_valid_q[b]   <= 1'b1;
        blk_slot_q[b]    <= rsv_index;
        blk_chunk_q[b]   <= rsv_chunk_i;
        blk_arrived_q[b] <= '0;
        blk_refused_q[b] <= 1'b0;
      end else begin
        if (free) blk_valid_q[b] <= 1'b0;
        if (refuse) blk_refused_q[b] <= 1'b1;
        if (beat) blk_arrived_q[b] <= blk_arrived_q[b] + COUNT_W'(1);
      end
    end
  end

  // Decode the slot events of this cycle
  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_event
    assign alloc_hit[s] = alloc_valid_i && alloc_index == INDEX_W'(s);
    assign sent_hit[s] = sent_valid_i && sent_index == INDEX_W'(s);
    assign rsv_hit[s] = rsv_record && rsv_index == INDEX_W'(s);
    assign done_hit[s] = done_valid && done_slot == INDEX_W'(s);
    assign open_hit[s] = arr_own && !arr_write && arr_tag.chunk == '0 && arr_slot == INDEX_W'(s);
    assign free_hit[s] = (b_take && b_slot == INDEX_W'(s)) || (r_done && r_done_slot == INDEX_W'(s));
    assign is_write[s] = kind_q[s] == KIND_WRITE;

    // Restart the timer at allocation, a chunk sent or an own completion. A
    // read packet of the slot counts from head to tail, so that a timeout
    // never meets a chunk half written.
    assign progress[s] = alloc_hit[s] || sent_hit[s] || (arr_own && arr_slot == INDEX_W'(s))
                      || (in_busy_q && in_own_q && in_slot_q == INDEX_W'(s));
  end

  // Update the slot table
  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_slot
    assign wdone_hit[s] = wdone_i && wdone_slot_i == SLOT_W'(s);

    // Mark a transaction that sent a chunk while the tile was enabled in the
    // request mesh. Chunks sent later are refused at the tile's own ingress,
    // so a retirement need not wait for them, and a master that keeps issuing
    // cannot hold the retirement off.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        early_q[s] <= 1'b0;
      end else if (alloc_hit[s]) begin
        early_q[s] <= 1'b0;
      end else if (sent_hit[s] && !req_disabled_i) begin
        early_q[s] <= 1'b1;
      end
    end

    assign owing[s] = early_q[s] && live_q[s] && !timed_out_q[s] && done_q[s] != sent_q[s];

    // Track the last W beat of a write, which may come in the cycle of its
    // allocation at the earliest
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wdone_q[s] <= 1'b0;
      end else if (alloc_hit[s]) begin
        wdone_q[s] <= wdone_hit[s];
      end else if (wdone_hit[s]) begin
        wdone_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q[s]       <= 1'b0;
        kind_q[s]       <= KIND_READ;
        id_q[s]         <= '0;
        dst_q[s]        <= '0;
        len_q[s]        <= '0;
        lock_q[s]       <= 1'b0;
        local_q[s]      <= 1'b0;
        local_resp_q[s] <= RESP_OKAY;
        total_q[s]      <= '0;
        sent_q[s]       <= '0;
        done_q[s]       <= '0;
        rsv_q[s]        <= '0;
        open_q[s]       <= 1'b0;
        resp_q[s]       <= RESP_OKAY;
        timed_out_q[s]  <= 1'b0;
        picked_q[s]     <= 1'b0;
      end else if (alloc_hit[s]) begin
        live_q[s]       <= 1'b1;
        kind_q[s]       <= alloc_kind_i;
        id_q[s]         <= alloc_id_i;
        dst_q[s]        <= alloc_dst_i;
        len_q[s]        <= alloc_len_i;
        lock_q[s]       <= alloc_lock_i;
        local_q[s]      <= alloc_local_i;
        local_resp_q[s] <= alloc_local_resp_i;
        total_q[s]      <= alloc_chunks_i;
        sent_q[s]       <= '0;
        done_q[s]       <= '0;
        rsv_q[s]        <= '0;
        open_q[s]       <= 1'b0;
        resp_q[s]       <= alloc_lock_i ? RESP_EXOKAY : RESP_OKAY;
        timed_out_q[s]  <= 1'b0;
        picked_q[s]     <= 1'b0;
      end else if (free_hit[s]) begin
        live_q[s]      <= 1'b0;
        timed_out_q[s] <= 1'b0;
        picked_q[s]    <= 1'b0;
      end else begin
        if (sent_hit[s]) sent_q[s] <= sent_q[s] + COUNT_W'(1);
        if (rsv_hit[s]) rsv_q[s] <= rsv_q[s] + COUNT_W'(1);
        if (done_hit[s]) done_q[s] <= done_q[s] + COUNT_W'(1);
        if (done_hit[s] && !tail_own) resp_q[s] <= resp_merge(resp_q[s], arr_resp);
        if (open_hit[s]) open_q[s] <= 1'b1;
        if (expire[s]) timed_out_q[s] <= 1'b1;
        if (pick_b[s] || pick_r[s]) picked_q[s] <= 1'b1;
      end
    end

    // Record the older answers of the same channel and ID at allocation
    for (genvar j = 0; j < NI_SLOTS; j++) begin : g_dep
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          dep_q[s][j] <= 1'b0;
        end else if (alloc_hit[s]) begin
          dep_q[s][j] <= live_q[j] && !free_hit[j] && kind_q[j] == alloc_kind_i
                      && id_q[j] == alloc_id_i;
        end else if (free_hit[j] || free_hit[s]) begin
          dep_q[s][j] <= 1'b0;
        end
      end
    end
  end

  // Offer the answer of a slot whose older answers of its ID have left. A
  // read needs its first chunk and a block for every chunk, unless its
  // chunks are being reserved now.
  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_ready
    logic blocks_held;

    assign blocks_held = rsv_q[s] == total_q[s] || (rsv_active_i && active_index == INDEX_W'(s));
    // A write's B also waits for its last W beat, which a local or timed-out
    // write can still owe
    assign ready[s] = is_write[s] ? wdone_q[s] && (local_q[s] || timed_out_q[s]
                                                   || done_q[s] == total_q[s])
                                  : local_q[s] || timed_out_q[s] || (open_q[s] && blocks_held);
    assign cand[s] = live_q[s] && !picked_q[s] && dep_q[s] == '0 && ready[s];
  end

  // Pick the next B
  bk_ni_rob_pick #(
    .NI_SLOTS(NI_SLOTS)
  ) u_pick_b (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .cand_i (cand & is_write),
    .busy_i ('0),
    .take_i (b_take),
    .pick_o (pick_b),
    .valid_o(b_valid),
    .slot_o (b_slot)
  );

  always_comb begin
    b_id_next   = '0;
    b_resp_next = RESP_OKAY;
    for (int s = 0; s < NI_SLOTS; s++) begin
      if (pick_b[s]) begin
        b_id_next   = id_q[s];
        b_resp_next = local_q[s] ? local_resp_q[s] : timed_out_q[s] ? RESP_SLVERR : resp_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_id_q   <= '0;
      b_resp_q <= RESP_OKAY;
    end else if (|pick_b) begin
      b_id_q   <= b_id_next;
      b_resp_q <= b_resp_next;
    end
  end

  assign s_bvalid_o = b_valid;
  assign s_bid_o    = b_id_q;
  assign s_bresp_o  = b_resp_q;
  assign b_take     = s_bvalid_o && s_bready_i;

  // Pick the next read burst
  bk_ni_rob_pick #(
    .NI_SLOTS(NI_SLOTS)
  ) u_pick_r (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .cand_i (cand & ~is_write),
    .busy_i (r_busy),
    .take_i (r_take),
    .pick_o (pick_r),
    .valid_o(r_pick_valid),
    .slot_o (r_pick_slot)
  );

  // Stream the picked read burst
  bk_ni_rob_rd #(
    .DATA_W    (DATA_W),
    .ID_W      (ID_W),
    .NI_SLOTS  (NI_SLOTS),
    .ROB_BLOCKS(ROB_BLOCKS)
  ) u_rd (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .pick_valid_i     (r_pick_valid),
    .pick_slot_i      (r_pick_slot),
    .pick_take_o      (r_take),
    .slot_id_i        (id_q),
    .slot_len_i       (len_q),
    .slot_local_i     (local_q),
    .slot_local_resp_i(local_resp_q),
    .slot_timed_out_i (timed_out_q),
    .blk_valid_i      (blk_valid_q),
    .blk_slot_i       (blk_slot_q),
    .blk_chunk_i      (blk_chunk_q),
    .blk_arrived_i    (blk_arrived_q),
    .blk_refused_i    (blk_refused_q),
    .ram_we_i         (ram_we),
    .ram_waddr_i      (ram_waddr),
    .ram_wdata_i      (ram_wdata),
    .s_rvalid_o       (s_rvalid_o),
    .s_rready_i       (s_rready_i),
    .s_rid_o          (s_rid_o),
    .s_rdata_o        (s_rdata_o),
    .s_rresp_o        (s_rresp_o),
    .s_rlast_o        (s_rlast_o),
    .busy_o           (r_busy),
    .blk_free_o       (r_blk_free),
    .blk_free_index_o (r_blk_index),
    .done_o           (r_done),
    .done_slot_o      (r_done_slot)
  );

  // Time out waiting transactions and keep the owed completions
  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_waiting
    assign waiting[s]    = live_q[s] && !local_q[s] && !timed_out_q[s] && done_q[s] != total_q[s];
    assign unanswered[s] = sent_q[s] - done_q[s];
  end

  assign release_safe = req_inj_idle_i && !req_paused_i && !req_err_valid_i && !req_busy_i;

  bk_ni_rob_timeout #(
    .NI_SLOTS(NI_SLOTS)
  ) u_timeout (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .waiting_i             (waiting),
    .progress_i            (progress),
    .unanswered_i          (unanswered),
    .dst_i                 (dst_q),
    .expire_o              (expire),
    .gen_o                 (gen),
    .owes_o                (owes),
    .reporting_o           (reporting),
    .late_valid_i          (arr_late),
    .late_slot_i           (arr_slot),
    .late_gen_i            (arr_tag.gen),
    .tick_i                (tick_i),
    .paused_i              (paused_i),
    .timeout_i             (timeout_i),
    .release_i             (release_i),
    .release_tile_i        (release_tile_i),
    .release_safe_i        (release_safe),
    .release_pending_o     (release_pending_o),
    .release_waiting_o     (release_waiting_o),
    .release_waiting_tile_o(release_waiting_tile_o),
    .dead_insert_o         (dead_insert_o),
    .dead_tile_o           (dead_tile_o),
    .timeout_o             (timeout_o)
  );

  assign req_inj_hold_o = release_pending_o;

  // Count answers of both channels into one pulse per cycle
  assign resp_now = 2'(b_take) + 2'(r_done);
  assign resp_pending_d = resp_pending_q + PENDING_W'(resp_now) - PENDING_W'(resp_pending_q != '0 || resp_now != '0);

  // Register the event pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_pending_q <= '0;
      response_q     <= 1'b0;
      refusal_q      <= 1'b0;
      late_drop_q    <= 1'b0;
    end else begin
      resp_pending_q <= resp_pending_d;
      response_q     <= resp_pending_q != '0 || resp_now != '0;
      refusal_q      <= echo_take;
      late_drop_q    <= arr_late;
    end
  end

  assign response_o  = response_q;
  assign refusal_o   = refusal_q;
  assign late_drop_o = late_drop_q;

  // Slot state toward the request side
  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_status
    assign slot_free_o[s] = !live_q[s] && !owes[s] && !reporting[s];
    assign slot_done_o[s] = done_q[s];
  end

  assign slot_busy_o = live_q;
  assign slot_gen_o  = gen;
  assign slot_stop_o = live_q & timed_out_q;
  assign idle_o      = live_q == '0;
  assign drained_o   = owing == '0;

  logic unused;
  assign unused = ^{rsp_ej_tdata_i, arr_chunk_end[COUNT_W-1]};

  // Assertions
  logic                  past_rsv_q;
  logic [    SLOT_W-1:0] past_rsv_slot_q;
  logic [   CHUNK_W-1:0] past_rsv_chunk_q;
  logic                  past_b_q;
  logic [      ID_W-1:0] past_bid_q;
  logic [AXI_RESP_W-1:0] past_bresp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_rsv_q       <= 1'b0;
      past_rsv_slot_q  <= '0;
      past_rsv_chunk_q <= '0;
      past_b_q         <= 1'b0;
      past_bid_q       <= '0;
      past_bresp_q     <= '0;
    end else begin
      past_rsv_q       <= rsv_valid_i && !rsv_ready_o;
      past_rsv_slot_q  <= rsv_slot_i;
      past_rsv_chunk_q <= rsv_chunk_i;
      past_b_q         <= s_bvalid_o && !s_bready_i;
      past_bid_q       <= s_bid_o;
      past_bresp_q     <= s_bresp_o;
    end
  end

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> 32'(alloc_slot_i) < NI_SLOTS && slot_free_o[alloc_index])
  else $error("bk_ni_rob: allocation of slot %0d, which is not free", alloc_slot_i);

  a_alloc_chunks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> alloc_chunks_i == (alloc_local_i ? '0
                                      : COUNT_W'(alloc_len_i[AXI_LEN_W-1:BEAT_W]) + COUNT_W'(1)))
  else $error("bk_ni_rob: chunk count %0d does not match length %0d", alloc_chunks_i, alloc_len_i);

  a_sent_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sent_valid_i |-> 32'(sent_slot_i) < NI_SLOTS && live_q[sent_index] && !local_q[sent_index]
                  && !timed_out_q[sent_index] && sent_q[sent_index] < total_q[sent_index])
  else $error("bk_ni_rob: chunk of slot %0d sent without a chunk to send", sent_slot_i);

  a_rsv_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsv_valid_i |-> 32'(rsv_slot_i) < NI_SLOTS && live_q[rsv_index] && !is_write[rsv_index]
                 && !local_q[rsv_index] && COUNT_W'(rsv_chunk_i) < total_q[rsv_index]
                 && (timed_out_q[rsv_index] || rsv_q[rsv_index] < total_q[rsv_index]))
  else
    $error(
        "bk_ni_rob: reservation for slot %0d chunk %0d, which needs none", rsv_slot_i, rsv_chunk_i
    );

  a_rsv_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_rsv_q |-> rsv_valid_i && rsv_slot_i == past_rsv_slot_q && rsv_chunk_i == past_rsv_chunk_q)
  else $error("bk_ni_rob: reservation withdrawn or changed before it was granted");

  a_active_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsv_active_i |-> 32'(rsv_active_slot_i) < NI_SLOTS)
  else $error("bk_ni_rob: reserving slot %0d outside the table", rsv_active_slot_i);

  a_echo_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_err_valid_i |-> req_err_data_i.code inside {ERR_DST_DISABLED, ERR_SRC_DISABLED})
  else $error("bk_ni_rob: refusal echo with code %0d", req_err_data_i.code);

  a_tag_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrival |-> 32'(arr_tag.slot) < NI_SLOTS)
  else $error("bk_ni_rob: completion for slot %0d outside the table", arr_tag.slot);

  a_tag_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arr_own |-> arr_tag.kind == kind_q[arr_slot])
  else $error("bk_ni_rob: completion of the wrong kind for slot %0d", arr_slot);

  a_own_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arr_own && !arr_write |-> |arr_match)
  else $error("bk_ni_rob: read chunk of slot %0d arrived without a block", arr_slot);

  a_write_flit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_take |-> rsp_ej_tlast_i == arr_write)
  else $error("bk_ni_rob: write response longer than a flit or read data without beats");

  a_read_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take && in_own_q |-> rsp_ej_tlast_i == (in_beat_q == in_end_q))
  else $error("bk_ni_rob: read data of slot %0d with the wrong beat count", in_slot_q);

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_b_q |-> s_bvalid_o && s_bid_o == past_bid_q && s_bresp_o == past_bresp_q)
  else $error("bk_ni_rob: B withdrawn or changed before it was taken");

  a_free_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_done |-> timed_out_q[r_done_slot] || done_q[r_done_slot] == total_q[r_done_slot])
  else $error("bk_ni_rob: read of slot %0d answered with a chunk owed", r_done_slot);

  for (genvar b = 0; b < ROB_BLOCKS; b++) begin : g_block_check
    a_block_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      blk_valid_q[b] |-> live_q[blk_slot_q[b]] && !is_write[blk_slot_q[b]])
    else $error("bk_ni_rob: block %0d held for slot %0d, which holds no read", b, blk_slot_q[b]);
  end

  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_slot_check
    a_counts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_q[s] |-> done_q[s] <= sent_q[s] && sent_q[s] <= total_q[s] && rsv_q[s] <= total_q[s])
    else $error("bk_ni_rob: slot %0d counts out of order", s);

    a_owed_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[s] && !timed_out_q[s] |-> !owes[s])
    else $error("bk_ni_rob: slot %0d holds a transaction in a generation that owes", s);
  end
endmodule
