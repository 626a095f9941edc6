// NI request side

module bk_ni_req
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter int unsigned COLS       = 12,
  parameter int unsigned ROWS       = 8,
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned FLIT_W     = 288,
  parameter int unsigned ADDR_W     = 40,
  parameter int unsigned ID_W       = 6,
  parameter int unsigned TILE_SHIFT = 28,
  parameter int unsigned NI_SLOTS   = 16,
  parameter int unsigned W_BLOCKS   = 2
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  coord_t                                  coord_i,
  // AXI4 slave port (from the tile's master)
  input  logic                                    s_awvalid_i,
  output logic                                    s_awready_o,
  input  logic      [        ID_W-1:0]            s_awid_i,
  input  logic      [      ADDR_W-1:0]            s_awaddr_i,
  input  logic      [   AXI_LEN_W-1:0]            s_awlen_i,
  input  logic      [  AXI_SIZE_W-1:0]            s_awsize_i,
  input  logic      [ AXI_BURST_W-1:0]            s_awburst_i,
  input  logic                                    s_awlock_i,
  input  logic      [ AXI_CACHE_W-1:0]            s_awcache_i,
  input  logic      [  AXI_PROT_W-1:0]            s_awprot_i,
  input  logic      [   AXI_QOS_W-1:0]            s_awqos_i,
  input  logic      [AXI_REGION_W-1:0]            s_awregion_i,
  input  logic                                    s_wvalid_i,
  output logic                                    s_wready_o,
  input  logic      [      DATA_W-1:0]            s_wdata_i,
  input  logic      [    DATA_W/8-1:0]            s_wstrb_i,
  input  logic                                    s_wlast_i,
  input  logic                                    s_arvalid_i,
  output logic                                    s_arready_o,
  input  logic      [        ID_W-1:0]            s_arid_i,
  input  logic      [      ADDR_W-1:0]            s_araddr_i,
  input  logic      [   AXI_LEN_W-1:0]            s_arlen_i,
  input  logic      [  AXI_SIZE_W-1:0]            s_arsize_i,
  input  logic      [ AXI_BURST_W-1:0]            s_arburst_i,
  input  logic                                    s_arlock_i,
  input  logic      [ AXI_CACHE_W-1:0]            s_arcache_i,
  input  logic      [  AXI_PROT_W-1:0]            s_arprot_i,
  input  logic      [   AXI_QOS_W-1:0]            s_arqos_i,
  input  logic      [AXI_REGION_W-1:0]            s_arregion_i,
  // Request packets, reads and writes apart, each offered only when whole
  output logic                                    rd_pkt_tvalid_o,
  input  logic                                    rd_pkt_tready_i,
  output logic      [      FLIT_W-1:0]            rd_pkt_tdata_o,
  output logic                                    rd_pkt_tlast_o,
  output logic                                    wr_pkt_tvalid_o,
  input  logic                                    wr_pkt_tready_i,
  output logic      [      FLIT_W-1:0]            wr_pkt_tdata_o,
  output logic                                    wr_pkt_tlast_o,
  // Slot table of bk_ni_rob
  input  logic      [    NI_SLOTS-1:0]            slot_free_i,
  input  logic      [    NI_SLOTS-1:0]            slot_busy_i,
  input  logic      [    NI_SLOTS-1:0]            slot_gen_i,
  input  logic      [    NI_SLOTS-1:0]            slot_stop_i,
  input  logic      [    NI_SLOTS-1:0][CHUNK_W:0] slot_done_i,
  output logic                                    alloc_valid_o,
  output logic      [      SLOT_W-1:0]            alloc_slot_o,
  output ni_kind_e                                alloc_kind_o,
  output logic      [        ID_W-1:0]            alloc_id_o,
  output coord_t                                  alloc_dst_o,
  output logic      [   AXI_LEN_W-1:0]            alloc_len_o,
  output logic      [       CHUNK_W:0]            alloc_chunks_o,
  output logic                                    alloc_lock_o,
  output logic                                    alloc_local_o,
  output axi_resp_e                               alloc_local_resp_o,
  output logic                                    sent_valid_o,
  output logic      [      SLOT_W-1:0]            sent_slot_o,
  output logic                                    rsv_valid_o,
  input  logic                                    rsv_ready_i,
  output logic      [      SLOT_W-1:0]            rsv_slot_o,
  output logic      [     CHUNK_W-1:0]            rsv_chunk_o,
  output logic                                    rsv_active_o,
  output logic      [      SLOT_W-1:0]            rsv_active_slot_o,
  output logic                                    wdone_o,
  output logic      [      SLOT_W-1:0]            wdone_slot_o,
  // Dead-destination list of bk_ni_regs
  input  logic      [DEAD_ENTRIES-1:0]            dead_valid_i,
  input  coord_t    [DEAD_ENTRIES-1:0]            dead_tile_i,
  output logic                                    request_o,
  output logic                                    idle_o
);

  localparam int unsigned HEAD_FLITS = req_header_flits(FLIT_W);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_W = (TILE_SHIFT > PAGE_SHIFT) ? TILE_SHIFT - PAGE_SHIFT : 1;
  localparam int unsigned SLOT_IDX_W = (NI_SLOTS > 1) ? $clog2(NI_SLOTS) : 1;
  localparam int unsigned ENGINES = 2;
  localparam int unsigned READ = 0;
  localparam int unsigned WRITE = 1;

  if (!(DATA_W inside {32, 64, 128, 256})) begin : g_bad_data_w
    $error("bk_ni_req: DATA_W %0d is not 32, 64, 128 or 256", DATA_W);
  end
  if (FLIT_W < DATA_W + DATA_W / 8 || FLIT_W < 64 || FLIT_W > 512) begin : g_bad_flit_w
    $error("bk_ni_req: FLIT_W %0d outside %0d..512", FLIT_W, DATA_W + DATA_W / 8);
  end
  if (ADDR_W < 32 || ADDR_W > MAX_ADDR_W) begin : g_bad_addr_w
    $error("bk_ni_req: ADDR_W %0d outside 32..%0d", ADDR_W, MAX_ADDR_W);
  end
  if (ID_W < 1 || ID_W > MAX_ID_W) begin : g_bad_id_w
    $error("bk_ni_req: ID_W %0d outside 1..%0d", ID_W, MAX_ID_W);
  end
  if (TILE_SHIFT < PAGE_SHIFT || TILE_SHIFT + 2 * COORD_W > ADDR_W) begin : g_bad_tile_shift
    $error("bk_ni_req: TILE_SHIFT %0d outside %0d..%0d", TILE_SHIFT, PAGE_SHIFT, ADDR_W - 8);
  end
  if (NI_SLOTS < 4 || NI_SLOTS > MAX_NI_SLOTS) begin : g_bad_slots
    $error("bk_ni_req: NI_SLOTS %0d outside 4..%0d", NI_SLOTS, MAX_NI_SLOTS);
  end
  if (W_BLOCKS < 2 || W_BLOCKS > 8) begin : g_bad_w_blocks
    $error("bk_ni_req: W_BLOCKS %0d outside 2..8", W_BLOCKS);
  end
  if (COLS < 1 || COLS > MAX_COLS || ROWS < 1 || ROWS > MAX_ROWS) begin : g_bad_mesh
    $error("bk_ni_req: mesh %0dx%0d outside 1..%0d", COLS, ROWS, MAX_COLS);
  end

  // Copies of the allocated slots
  ni_kind_e   [  NI_SLOTS-1:0]                   slot_kind_q;
  logic       [  NI_SLOTS-1:0][        ID_W-1:0] slot_id_q;
  coord_t     [  NI_SLOTS-1:0]                   slot_dst_q;
  logic       [  NI_SLOTS-1:0]                   slot_mesh_q;
  logic       [  NI_SLOTS-1:0]                   slot_mod_q;
  logic       [  NI_SLOTS-1:0][      PAGE_W-1:0] slot_page_q;
  logic       [  NI_SLOTS-1:0][  PAGE_SHIFT-1:0] slot_first_q;
  logic       [  NI_SLOTS-1:0][  PAGE_SHIFT-1:0] slot_last_q;
  logic       [  NI_SLOTS-1:0][      ADDR_W-1:0] slot_addr_q;
  logic       [  NI_SLOTS-1:0][   AXI_LEN_W-1:0] slot_len_q;
  logic       [  NI_SLOTS-1:0][  AXI_SIZE_W-1:0] slot_size_q;
  axi_burst_e [  NI_SLOTS-1:0]                   slot_burst_q;
  logic       [  NI_SLOTS-1:0]                   slot_lock_q;
  logic       [  NI_SLOTS-1:0][ AXI_CACHE_W-1:0] slot_cache_q;
  logic       [  NI_SLOTS-1:0][  AXI_PROT_W-1:0] slot_prot_q;
  logic       [  NI_SLOTS-1:0][   AXI_QOS_W-1:0] slot_qos_q;
  logic       [  NI_SLOTS-1:0][AXI_REGION_W-1:0] slot_region_q;
  logic       [  NI_SLOTS-1:0][       CHUNK_W:0] slot_chunks_q;
  logic       [  NI_SLOTS-1:0]                   slot_rule3_q;

  // Checked requests of both channels
  logic       [   ENGINES-1:0]                   req_valid;
  logic       [   ENGINES-1:0]                   req_blocked;
  logic       [   ENGINES-1:0][        ID_W-1:0] req_id;
  logic       [   ENGINES-1:0][      ADDR_W-1:0] req_addr;
  logic       [   ENGINES-1:0][   AXI_LEN_W-1:0] req_len;
  logic       [   ENGINES-1:0][  AXI_SIZE_W-1:0] req_size;
  axi_burst_e [   ENGINES-1:0]                   req_burst;
  logic       [   ENGINES-1:0]                   req_lock;
  logic       [   ENGINES-1:0][ AXI_CACHE_W-1:0] req_cache;
  logic       [   ENGINES-1:0][  AXI_PROT_W-1:0] req_prot;
  logic       [   ENGINES-1:0][   AXI_QOS_W-1:0] req_qos;
  logic       [   ENGINES-1:0][AXI_REGION_W-1:0] req_region;
  coord_t     [   ENGINES-1:0]                   req_dst;
  logic       [   ENGINES-1:0]                   req_decerr;
  logic       [   ENGINES-1:0]                   req_mod;
  logic       [   ENGINES-1:0][      PAGE_W-1:0] req_page;
  logic       [   ENGINES-1:0][  PAGE_SHIFT-1:0] req_first;
  logic       [   ENGINES-1:0][  PAGE_SHIFT-1:0] req_last;
  logic       [   ENGINES-1:0][       CHUNK_W:0] req_chunks;
  logic       [   ENGINES-1:0]                   req_rule3;
  logic       [   ENGINES-1:0]                   chan_idle;
  logic       [   ENGINES-1:0]                   take;
  logic       [SLOT_IDX_W-1:0]                   free_slot;
  logic                                          any_free;

  bk_ni_req_chan #(
    .COLS      (COLS),
    .ROWS      (ROWS),
    .ADDR_W    (ADDR_W),
    .ID_W      (ID_W),
    .TILE_SHIFT(TILE_SHIFT),
    .NI_SLOTS  (NI_SLOTS),
    .KIND      (KIND_READ)
  ) u_ar (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (s_arvalid_i),
    .ready_o      (s_arready_o),
    .id_i         (s_arid_i),
    .addr_i       (s_araddr_i),
    .len_i        (s_arlen_i),
    .size_i       (s_arsize_i),
    .burst_i      (s_arburst_i),
    .lock_i       (s_arlock_i),
    .cache_i      (s_arcache_i),
    .prot_i       (s_arprot_i),
    .qos_i        (s_arqos_i),
    .region_i     (s_arregion_i),
    .slot_busy_i  (slot_busy_i),
    .slot_kind_i  (slot_kind_q),
    .slot_id_i    (slot_id_q),
    .slot_dst_i   (slot_dst_q),
    .slot_mesh_i  (slot_mesh_q),
    .slot_mod_i   (slot_mod_q),
    .slot_page_i  (slot_page_q),
    .slot_first_i (slot_first_q),
    .slot_last_i  (slot_last_q),
    .take_i       (take[READ]),
    .take_slot_i  (free_slot),
    .take_local_i (alloc_local_o),
    .req_valid_o  (req_valid[READ]),
    .req_blocked_o(req_blocked[READ]),
    .req_id_o     (req_id[READ]),
    .req_addr_o   (req_addr[READ]),
    .req_len_o    (req_len[READ]),
    .req_size_o   (req_size[READ]),
    .req_burst_o  (req_burst[READ]),
    .req_lock_o   (req_lock[READ]),
    .req_cache_o  (req_cache[READ]),
    .req_prot_o   (req_prot[READ]),
    .req_qos_o    (req_qos[READ]),
    .req_region_o (req_region[READ]),
    .req_dst_o    (req_dst[READ]),
    .req_decerr_o (req_decerr[READ]),
    .req_mod_o    (req_mod[READ]),
    .req_page_o   (req_page[READ]),
    .req_first_o  (req_first[READ]),
    .req_last_o   (req_last[READ]),
    .req_chunks_o (req_chunks[READ]),
    .req_rule3_o  (req_rule3[READ]),
    .idle_o       (chan_idle[READ])
  );

  bk_ni_req_chan #(
    .COLS      (COLS),
    .ROWS      (ROWS),
    .ADDR_W    (ADDR_W),
    .ID_W      (ID_W),
    .TILE_SHIFT(TILE_SHIFT),
    .NI_SLOTS  (NI_SLOTS),
    .KIND      (KIND_WRITE)
  ) u_aw (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (s_awvalid_i),
    .ready_o      (s_awready_o),
    .id_i         (s_awid_i),
    .addr_i       (s_awaddr_i),
    .len_i        (s_awlen_i),
    .size_i       (s_awsize_i),
    .burst_i      (s_awburst_i),
    .lock_i       (s_awlock_i),
    .cache_i      (s_awcache_i),
    .prot_i       (s_awprot_i),
    .qos_i        (s_awqos_i),
    .region_i     (s_awregion_i),
    .slot_busy_i  (slot_busy_i),
    .slot_kind_i  (slot_kind_q),
    .slot_id_i    (slot_id_q),
    .slot_dst_i   (slot_dst_q),
    .slot_mesh_i  (slot_mesh_q),
    .slot_mod_i   (slot_mod_q),
    .slot_page_i  (slot_page_q),
    .slot_first_i (slot_first_q),
    .slot_last_i  (slot_last_q),
    .take_i       (take[WRITE]),
    .take_slot_i  (free_slot),
    .take_local_i (alloc_local_o),
    .req_valid_o  (req_valid[WRITE]),
    .req_blocked_o(req_blocked[WRITE]),
    .req_id_o     (req_id[WRITE]),
    .req_addr_o   (req_addr[WRITE]),
    .req_len_o    (req_len[WRITE]),
    .req_size_o   (req_size[WRITE]),
    .req_burst_o  (req_burst[WRITE]),
    .req_lock_o   (req_lock[WRITE]),
    .req_cache_o  (req_cache[WRITE]),
    .req_prot_o   (req_prot[WRITE]),
    .req_qos_o    (req_qos[WRITE]),
    .req_region_o (req_region[WRITE]),
    .req_dst_o    (req_dst[WRITE]),
    .req_decerr_o (req_decerr[WRITE]),
    .req_mod_o    (req_mod[WRITE]),
    .req_page_o   (req_page[WRITE]),
    .req_first_o  (req_first[WRITE]),
    .req_last_o   (req_last[WRITE]),
    .req_chunks_o (req_chunks[WRITE]),
    .req_rule3_o  (req_rule3[WRITE]),
    .idle_o       (chan_idle[WRITE])
  );

  // Pick the lowest free slot
  always_comb begin
    free_slot = '0;
    for (int slot = int'(NI_SLOTS) - 1; slot >= 0; slot--) begin
      if (slot_free_i[slot]) begin
        free_slot = SLOT_IDX_W'(slot);
      end
    end
  end

  assign any_free = |slot_free_i;

  // Allocate one request per cycle, AR and AW by turns. The channel is picked
  // without the free slots, which arrive late from the slot table.
  logic [ENGINES-1:0] ready;
  logic               read_room;
  logic               write_room;
  logic               prefer_write_q;
  logic               pick;

  assign ready[READ]  = req_valid[READ] && !req_blocked[READ] && read_room;
  assign ready[WRITE] = req_valid[WRITE] && !req_blocked[WRITE] && write_room;
  assign pick         = ready[WRITE] && (!ready[READ] || prefer_write_q);
  assign take[WRITE]  = pick && any_free;
  assign take[READ]   = ready[READ] && !pick && any_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_q <= 1'b0;
    end else if (|take) begin
      prefer_write_q <= take[READ];
    end
  end

  // Answer locally a request that does not decode or goes to a dead tile
  logic dead_hit;

  always_comb begin
    dead_hit = 1'b0;
    for (int unsigned entry = 0; entry < DEAD_ENTRIES; entry++) begin
      if (dead_valid_i[entry] && dead_tile_i[entry] == req_dst[pick]) begin
        dead_hit = 1'b1;
      end
    end
  end

  assign alloc_valid_o      = |take;
  assign alloc_slot_o       = SLOT_W'(free_slot);
  assign alloc_kind_o       = pick ? KIND_WRITE : KIND_READ;
  assign alloc_id_o         = req_id[pick];
  assign alloc_dst_o        = req_dst[pick];
  assign alloc_len_o        = req_len[pick];
  assign alloc_lock_o       = req_lock[pick];
  assign alloc_local_o      = req_decerr[pick] || dead_hit;
  assign alloc_local_resp_o = req_decerr[pick] ? RESP_DECERR : RESP_SLVERR;
  assign alloc_chunks_o     = alloc_local_o ? '0 : req_chunks[pick];

  // Record the request in its slot
  always_ff @(posedge clk_i) begin
    if (alloc_valid_o) begin
      slot_kind_q[free_slot]   <= alloc_kind_o;
      slot_id_q[free_slot]     <= req_id[pick];
      slot_dst_q[free_slot]    <= req_dst[pick];
      slot_mesh_q[free_slot]   <= !alloc_local_o;
      slot_mod_q[free_slot]    <= req_mod[pick];
      slot_page_q[free_slot]   <= req_page[pick];
      slot_first_q[free_slot]  <= req_first[pick];
      slot_last_q[free_slot]   <= req_last[pick];
      slot_addr_q[free_slot]   <= req_addr[pick];
      slot_len_q[free_slot]    <= req_len[pick];
      slot_size_q[free_slot]   <= req_size[pick];
      slot_burst_q[free_slot]  <= req_burst[pick];
      slot_lock_q[free_slot]   <= req_lock[pick];
      slot_cache_q[free_slot]  <= req_cache[pick];
      slot_prot_q[free_slot]   <= req_prot[pick];
      slot_qos_q[free_slot]    <= req_qos[pick];
      slot_region_q[free_slot] <= req_region[pick];
      slot_chunks_q[free_slot] <= req_chunks[pick];
      slot_rule3_q[free_slot]  <= req_rule3[pick];
    end
  end

  // Build the header of one chunk for each engine
  logic [ENGINES-1:0][         SLOT_W-1:0] look_slot;
  logic [ENGINES-1:0][        CHUNK_W-1:0] look_chunk;
  logic [ENGINES-1:0][REQ_HEADER_BITS-1:0] look_header;
  logic [  CHUNK_W:0]                      read_chunks;
  logic [ENGINES-1:0]                      look_rule3;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_look
    logic      [SLOT_IDX_W-1:0] index;
    logic      [    BEAT_W-1:0] beats;
    logic      [PAGE_SHIFT-1:0] aligned;
    logic      [PAGE_SHIFT-1:0] offset;
    logic      [PAGE_SHIFT-1:0] step;
    logic                       last_chunk;
    logic      [    ADDR_W-1:0] addr;
    logic      [     LEN_W-1:0] len;
    ni_tag_t                    tag;
    req_attr_t                  attr;

    assign index = look_slot[engine][SLOT_IDX_W-1:0];

    // Chunk k > 0 starts 16k beats after the aligned start of the burst. A
    // burst stays within its 4 KB page, so only the page offset is added.
    assign aligned = slot_addr_q[index][PAGE_SHIFT-1:0] &
        ~((PAGE_SHIFT'(1) << slot_size_q[index]) - PAGE_SHIFT'(1));
    assign step = PAGE_SHIFT'(look_chunk[engine]) << (BEAT_W + 32'(slot_size_q[index]));
    assign offset = aligned + step;
    assign addr = (look_chunk[engine] == '0) ? slot_addr_q[index] :
        {slot_addr_q[index][ADDR_W-1:PAGE_SHIFT], offset};

    // The last chunk takes the beats left over, the others 16
    assign last_chunk = (CHUNK_W + 1)'(look_chunk[engine]) ==
        slot_chunks_q[index] - (CHUNK_W + 1)'(1);
    assign beats = last_chunk ? slot_len_q[index][BEAT_W-1:0] : '1;

    assign len = (engine == WRITE) ? LEN_W'(HEAD_FLITS) + LEN_W'(beats) + LEN_W'(1) :
        LEN_W'(HEAD_FLITS);

    assign tag = '{
            gen: slot_gen_i[index],
            chunk: look_chunk[engine],
            slot: look_slot[engine],
            kind: (engine == WRITE) ? KIND_WRITE : KIND_READ
        };

    assign attr = '{
            region: slot_region_q[index],
            qos: slot_qos_q[index],
            prot: slot_prot_q[index],
            cache: slot_cache_q[index],
            lock: slot_lock_q[index],
            burst: slot_burst_q[index],
            size: slot_size_q[index],
            beats: beats,
            id: MAX_ID_W'(slot_id_q[index]),
            addr: MAX_ADDR_W'(addr)
        };

    assign look_header[engine] = {attr, tag_head(slot_dst_q[index], coord_i, tag, len)};
    assign look_rule3[engine] = slot_rule3_q[index];
  end

  assign read_chunks = slot_chunks_q[look_slot[READ][SLOT_IDX_W-1:0]];

  // Read engine
  logic [ENGINES-1:0]             head_want;
  logic [ENGINES-1:0]             head_grant;
  logic [ENGINES-1:0][SLOT_W-1:0] head_slot;
  logic [ENGINES-1:0]             engine_idle;

  bk_ni_req_rd #(
    .FLIT_W  (FLIT_W),
    .NI_SLOTS(NI_SLOTS)
  ) u_rd (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .push_i           (take[READ] && !alloc_local_o),
    .push_slot_i      (alloc_slot_o),
    .push_room_o      (read_room),
    .slot_busy_i      (slot_busy_i),
    .slot_stop_i      (slot_stop_i),
    .slot_done_i      (slot_done_i),
    .look_slot_o      (look_slot[READ]),
    .look_chunk_o     (look_chunk[READ]),
    .look_header_i    (look_header[READ]),
    .look_chunks_i    (read_chunks),
    .look_rule3_i     (look_rule3[READ]),
    .rsv_valid_o      (rsv_valid_o),
    .rsv_ready_i      (rsv_ready_i),
    .rsv_slot_o       (rsv_slot_o),
    .rsv_chunk_o      (rsv_chunk_o),
    .rsv_active_o     (rsv_active_o),
    .rsv_active_slot_o(rsv_active_slot_o),
    .pkt_tvalid_o     (rd_pkt_tvalid_o),
    .pkt_tready_i     (rd_pkt_tready_i),
    .pkt_tdata_o      (rd_pkt_tdata_o),
    .pkt_tlast_o      (rd_pkt_tlast_o),
    .head_want_o      (head_want[READ]),
    .head_grant_i     (head_grant[READ]),
    .head_slot_o      (head_slot[READ]),
    .idle_o           (engine_idle[READ])
  );

  // Write engine and write-data buffer
  bk_ni_req_wr #(
    .DATA_W  (DATA_W),
    .FLIT_W  (FLIT_W),
    .NI_SLOTS(NI_SLOTS),
    .W_BLOCKS(W_BLOCKS)
  ) u_wr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .aw_accept_i  (s_awvalid_i && s_awready_o),
    .aw_len_i     (s_awlen_i),
    .s_wvalid_i   (s_wvalid_i),
    .s_wready_o   (s_wready_o),
    .s_wdata_i    (s_wdata_i),
    .s_wstrb_i    (s_wstrb_i),
    .s_wlast_i    (s_wlast_i),
    .push_i       (take[WRITE]),
    .push_slot_i  (alloc_slot_o),
    .push_len_i   (req_len[WRITE]),
    .push_drop_i  (alloc_local_o),
    .push_room_o  (write_room),
    .slot_busy_i  (slot_busy_i),
    .slot_stop_i  (slot_stop_i),
    .slot_done_i  (slot_done_i),
    .look_slot_o  (look_slot[WRITE]),
    .look_chunk_o (look_chunk[WRITE]),
    .look_header_i(look_header[WRITE]),
    .look_rule3_i (look_rule3[WRITE]),
    .pkt_tvalid_o (wr_pkt_tvalid_o),
    .pkt_tready_i (wr_pkt_tready_i),
    .pkt_tdata_o  (wr_pkt_tdata_o),
    .pkt_tlast_o  (wr_pkt_tlast_o),
    .head_want_o  (head_want[WRITE]),
    .head_grant_i (head_grant[WRITE]),
    .head_slot_o  (head_slot[WRITE]),
    .wdone_o      (wdone_o),
    .wdone_slot_o (wdone_slot_o),
    .idle_o       (engine_idle[WRITE])
  );

  // Offer one new head per cycle, reads and writes by turns, so that each
  // sent chunk is reported on its own
  logic prefer_write_head_q;

  assign head_grant[WRITE] = head_want[WRITE] && (!head_want[READ] || prefer_write_head_q);
  assign head_grant[READ]  = head_want[READ] && !head_grant[WRITE];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_write_head_q <= 1'b0;
    end else if (&head_want) begin
      prefer_write_head_q <= head_grant[READ];
    end
  end

  assign sent_valid_o = |head_grant;
  assign sent_slot_o  = head_grant[WRITE] ? head_slot[WRITE] : head_slot[READ];

  // Status
  assign request_o    = alloc_valid_o;
  assign idle_o       = &chan_idle && &engine_idle;

  // Assertions
  a_alloc_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(take))
  else $error("bk_ni_req: two allocations in one cycle");

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_o |->
      slot_free_i[free_slot] && !slot_busy_i[free_slot] && !slot_stop_i[free_slot])
  else $error("bk_ni_req: allocation of slot %0d, which is not free", free_slot);

  a_alloc_chunks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_o |->
      (alloc_local_o ? alloc_chunks_o == '0 :
      alloc_chunks_o >= (CHUNK_W + 1)'(1) && alloc_chunks_o <= (CHUNK_W + 1)'(MAX_CHUNKS)))
  else $error("bk_ni_req: allocation with %0d chunks", alloc_chunks_o);

  a_sent_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(head_grant))
  else $error("bk_ni_req: two heads offered for the first time in one cycle");

  a_sent_not_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_valid_o |->
      !slot_stop_i[sent_slot_o[SLOT_IDX_W-1:0]] && slot_busy_i[sent_slot_o[SLOT_IDX_W-1:0]])
  else $error("bk_ni_req: chunk of stopped or idle slot %0d sent", sent_slot_o);

  head_t sent_head;

  assign sent_head = head_grant[WRITE] ? head_t'(wr_pkt_tdata_o[HEAD_W-1:0]) :
      head_t'(rd_pkt_tdata_o[HEAD_W-1:0]);

  a_sent_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_valid_o |-> head_tag(
      sent_head
  ).slot == sent_slot_o && sent_head.src == coord_i && head_tag(
      sent_head
  ).gen == slot_gen_i[sent_slot_o[SLOT_IDX_W-1:0]])
  else $error("bk_ni_req: head of slot %0d with a wrong tag, source or generation", sent_slot_o);

endmodule
