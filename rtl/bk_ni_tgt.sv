// NI target side

module bk_ni_tgt
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned DATA_W          = 256,
  parameter  int unsigned FLIT_W          = 288,
  parameter  int unsigned ADDR_W          = 40,
  parameter  int unsigned ID_W            = 6,
  parameter  int unsigned TGT_SLOTS       = 16,
  parameter  int unsigned TGT_READ_BLOCKS = 4,
  localparam int unsigned EXT_ID_W        = EXT_ID_PREFIX_W + ID_W
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  coord_t                        coord_i,
  // Requests from the request mesh
  input  logic                          req_ej_tvalid_i,
  output logic                          req_ej_tready_o,
  input  logic       [      FLIT_W-1:0] req_ej_tdata_i,
  input  logic                          req_ej_tlast_i,
  // AXI4 master port (to the tile's slave), extended IDs
  output logic                          m_awvalid_o,
  input  logic                          m_awready_i,
  output logic       [    EXT_ID_W-1:0] m_awid_o,
  output logic       [      ADDR_W-1:0] m_awaddr_o,
  output logic       [   AXI_LEN_W-1:0] m_awlen_o,
  output logic       [  AXI_SIZE_W-1:0] m_awsize_o,
  output logic       [ AXI_BURST_W-1:0] m_awburst_o,
  output logic                          m_awlock_o,
  output logic       [ AXI_CACHE_W-1:0] m_awcache_o,
  output logic       [  AXI_PROT_W-1:0] m_awprot_o,
  output logic       [   AXI_QOS_W-1:0] m_awqos_o,
  output logic       [AXI_REGION_W-1:0] m_awregion_o,
  output logic                          m_wvalid_o,
  input  logic                          m_wready_i,
  output logic       [      DATA_W-1:0] m_wdata_o,
  output logic       [    DATA_W/8-1:0] m_wstrb_o,
  output logic                          m_wlast_o,
  input  logic                          m_bvalid_i,
  output logic                          m_bready_o,
  input  logic       [    EXT_ID_W-1:0] m_bid_i,
  input  logic       [  AXI_RESP_W-1:0] m_bresp_i,
  output logic                          m_arvalid_o,
  input  logic                          m_arready_i,
  output logic       [    EXT_ID_W-1:0] m_arid_o,
  output logic       [      ADDR_W-1:0] m_araddr_o,
  output logic       [   AXI_LEN_W-1:0] m_arlen_o,
  output logic       [  AXI_SIZE_W-1:0] m_arsize_o,
  output logic       [ AXI_BURST_W-1:0] m_arburst_o,
  output logic                          m_arlock_o,
  output logic       [ AXI_CACHE_W-1:0] m_arcache_o,
  output logic       [  AXI_PROT_W-1:0] m_arprot_o,
  output logic       [   AXI_QOS_W-1:0] m_arqos_o,
  output logic       [AXI_REGION_W-1:0] m_arregion_o,
  input  logic                          m_rvalid_i,
  output logic                          m_rready_o,
  input  logic       [    EXT_ID_W-1:0] m_rid_i,
  input  logic       [      DATA_W-1:0] m_rdata_i,
  input  logic       [  AXI_RESP_W-1:0] m_rresp_i,
  input  logic                          m_rlast_i,
  // Responses into the response mesh and their refusal echoes
  output logic                          rsp_inj_tvalid_o,
  input  logic                          rsp_inj_tready_i,
  output logic       [      FLIT_W-1:0] rsp_inj_tdata_o,
  output logic                          rsp_inj_tlast_o,
  input  logic                          rsp_err_valid_i,
  output logic                          rsp_err_ready_o,
  input  err_resp_t                     rsp_err_data_i,
  // Timeout and isolation
  input  logic                          tick_i,
  input  logic                          paused_i,
  input  logic       [            15:0] timeout_i,
  input  logic                          isolated_i,
  output logic                          isolate_o,
  output iso_cause_e                    isolate_cause_o,
  output logic                          timeout_o,
  output logic                          late_drop_o,
  output logic                          isolated_request_o,
  output logic                          refusal_o,
  output logic                          idle_o
);

  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned SLOT_IDX_W = $clog2(TGT_SLOTS);
  localparam int unsigned BLOCK_IDX_W = $clog2(TGT_READ_BLOCKS);
  localparam int unsigned COUNT_W = BEAT_W + 1;
  localparam int unsigned RAM_W = DATA_W + AXI_RESP_W;
  localparam int unsigned RAM_DEPTH = TGT_READ_BLOCKS * CHUNK_BEATS;
  localparam int unsigned RAM_ADDR_W = BLOCK_IDX_W + BEAT_W;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  if (TGT_SLOTS < 2 || TGT_SLOTS > 32) begin : g_bad_slots
    $error("bk_ni_tgt: TGT_SLOTS %0d outside 2..32", TGT_SLOTS);
  end
  if (TGT_READ_BLOCKS < 2 || TGT_READ_BLOCKS > 16) begin : g_bad_blocks
    $error("bk_ni_tgt: TGT_READ_BLOCKS %0d outside 2..16", TGT_READ_BLOCKS);
  end
  if (FLIT_W < DATA_W + STRB_W || FLIT_W < HEAD_W + AXI_RESP_W) begin : g_bad_flit
    $error("bk_ni_tgt: FLIT_W %0d cannot hold a write beat of DATA_W %0d", FLIT_W, DATA_W);
  end
  if (ID_W < 1 || ID_W > MAX_ID_W || ADDR_W > MAX_ADDR_W) begin : g_bad_id
    $error("bk_ni_tgt: ID_W %0d or ADDR_W %0d outside the interface's range", ID_W, ADDR_W);
  end

  typedef logic [TGT_SLOTS-1:0] slot_vec_t;
  typedef logic [TGT_READ_BLOCKS-1:0] block_vec_t;

  // Request attributes kept per slot until issue
  typedef struct packed {
    logic [ADDR_W-1:0]       addr;
    logic [AXI_SIZE_W-1:0]   size;
    axi_burst_e              burst;
    logic                    lock;
    logic [AXI_CACHE_W-1:0]  cache;
    logic [AXI_PROT_W-1:0]   prot;
    logic [AXI_QOS_W-1:0]    qos;
    logic [AXI_REGION_W-1:0] region;
  } issue_attr_t;

  // Answer owed to a request taken in isolation
  typedef struct packed {
    ni_tag_t           tag;
    coord_t            src;
    logic [BEAT_W-1:0] beats;
  } iso_answer_t;

  // The oldest candidate, by the age matrix
  function automatic slot_vec_t oldest(input slot_vec_t candidate,
                                       input slot_vec_t [TGT_SLOTS-1:0] older);
    slot_vec_t result;
    for (int s = 0; s < TGT_SLOTS; s++) begin
      result[s] = candidate[s] && !(|(candidate & older[s]));
    end
    return result;
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] slot_index(input slot_vec_t onehot);
    logic [SLOT_IDX_W-1:0] index;
    index = '0;
    for (int s = 0; s < TGT_SLOTS; s++) begin
      if (onehot[s]) index |= SLOT_IDX_W'(s);
    end
    return index;
  endfunction

  function automatic slot_vec_t lowest_slot(input slot_vec_t candidate);
    slot_vec_t result;
    logic      found;
    result = '0;
    found  = 1'b0;
    for (int s = 0; s < TGT_SLOTS; s++) begin
      if (candidate[s] && !found) begin
        result[s] = 1'b1;
        found     = 1'b1;
      end
    end
    return result;
  endfunction

  // Slot table
  slot_vec_t                                    valid_q;
  slot_vec_t                                    write_q;
  slot_vec_t                                    issued_q;
  slot_vec_t                                    done_q;
  slot_vec_t                                    due_q;
  slot_vec_t                                    answered_q;
  slot_vec_t                                    timed_out_q;
  slot_vec_t                                    taken_q;
  slot_vec_t                                    w_taken_q;
  slot_vec_t                                    has_block_q;
  slot_vec_t                                    w_done_q;
  slot_vec_t                                    w_zero_q;
  slot_vec_t                                    w_cleared_q;
  slot_vec_t   [TGT_SLOTS-1:0]                  older_q;
  ni_tag_t     [TGT_SLOTS-1:0]                  tag_q;
  coord_t      [TGT_SLOTS-1:0]                  src_q;
  logic        [TGT_SLOTS-1:0][       ID_W-1:0] id_q;
  logic        [TGT_SLOTS-1:0][     BEAT_W-1:0] beats_q;
  logic        [TGT_SLOTS-1:0][BLOCK_IDX_W-1:0] block_q;
  logic        [TGT_SLOTS-1:0][    COUNT_W-1:0] rcount_q;
  logic        [TGT_SLOTS-1:0][    COUNT_W-1:0] keep_q;
  axi_resp_e   [TGT_SLOTS-1:0]                  bresp_q;
  issue_attr_t [TGT_SLOTS-1:0]                  attr_q;
  logic        [TGT_SLOTS-1:0][   EXT_ID_W-1:0] ext_id;

  for (genvar s = 0; s < TGT_SLOTS; s++) begin : g_ext_id
    assign ext_id[s] = {src_q[s], id_q[s]};
  end

  // Per-slot events of this cycle
  slot_vec_t                  alloc_slot;
  slot_vec_t                  ar_issue;
  slot_vec_t                  aw_issue;
  slot_vec_t                  r_match;
  slot_vec_t                  b_match;
  slot_vec_t                  pick;
  logic                       ar_staged;
  slot_vec_t                  timeout_fire;
  slot_vec_t                  ar_take;
  slot_vec_t                  aw_take;
  slot_vec_t                  w_last_take;
  slot_vec_t                  w_finish;
  slot_vec_t                  w_stop;
  slot_vec_t                  w_cleared;
  slot_vec_t                  retire;

  // Request intake and W beats
  head_t                      req_head;
  req_attr_t                  req_attr;
  ni_tag_t                    req_tag;
  logic                       alloc;
  logic                       iso_push;
  logic                       slot_room;
  logic                       iso_room;
  logic                       head_waiting;
  logic                       intake_busy;
  slot_vec_t                  free_slot;
  slot_vec_t                  w_oldest;
  logic                       w_finish_pulse;
  logic                       w_stop_pulse;
  logic      [SLOT_IDX_W-1:0] w_stop_slot;
  logic                       w_cleared_pulse;
  logic      [SLOT_IDX_W-1:0] w_cleared_slot;
  logic      [SLOT_IDX_W-1:0] w_slot;
  logic                       w_last_pulse;
  logic      [SLOT_IDX_W-1:0] w_last_slot;

  assign slot_room = !(&valid_q);
  assign free_slot = lowest_slot(~valid_q);
  assign w_oldest  = oldest(valid_q & write_q & ~w_done_q, older_q);
  assign w_slot    = slot_index(w_oldest);

  bk_ni_tgt_in #(
    .DATA_W   (DATA_W),
    .FLIT_W   (FLIT_W),
    .TGT_SLOTS(TGT_SLOTS)
  ) u_in (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .coord_i         (coord_i),
    .req_ej_tvalid_i (req_ej_tvalid_i),
    .req_ej_tready_o (req_ej_tready_o),
    .req_ej_tdata_i  (req_ej_tdata_i),
    .req_ej_tlast_i  (req_ej_tlast_i),
    .isolated_i      (isolated_i),
    .slot_room_i     (slot_room),
    .iso_room_i      (iso_room),
    .alloc_index_i   (slot_index(free_slot)),
    .alloc_o         (alloc),
    .iso_push_o      (iso_push),
    .head_o          (req_head),
    .attr_o          (req_attr),
    .head_waiting_o  (head_waiting),
    .busy_o          (intake_busy),
    .w_valid_i       (|w_oldest),
    .w_slot_i        (w_slot),
    .w_beats_i       (beats_q[w_slot]),
    .w_zero_i        (w_zero_q[w_slot]),
    .w_finish_o      (w_finish_pulse),
    .w_stop_o        (w_stop_pulse),
    .w_stop_slot_o   (w_stop_slot),
    .w_cleared_o     (w_cleared_pulse),
    .w_cleared_slot_o(w_cleared_slot),
    .w_last_taken_o  (w_last_pulse),
    .w_last_slot_o   (w_last_slot),
    .m_wvalid_o      (m_wvalid_o),
    .m_wready_i      (m_wready_i),
    .m_wdata_o       (m_wdata_o),
    .m_wstrb_o       (m_wstrb_o),
    .m_wlast_o       (m_wlast_o)
  );

  assign req_tag    = head_tag(req_head);
  assign alloc_slot = alloc ? free_slot : '0;
  assign w_finish   = w_finish_pulse ? w_oldest : '0;

  always_comb begin
    w_stop = '0;
    if (w_stop_pulse) begin
      w_stop[w_stop_slot] = 1'b1;
    end
  end

  always_comb begin
    w_cleared = '0;
    if (w_cleared_pulse) begin
      w_cleared[w_cleared_slot] = 1'b1;
    end
  end

  always_comb begin
    w_last_take = '0;
    if (w_last_pulse) begin
      w_last_take[w_last_slot] = 1'b1;
    end
  end

  // Slot table

  block_vec_t                   block_busy_q;
  block_vec_t                   block_grant;
  block_vec_t                   block_release;
  logic       [BLOCK_IDX_W-1:0] block_grant_index;
  logic                         block_avail;
  logic                         pack_busy;
  logic                         pack_release;
  logic       [BLOCK_IDX_W-1:0] pack_release_block;
  logic                         pack_block_held;

  logic                         r_valid_q;
  logic       [   EXT_ID_W-1:0] r_id_q;
  logic       [     DATA_W-1:0] r_data_q;
  axi_resp_e                    r_resp_q;
  logic                         r_last_q;
  logic                         b_valid_q;
  logic       [   EXT_ID_W-1:0] b_id_q;
  axi_resp_e                    b_resp_q;

  always_comb begin
    retire = '0;
    for (int s = 0; s < TGT_SLOTS; s++) begin
      retire[s] = valid_q[s] && done_q[s] && (answered_q[s] || pick[s]);
    end
  end

  for (genvar s = 0; s < TGT_SLOTS; s++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s]     <= 1'b0;
        write_q[s]     <= 1'b0;
        issued_q[s]    <= 1'b0;
        done_q[s]      <= 1'b0;
        due_q[s]       <= 1'b0;
        answered_q[s]  <= 1'b0;
        timed_out_q[s] <= 1'b0;
        taken_q[s]     <= 1'b0;
        w_taken_q[s]   <= 1'b0;
        has_block_q[s] <= 1'b0;
        w_done_q[s]    <= 1'b0;
        w_zero_q[s]    <= 1'b0;
        w_cleared_q[s] <= 1'b0;
        older_q[s]     <= '0;
        block_q[s]     <= '0;
        rcount_q[s]    <= '0;
        keep_q[s]      <= '0;
        bresp_q[s]     <= RESP_OKAY;
      end else if (alloc_slot[s]) begin
        valid_q[s]     <= 1'b1;
        write_q[s]     <= req_tag.kind == KIND_WRITE;
        issued_q[s]    <= 1'b0;
        done_q[s]      <= 1'b0;
        due_q[s]       <= 1'b0;
        answered_q[s]  <= 1'b0;
        timed_out_q[s] <= 1'b0;
        taken_q[s]     <= 1'b0;
        w_taken_q[s]   <= req_tag.kind == KIND_READ;
        has_block_q[s] <= 1'b0;
        w_done_q[s]    <= req_tag.kind == KIND_READ;
        w_zero_q[s]    <= 1'b0;
        w_cleared_q[s] <= 1'b0;
        older_q[s]     <= valid_q & ~retire;
        rcount_q[s]    <= '0;
        keep_q[s]      <= '0;
        bresp_q[s]     <= RESP_OKAY;
      end else begin
        if (retire[s]) begin
          valid_q[s] <= 1'b0;
        end

        // Age against a newly allocated slot
        older_q[s] <= older_q[s] & ~alloc_slot;

        if (ar_issue[s]) begin
          issued_q[s]    <= 1'b1;
          has_block_q[s] <= ar_staged;
          block_q[s]     <= block_grant_index;
        end
        if (aw_issue[s]) begin
          issued_q[s] <= 1'b1;
        end

        // Note the slave's handshakes, which start the timer
        if (ar_take[s] || aw_take[s]) begin
          taken_q[s] <= 1'b1;
        end
        if (w_last_take[s]) begin
          w_taken_q[s] <= 1'b1;
        end

        // Take slave answers
        if (r_match[s]) begin
          rcount_q[s] <= rcount_q[s] + COUNT_W'(1);
          if (r_last_q) begin
            done_q[s] <= 1'b1;
            if (!timed_out_q[s]) begin
              due_q[s]  <= 1'b1;
              keep_q[s] <= rcount_q[s] + COUNT_W'(1);
            end
          end
        end
        // Answer SLVERR for a write whose beats isolation cleared
        if (b_match[s]) begin
          done_q[s] <= 1'b1;
          if (!timed_out_q[s]) begin
            due_q[s]   <= 1'b1;
            bresp_q[s] <= w_zero_q[s] || w_cleared_q[s] ? RESP_SLVERR : b_resp_q;
          end
        end

        // Answer on timeout with what has arrived
        if (timeout_fire[s]) begin
          timed_out_q[s] <= 1'b1;
          due_q[s]       <= 1'b1;
          keep_q[s]      <= rcount_q[s];
          bresp_q[s]     <= RESP_SLVERR;
        end

        // Hand the answer and its block to the packetizer
        if (pick[s]) begin
          due_q[s]       <= 1'b0;
          answered_q[s]  <= 1'b1;
          has_block_q[s] <= 1'b0;
        end

        if (w_finish[s]) begin
          w_done_q[s] <= 1'b1;
        end
        if (w_stop[s]) begin
          w_zero_q[s] <= 1'b1;
        end
        if (w_cleared[s]) begin
          w_cleared_q[s] <= 1'b1;
        end
      end
    end

    // Keep the request itself
    always_ff @(posedge clk_i) begin
      if (alloc_slot[s]) begin
        tag_q[s]         <= req_tag;
        src_q[s]         <= req_head.src;
        id_q[s]          <= req_attr.id[ID_W-1:0];
        beats_q[s]       <= req_attr.beats;
        attr_q[s].addr   <= req_attr.addr[ADDR_W-1:0];
        attr_q[s].size   <= req_attr.size;
        attr_q[s].burst  <= req_attr.burst;
        attr_q[s].lock   <= req_attr.lock;
        attr_q[s].cache  <= req_attr.cache;
        attr_q[s].prot   <= req_attr.prot;
        attr_q[s].qos    <= req_attr.qos;
        attr_q[s].region <= req_attr.region;
      end
    end
  end

  // AR and AW issue, in arrival order per channel

  slot_vec_t                  read_wait;
  slot_vec_t                  write_wait;
  slot_vec_t                  ar_oldest;
  slot_vec_t                  aw_oldest;
  logic                       ar_load;
  logic                       aw_load;
  logic                       m_arvalid_q;
  logic                       m_awvalid_q;
  logic      [SLOT_IDX_W-1:0] ar_slot;
  logic      [SLOT_IDX_W-1:0] aw_slot;

  assign read_wait  = valid_q & ~write_q & ~issued_q;
  assign write_wait = valid_q & write_q & ~issued_q;
  assign ar_oldest  = oldest(read_wait, older_q);
  assign aw_oldest  = oldest(write_wait, older_q);
  assign ar_slot    = slot_index(ar_oldest);
  assign aw_slot    = slot_index(aw_oldest);

  // Reserve the lowest free staging block
  always_comb begin
    block_grant = '0;
    for (int b = TGT_READ_BLOCKS - 1; b >= 0; b--) begin
      if (!block_busy_q[b]) begin
        block_grant    = '0;
        block_grant[b] = 1'b1;
      end
    end
  end

  always_comb begin
    block_grant_index = '0;
    for (int b = 0; b < TGT_READ_BLOCKS; b++) begin
      if (block_grant[b]) block_grant_index |= BLOCK_IDX_W'(b);
    end
  end

  // A read answered by its timeout before issue still goes to the slave, but needs no block
  assign block_avail = !(&block_busy_q);
  assign ar_staged   = !timed_out_q[ar_slot];
  assign ar_load     = (!m_arvalid_q || m_arready_i) && |read_wait && (block_avail || !ar_staged);
  assign aw_load     = (!m_awvalid_q || m_awready_i) && |write_wait;
  assign ar_issue    = ar_load ? ar_oldest : '0;
  assign aw_issue    = aw_load ? aw_oldest : '0;

  always_comb begin
    block_release = '0;
    if (pack_release) begin
      block_release[pack_release_block] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_busy_q <= '0;
    end else begin
      block_busy_q <= (block_busy_q | (ar_load && ar_staged ? block_grant : '0)) & ~block_release;
    end
  end

  // Drive AR and AW from registers, and remember whose request waits there
  slot_vec_t                  ar_held_q;
  slot_vec_t                  aw_held_q;
  issue_attr_t                ar_attr_q;
  issue_attr_t                aw_attr_q;
  logic        [EXT_ID_W-1:0] ar_id_q;
  logic        [EXT_ID_W-1:0] aw_id_q;
  logic        [  BEAT_W-1:0] ar_beats_q;
  logic        [  BEAT_W-1:0] aw_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_arvalid_q <= 1'b0;
      m_awvalid_q <= 1'b0;
      ar_held_q   <= '0;
      aw_held_q   <= '0;
    end else begin
      if (ar_load) begin
        m_arvalid_q <= 1'b1;
        ar_held_q   <= ar_oldest;
      end else if (m_arready_i) begin
        m_arvalid_q <= 1'b0;
        ar_held_q   <= '0;
      end
      if (aw_load) begin
        m_awvalid_q <= 1'b1;
        aw_held_q   <= aw_oldest;
      end else if (m_awready_i) begin
        m_awvalid_q <= 1'b0;
        aw_held_q   <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_attr_q  <= attr_q[ar_slot];
      ar_id_q    <= ext_id[ar_slot];
      ar_beats_q <= beats_q[ar_slot];
    end
    if (aw_load) begin
      aw_attr_q  <= attr_q[aw_slot];
      aw_id_q    <= ext_id[aw_slot];
      aw_beats_q <= beats_q[aw_slot];
    end
  end

  assign ar_take      = m_arready_i ? ar_held_q : '0;
  assign aw_take      = m_awready_i ? aw_held_q : '0;

  assign m_arvalid_o  = m_arvalid_q;
  assign m_arid_o     = ar_id_q;
  assign m_araddr_o   = ar_attr_q.addr;
  assign m_arlen_o    = AXI_LEN_W'(ar_beats_q);
  assign m_arsize_o   = ar_attr_q.size;
  assign m_arburst_o  = ar_attr_q.burst;
  assign m_arlock_o   = ar_attr_q.lock;
  assign m_arcache_o  = ar_attr_q.cache;
  assign m_arprot_o   = ar_attr_q.prot;
  assign m_arqos_o    = ar_attr_q.qos;
  assign m_arregion_o = ar_attr_q.region;

  assign m_awvalid_o  = m_awvalid_q;
  assign m_awid_o     = aw_id_q;
  assign m_awaddr_o   = aw_attr_q.addr;
  assign m_awlen_o    = AXI_LEN_W'(aw_beats_q);
  assign m_awsize_o   = aw_attr_q.size;
  assign m_awburst_o  = aw_attr_q.burst;
  assign m_awlock_o   = aw_attr_q.lock;
  assign m_awcache_o  = aw_attr_q.cache;
  assign m_awprot_o   = aw_attr_q.prot;
  assign m_awqos_o    = aw_attr_q.qos;
  assign m_awregion_o = aw_attr_q.region;

  // Slave answers, registered and given to the oldest outstanding slot

  // Take every answer at once. Each outstanding read holds a staging block or
  // has already been answered, and every answer has a slot to land in.
  assign m_rready_o   = 1'b1;
  assign m_bready_o   = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_resp_q  <= RESP_OKAY;
      r_last_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      r_valid_q <= m_rvalid_i;
      b_valid_q <= m_bvalid_i;
      if (m_rvalid_i) begin
        r_id_q   <= m_rid_i;
        r_resp_q <= axi_resp_e'(m_rresp_i);
        r_last_q <= m_rlast_i;
      end
      if (m_bvalid_i) begin
        b_id_q   <= m_bid_i;
        b_resp_q <= axi_resp_e'(m_bresp_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_rvalid_i) begin
      r_data_q <= m_rdata_i;
    end
  end

  slot_vec_t                  r_wait;
  slot_vec_t                  b_wait;
  logic      [SLOT_IDX_W-1:0] r_slot;

  always_comb begin
    r_wait = '0;
    b_wait = '0;
    for (int s = 0; s < TGT_SLOTS; s++) begin
      r_wait[s] = valid_q[s] && !write_q[s] && issued_q[s] && !done_q[s] && ext_id[s] == r_id_q;
      b_wait[s] = valid_q[s] && write_q[s] && issued_q[s] && !done_q[s] && ext_id[s] == b_id_q;
    end
  end

  assign r_match = r_valid_q ? oldest(r_wait, older_q) : '0;
  assign b_match = b_valid_q ? oldest(b_wait, older_q) : '0;
  assign r_slot  = slot_index(r_match);

  // Read staging and response packets

  logic                  ram_we;
  logic [RAM_ADDR_W-1:0] ram_waddr;
  logic                  ram_re;
  logic [RAM_ADDR_W-1:0] ram_raddr;
  logic [     RAM_W-1:0] ram_rdata;

  // Write each beat into its slot's block, unless the slot has been answered
  assign ram_we    = |r_match && !timed_out_q[r_slot];
  assign ram_waddr = {block_q[r_slot], rcount_q[r_slot][BEAT_W-1:0]};

  bk_ram #(
    .WIDTH(RAM_W),
    .DEPTH(RAM_DEPTH)
  ) u_staging (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (ram_we),
    .waddr_i(ram_waddr),
    .wdata_i({r_resp_q, r_data_q}),
    .re_i   (ram_re),
    .raddr_i(ram_raddr),
    .rdata_o(ram_rdata)
  );

  // Queue answers to requests taken in isolation
  logic        [QUEUE_COUNT_W-1:0] iso_count_q;
  iso_answer_t [  QUEUE_DEPTH-1:0] iso_queue_q;
  logic                            iso_pop;
  logic        [QUEUE_COUNT_W-1:0] iso_write_at;

  assign iso_room     = iso_count_q != QUEUE_COUNT_W'(QUEUE_DEPTH);
  assign iso_write_at = iso_count_q - QUEUE_COUNT_W'(iso_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iso_count_q <= '0;
      iso_queue_q <= '0;
    end else begin
      iso_count_q <= iso_write_at + QUEUE_COUNT_W'(iso_push);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (iso_push && 32'(iso_write_at) == i) begin
          iso_queue_q[i] <= '{tag: req_tag, src: req_head.src, beats: req_attr.beats};
        end else if (iso_pop && i < QUEUE_DEPTH - 1) begin
          iso_queue_q[i] <= iso_queue_q[i+1];
        end
      end
    end
  end

  bk_ni_tgt_pack #(
    .DATA_W         (DATA_W),
    .FLIT_W         (FLIT_W),
    .TGT_SLOTS      (TGT_SLOTS),
    .TGT_READ_BLOCKS(TGT_READ_BLOCKS)
  ) u_pack (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .coord_i         (coord_i),
    .read_due_i      (due_q & ~write_q),
    .write_due_i     (due_q & write_q),
    .tag_i           (tag_q),
    .src_i           (src_q),
    .beats_i         (beats_q),
    .keep_i          (keep_q),
    .has_block_i     (has_block_q),
    .block_i         (block_q),
    .bresp_i         (bresp_q),
    .pick_o          (pick),
    .release_o       (pack_release),
    .release_block_o (pack_release_block),
    .block_held_o    (pack_block_held),
    .iso_valid_i     (iso_count_q != '0),
    .iso_tag_i       (iso_queue_q[0].tag),
    .iso_src_i       (iso_queue_q[0].src),
    .iso_beats_i     (iso_queue_q[0].beats),
    .iso_pop_o       (iso_pop),
    .ram_re_o        (ram_re),
    .ram_raddr_o     (ram_raddr),
    .ram_rdata_i     (ram_rdata),
    .rsp_inj_tvalid_o(rsp_inj_tvalid_o),
    .rsp_inj_tready_i(rsp_inj_tready_i),
    .rsp_inj_tdata_o (rsp_inj_tdata_o),
    .rsp_inj_tlast_o (rsp_inj_tlast_o),
    .busy_o          (pack_busy)
  );

  // Target timeout and isolation
  slot_vec_t timeout_wait;
  slot_vec_t started;

  // An answer of the slave in the same cycle wins, and the timeout waits
  assign timeout_wait = valid_q & ~timed_out_q & ~done_q & ~due_q & ~answered_q & ~r_match
      & ~b_match;
  assign started = taken_q & w_taken_q;

  bk_ni_tgt_time #(
    .TGT_SLOTS(TGT_SLOTS)
  ) u_time (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .tick_i            (tick_i),
    .paused_i          (paused_i),
    .timeout_i         (timeout_i),
    .isolated_i        (isolated_i),
    .alloc_i           (alloc_slot),
    .started_i         (started),
    .waiting_i         (timeout_wait),
    .full_i            (&valid_q),
    .oldest_timed_out_i(|(oldest(valid_q, older_q) & timed_out_q)),
    .head_waiting_i    (head_waiting),
    .ar_stalled_i      (m_arvalid_o && !m_arready_i),
    .aw_stalled_i      (m_awvalid_o && !m_awready_i),
    .w_stalled_i       (m_wvalid_o && !m_wready_i),
    .timeout_o         (timeout_fire),
    .isolate_o         (isolate_o),
    .isolate_cause_o   (isolate_cause_o)
  );

  // Events and status

  logic                  timeout_q;
  logic                  late_drop_q;
  logic                  isolated_request_q;
  logic                  refusal_q;
  logic                  r_late;
  logic                  b_late;
  logic [SLOT_IDX_W+1:0] late_total;
  logic [SLOT_IDX_W+1:0] late_backlog_q;

  assign rsp_err_ready_o = 1'b1;

  // Send late drops one per cycle. A last R beat and a B can both be late in
  // one cycle, and each timed-out slot drops one answer, so the backlog stays
  // within the table.
  assign r_late          = |(r_match & timed_out_q) && r_last_q;
  assign b_late          = |(b_match & timed_out_q);
  assign late_total      = late_backlog_q + (SLOT_IDX_W + 2)'(r_late) + (SLOT_IDX_W + 2)'(b_late);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q          <= 1'b0;
      late_drop_q        <= 1'b0;
      late_backlog_q     <= '0;
      isolated_request_q <= 1'b0;
      refusal_q          <= 1'b0;
    end else begin
      timeout_q          <= |timeout_fire;
      late_drop_q        <= late_total != '0;
      late_backlog_q     <= late_total - (SLOT_IDX_W + 2)'(late_total != '0);
      isolated_request_q <= iso_push;
      refusal_q          <= rsp_err_valid_i;
    end
  end

  assign timeout_o = timeout_q;
  assign late_drop_o = late_drop_q;
  assign isolated_request_o = isolated_request_q;
  assign refusal_o = refusal_q;

  // Every request taken has been answered and no packet is part way in
  assign idle_o = !intake_busy && !(|(valid_q & ~answered_q)) && iso_count_q == '0 && !pack_busy;

  logic unused;
  assign unused = ^{rsp_err_data_i, req_head.dst, req_head.len, req_attr.addr, req_attr.id};

  // Keep last cycle's values for the assertions. These copies have no reset,
  // so each one equals $past of its signal in every cycle.
  issue_attr_t                past_ar_attr_q;
  issue_attr_t                past_aw_attr_q;
  logic        [EXT_ID_W-1:0] past_ar_id_q;
  logic        [EXT_ID_W-1:0] past_aw_id_q;
  logic        [  BEAT_W-1:0] past_ar_beats_q;
  logic        [  BEAT_W-1:0] past_aw_beats_q;

  always_ff @(posedge clk_i) begin
    past_ar_attr_q  <= ar_attr_q;
    past_aw_attr_q  <= aw_attr_q;
    past_ar_id_q    <= ar_id_q;
    past_aw_id_q    <= aw_id_q;
    past_ar_beats_q <= ar_beats_q;
    past_aw_beats_q <= aw_beats_q;
  end

  // Take the answer of the picked slot for the check of cleared writes
  axi_resp_e pick_bresp;

  assign pick_bresp = bresp_q[slot_index(pick)];

  // Check the age matrix: every two valid slots are ordered one way
  logic age_ok;

  always_comb begin
    age_ok = 1'b1;
    for (int s = 0; s < TGT_SLOTS; s++) begin
      for (int j = 0; j < TGT_SLOTS; j++) begin
        if (valid_q[s] && valid_q[j] && s != j && older_q[s][j] == older_q[j][s]) begin
          age_ok = 1'b0;
        end
      end
    end
  end

  // Count the staging blocks held by slots and by the packetizer
  logic block_ok;

  always_comb begin
    block_ok = $countones(block_busy_q) == $countones(valid_q & has_block_q) + 32'(pack_block_held);
    for (int s = 0; s < TGT_SLOTS; s++) begin
      if (valid_q[s] && has_block_q[s] && !block_busy_q[block_q[s]]) begin
        block_ok = 1'b0;
      end
    end
  end

  // Assertions
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_arvalid_o && !m_arready_i |=> m_arvalid_o && ar_attr_q === past_ar_attr_q
                                 && ar_id_q === past_ar_id_q && ar_beats_q === past_ar_beats_q)
  else $error("bk_ni_tgt: AR withdrawn or changed before AREADY");

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_awvalid_o && !m_awready_i |=> m_awvalid_o && aw_attr_q === past_aw_attr_q
                                 && aw_id_q === past_aw_id_q && aw_beats_q === past_aw_beats_q)
  else $error("bk_ni_tgt: AW withdrawn or changed before AWREADY");

  a_rready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(valid_q & ~write_q & issued_q & ~done_q) |-> m_rready_o)
  else $error("bk_ni_tgt: RREADY low with a read outstanding");

  a_read_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pick & ~(done_q | timed_out_q)) == '0)
  else $error("bk_ni_tgt: answer offered before the slave's last beat or B");

  a_keep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |(pick & ~write_q) |-> keep_q[slot_index(
      pick
  )] <= rcount_q[slot_index(
      pick
  )])
  else $error("bk_ni_tgt: read packet with beats that are not in its block");

  a_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_ok)
  else $error("bk_ni_tgt: staging block count differs from the slots holding blocks");

  a_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_ok)
  else $error("bk_ni_tgt: two slots without an age order");

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick) && (pick & ~due_q) == '0)
  else $error("bk_ni_tgt: pick of a slot without a due answer");

  a_r_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> |r_wait)
  else $error("bk_ni_tgt: R beat with ID %h for no outstanding read", r_id_q);

  a_cleared_slverr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(pick & write_q & (w_zero_q | w_cleared_q)) |-> pick_bresp == RESP_SLVERR)
  else $error("bk_ni_tgt: write with beats cleared by isolation answered without SLVERR");

  a_b_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> |b_wait)
  else $error("bk_ni_tgt: B with ID %h for no outstanding write", b_id_q);

  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |r_match |-> r_last_q == (rcount_q[r_slot] == COUNT_W'(beats_q[r_slot])))
  else $error("bk_ni_tgt: RLAST does not end the burst");

  a_r_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |r_match |-> rcount_q[r_slot] <= COUNT_W'(beats_q[r_slot]))
  else $error("bk_ni_tgt: more R beats than the burst has");


  a_timeout_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (timeout_fire & ~started) != '0 |-> isolated_i)
  else $error("bk_ni_tgt: timeout of a slot whose request the slave has not taken");

  a_take_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((ar_take | aw_take) & ~(valid_q & issued_q & ~taken_q)) == '0
    && (w_last_take & ~(valid_q & write_q & ~w_taken_q)) == '0)
  else $error("bk_ni_tgt: handshake of a slot that is free or already taken");

  a_late_backlog :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(late_backlog_q) <= TGT_SLOTS)
  else $error("bk_ni_tgt: late drop backlog above the table size");

  a_iso_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iso_push |-> iso_room || iso_pop)
  else $error("bk_ni_tgt: isolation answer queue overflow");

  a_ram_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_we && ram_re |-> ram_waddr != ram_raddr)
  else $error("bk_ni_tgt: staging RAM read and written at one address");

endmodule
