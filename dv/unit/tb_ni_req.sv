// NI request side unit testbench

module tb_ni_req;
  import bk_pkg::*;
  import bk_axi_pkg::*;

  parameter int unsigned COLS = 12;
  parameter int unsigned ROWS = 8;
  parameter int unsigned DATA_W = 256;
  parameter int unsigned FLIT_W = 288;
  parameter int unsigned ADDR_W = 40;
  parameter int unsigned ID_W = 6;
  parameter int unsigned TILE_SHIFT = 28;
  parameter int unsigned NI_SLOTS = 16;
  parameter int unsigned W_BLOCKS = 2;

  localparam int unsigned HEAD_FLITS = req_header_flits(FLIT_W);
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned MAX_SIZE = $clog2(STRB_W);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned ROB_BLOCKS = 4;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned READ = 0;
  localparam int unsigned WRITE = 1;

  // Targets of the network interface specification (section Performance)
  localparam int unsigned LATENCY_BOUND = 4;
  localparam real BANDWIDTH_BOUND = 0.85;

  localparam coord_t COORD = '{y: 4'd2, x: 4'd5};
  localparam logic [3:0] MODIFIABLE = 4'b0011;
  localparam logic [3:0] DEVICE = 4'b0000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Device under test
  logic                                     s_awvalid;
  logic                                     s_awready;
  logic      [        ID_W-1:0]             s_awid;
  logic      [      ADDR_W-1:0]             s_awaddr;
  logic      [   AXI_LEN_W-1:0]             s_awlen;
  logic      [  AXI_SIZE_W-1:0]             s_awsize;
  logic      [ AXI_BURST_W-1:0]             s_awburst;
  logic                                     s_awlock;
  logic      [ AXI_CACHE_W-1:0]             s_awcache;
  logic      [  AXI_PROT_W-1:0]             s_awprot;
  logic      [   AXI_QOS_W-1:0]             s_awqos;
  logic      [AXI_REGION_W-1:0]             s_awregion;
  logic                                     s_wvalid;
  logic                                     s_wready;
  logic      [      DATA_W-1:0]             s_wdata;
  logic      [      STRB_W-1:0]             s_wstrb;
  logic                                     s_wlast;
  logic                                     s_arvalid;
  logic                                     s_arready;
  logic      [        ID_W-1:0]             s_arid;
  logic      [      ADDR_W-1:0]             s_araddr;
  logic      [   AXI_LEN_W-1:0]             s_arlen;
  logic      [  AXI_SIZE_W-1:0]             s_arsize;
  logic      [ AXI_BURST_W-1:0]             s_arburst;
  logic                                     s_arlock;
  logic      [ AXI_CACHE_W-1:0]             s_arcache;
  logic      [  AXI_PROT_W-1:0]             s_arprot;
  logic      [   AXI_QOS_W-1:0]             s_arqos;
  logic      [AXI_REGION_W-1:0]             s_arregion;
  logic      [             1:0]             pkt_tvalid;
  logic      [             1:0]             pkt_tready;
  logic      [             1:0][FLIT_W-1:0] pkt_tdata;
  logic      [             1:0]             pkt_tlast;
  logic      [    NI_SLOTS-1:0]             slot_free;
  logic      [    NI_SLOTS-1:0]             slot_busy;
  logic      [    NI_SLOTS-1:0]             slot_gen;
  logic      [    NI_SLOTS-1:0]             slot_stop;
  logic      [    NI_SLOTS-1:0][ CHUNK_W:0] slot_done;
  logic                                     alloc_valid;
  logic      [      SLOT_W-1:0]             alloc_slot;
  ni_kind_e                                 alloc_kind;
  logic      [        ID_W-1:0]             alloc_id;
  coord_t                                   alloc_dst;
  logic      [   AXI_LEN_W-1:0]             alloc_len;
  logic      [       CHUNK_W:0]             alloc_chunks;
  logic                                     alloc_lock;
  logic                                     alloc_local;
  axi_resp_e                                alloc_local_resp;
  logic                                     sent_valid;
  logic      [      SLOT_W-1:0]             sent_slot;
  logic                                     rsv_valid;
  logic                                     rsv_ready;
  logic      [      SLOT_W-1:0]             rsv_slot;
  logic      [     CHUNK_W-1:0]             rsv_chunk;
  logic                                     rsv_active;
  logic      [      SLOT_W-1:0]             rsv_active_slot;
  logic      [DEAD_ENTRIES-1:0]             dead_valid;
  coord_t    [DEAD_ENTRIES-1:0]             dead_tile;
  logic                                     request;
  logic                                     idle;

  bk_ni_req #(
    .COLS      (COLS),
    .ROWS      (ROWS),
    .DATA_W    (DATA_W),
    .FLIT_W    (FLIT_W),
    .ADDR_W    (ADDR_W),
    .ID_W      (ID_W),
    .TILE_SHIFT(TILE_SHIFT),
    .NI_SLOTS  (NI_SLOTS),
    .W_BLOCKS  (W_BLOCKS)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .coord_i           (COORD),
    .s_awvalid_i       (s_awvalid),
    .s_awready_o       (s_awready),
    .s_awid_i          (s_awid),
    .s_awaddr_i        (s_awaddr),
    .s_awlen_i         (s_awlen),
    .s_awsize_i        (s_awsize),
    .s_awburst_i       (s_awburst),
    .s_awlock_i        (s_awlock),
    .s_awcache_i       (s_awcache),
    .s_awprot_i        (s_awprot),
    .s_awqos_i         (s_awqos),
    .s_awregion_i      (s_awregion),
    .s_wvalid_i        (s_wvalid),
    .s_wready_o        (s_wready),
    .s_wdata_i         (s_wdata),
    .s_wstrb_i         (s_wstrb),
    .s_wlast_i         (s_wlast),
    .s_arvalid_i       (s_arvalid),
    .s_arready_o       (s_arready),
    .s_arid_i          (s_arid),
    .s_araddr_i        (s_araddr),
    .s_arlen_i         (s_arlen),
    .s_arsize_i        (s_arsize),
    .s_arburst_i       (s_arburst),
    .s_arlock_i        (s_arlock),
    .s_arcache_i       (s_arcache),
    .s_arprot_i        (s_arprot),
    .s_arqos_i         (s_arqos),
    .s_arregion_i      (s_arregion),
    .rd_pkt_tvalid_o   (pkt_tvalid[READ]),
    .rd_pkt_tready_i   (pkt_tready[READ]),
    .rd_pkt_tdata_o    (pkt_tdata[READ]),
    .rd_pkt_tlast_o    (pkt_tlast[READ]),
    .wr_pkt_tvalid_o   (pkt_tvalid[WRITE]),
    .wr_pkt_tready_i   (pkt_tready[WRITE]),
    .wr_pkt_tdata_o    (pkt_tdata[WRITE]),
    .wr_pkt_tlast_o    (pkt_tlast[WRITE]),
    .slot_free_i       (slot_free),
    .slot_busy_i       (slot_busy),
    .slot_gen_i        (slot_gen),
    .slot_stop_i       (slot_stop),
    .slot_done_i       (slot_done),
    .alloc_valid_o     (alloc_valid),
    .alloc_slot_o      (alloc_slot),
    .alloc_kind_o      (alloc_kind),
    .alloc_id_o        (alloc_id),
    .alloc_dst_o       (alloc_dst),
    .alloc_len_o       (alloc_len),
    .alloc_chunks_o    (alloc_chunks),
    .alloc_lock_o      (alloc_lock),
    .alloc_local_o     (alloc_local),
    .alloc_local_resp_o(alloc_local_resp),
    .sent_valid_o      (sent_valid),
    .sent_slot_o       (sent_slot),
    .rsv_valid_o       (rsv_valid),
    .rsv_ready_i       (rsv_ready),
    .rsv_slot_o        (rsv_slot),
    .rsv_chunk_o       (rsv_chunk),
    .rsv_active_o      (rsv_active),
    .rsv_active_slot_o (rsv_active_slot),
    .dead_valid_i      (dead_valid),
    .dead_tile_i       (dead_tile),
    .request_o         (request),
    .idle_o            (idle)
  );

  // One AXI4 request of the master, with its reference and its progress
  class txn_c;
    int unsigned              serial;
    ni_kind_e                 kind;
    logic        [  ID_W-1:0] id;
    logic        [      63:0] addr;
    int unsigned              len;
    int unsigned              size;
    axi_burst_e               burst;
    logic                     lock;
    logic        [       3:0] cache;
    logic        [       2:0] prot;
    logic        [       3:0] qos;
    logic        [       3:0] region;
    logic        [DATA_W-1:0] data          [];
    logic        [STRB_W-1:0] strb          [];
    bit                       decerr;
    coord_t                   dst;
    int unsigned              chunks;
    bit                       accepted;
    bit                       allocated;
    bit                       local_answer;
    bit                       stopped;
    bit                       hold;
    bit                       w_hold;
    bit                       freed;
    int                       slot;
    int unsigned              sent;
    int unsigned              received;
    int unsigned              rsv;
    int unsigned              released;
    int unsigned              w_driven;
    int unsigned              w_taken;
    longint                   accept_cycle;
    longint                   alloc_cycle;
    longint                   rsv_cycle     [MAX_CHUNKS];
    longint                   w_last_cycle  [MAX_CHUNKS];
    bit                       chunk_sent    [MAX_CHUNKS];
    bit                       chunk_received[MAX_CHUNKS];
    bit                       sent_gen      [MAX_CHUNKS];
  endclass

  // A completion on its way back from the target
  class completion_c;
    txn_c   txn;
    int     slot;
    bit     gen;
    longint due;
  endclass

  // Scenario settings
  int unsigned              pkt_ready_pct    [       2];
  int unsigned              rsv_pct;
  int unsigned              aw_gap_pct;
  int unsigned              ar_gap_pct;
  int unsigned              w_gap_pct;
  int unsigned              complete_min;
  int unsigned              complete_max;
  int unsigned              free_min;
  int unsigned              free_max;
  int unsigned              stop_per_mille;

  // Master state
  txn_c                     all_txns         [       $];
  txn_c                     aw_issue         [       $];
  txn_c                     ar_issue         [       $];
  txn_c                     w_issue          [       $];
  txn_c                     aw_accepted      [       $];
  txn_c                     ar_accepted      [       $];
  int unsigned              w_owed;
  int unsigned              serial;
  bit                       aw_taken;
  bit                       ar_taken;
  bit                       w_taken;

  // Response side model: slots, completions, read-data blocks
  bit                       live             [NI_SLOTS];
  bit                       gen              [NI_SLOTS];
  bit                       stop             [NI_SLOTS];
  int                       owed             [NI_SLOTS] [2];
  int unsigned              done             [NI_SLOTS];
  txn_c                     holder           [NI_SLOTS];
  longint                   free_at          [NI_SLOTS];
  completion_c              completions      [       $];
  longint                   block_returns    [       $];
  int unsigned              blocks_used;
  txn_c                     rsv_order        [       $];
  int unsigned              rsv_next_chunk;

  // Packet monitors
  bit                       in_packet        [       2];
  txn_c                     packet_txn       [       2];
  logic        [FLIT_W-1:0] flits            [       2] [$];
  bit                       stalled          [       2];
  logic        [FLIT_W-1:0] stalled_data     [       2];
  logic                     stalled_last     [       2];

  // Results
  int unsigned              errors;
  longint                   cycle;
  longint                   scenario_start;
  int unsigned              packets;
  int unsigned              local_answers;
  int unsigned              stops;
  int unsigned              late_completions;
  int unsigned              rule2_waits;
  int unsigned              max_latency      [       2];
  int unsigned              latency_samples  [       2];
  bit                       measure_latency;
  longint                   w_first_cycle;
  longint                   w_last_cycle;
  int unsigned              w_beats;
  string                    scenario;

  // Count the dropped chunks that the stop scenario must reach
  int unsigned              write_drops;
  int unsigned              read_skips;

  always @(negedge clk) begin
    if (rst_n) begin
      if (u_dut.u_wr.skip || u_dut.u_wr.discard) write_drops++;
      if ((u_dut.u_rd.advance && u_dut.u_rd.stopped) || u_dut.u_rd.discard) read_skips++;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL %s cycle %0d: %s", scenario, cycle, message);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return (high <= low) ? low : $urandom_range(high, low);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Reference decode, chunks and byte ranges
  function automatic void decode(txn_c txn);
    logic [63:0] high;
    high       = txn.addr >> (TILE_SHIFT + 2 * COORD_W);
    txn.dst.x  = txn.addr[TILE_SHIFT+:COORD_W];
    txn.dst.y  = txn.addr[TILE_SHIFT+COORD_W+:COORD_W];
    txn.decerr = high != 0 || txn.dst.x >= COLS || txn.dst.y >= ROWS;
    if ((txn.burst == BURST_FIXED || txn.burst == BURST_WRAP || txn.lock) && txn.len < 16) begin
      txn.chunks = 1;
    end else begin
      txn.chunks = (txn.len + 16) / 16;
    end
  endfunction

  function automatic logic [63:0] aligned_addr(txn_c txn);
    return txn.addr & ~((64'd1 << txn.size) - 64'd1);
  endfunction

  function automatic logic [63:0] chunk_addr(txn_c txn, int unsigned chunk);
    if (chunk == 0) return txn.addr;
    return aligned_addr(txn) + (64'(chunk) * 16 << txn.size);
  endfunction

  function automatic int unsigned chunk_beats(txn_c txn, int unsigned chunk);
    int unsigned left;
    left = txn.len + 1 - 16 * chunk;
    return (left > 16) ? 16 : left;
  endfunction

  function automatic void byte_range(txn_c txn, output logic [63:0] first,
                                     output logic [63:0] last);
    logic [63:0] container;
    unique case (txn.burst)
      BURST_FIXED: begin
        first = aligned_addr(txn);
        last  = first + (64'd1 << txn.size) - 1;
      end
      BURST_WRAP: begin
        container = 64'(txn.len + 1) << txn.size;
        first     = txn.addr & ~(container - 1);
        last      = first + container - 1;
      end
      default: begin
        first = aligned_addr(txn);
        last  = first + (64'(txn.len + 1) << txn.size) - 1;
      end
    endcase
  endfunction

  // Rule 2 orders requests of one channel, ID and destination that are
  // non-modifiable or overlap
  function automatic bit ordered(txn_c older, txn_c younger);
    logic [63:0] first_a;
    logic [63:0] last_a;
    logic [63:0] first_b;
    logic [63:0] last_b;
    if (older.kind != younger.kind || older.id != younger.id || older.dst != younger.dst) begin
      return 1'b0;
    end
    if (!older.cache[1] || !younger.cache[1]) return 1'b1;
    byte_range(older, first_a, last_a);
    byte_range(younger, first_b, last_b);
    return first_a <= last_b && first_b <= last_a;
  endfunction

  function automatic bit dead_listed(coord_t tile);
    for (int entry = 0; entry < DEAD_ENTRIES; entry++) begin
      if (dead_valid[entry] && dead_tile[entry] == tile) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit rule3(txn_c txn);
    return !txn.cache[1] && txn.chunks > 1;
  endfunction

  // Build requests
  function automatic logic [63:0] tile_addr(coord_t tile, logic [63:0] offset);
    return (64'(tile.y) << (TILE_SHIFT + COORD_W)) | (64'(tile.x) << TILE_SHIFT) | offset;
  endfunction

  function automatic txn_c make_txn(
      ni_kind_e kind, int unsigned id, logic [63:0] addr, int unsigned len, int unsigned size,
      axi_burst_e burst = BURST_INCR, logic [3:0] cache = MODIFIABLE, logic lock = 1'b0);
    txn_c txn;
    txn        = new();
    txn.serial = serial++;
    txn.kind   = kind;
    txn.id     = ID_W'(id);
    txn.addr   = addr;
    txn.len    = len;
    txn.size   = size;
    txn.burst  = burst;
    txn.cache  = cache;
    txn.lock   = lock;
    txn.prot   = 3'($urandom);
    txn.qos    = 4'($urandom);
    txn.region = 4'($urandom);
    txn.slot   = -1;
    if (kind == KIND_WRITE) begin
      txn.data = new[len + 1];
      txn.strb = new[len + 1];
      for (int beat = 0; beat <= len; beat++) begin
        for (int word = 0; word < DATA_W / 32; word++) begin
          txn.data[beat][32*word+:32] = $urandom;
        end
        txn.strb[beat] = STRB_W'({$urandom, $urandom});
      end
    end
    decode(txn);
    return txn;
  endfunction

  // A legal burst of any type at a random tile, page and offset
  function automatic txn_c random_txn(ni_kind_e kind, int unsigned ids, int unsigned pages,
                                      int unsigned tiles);
    coord_t             tile;
    int unsigned        size;
    int unsigned        len;
    int unsigned        bytes;
    int unsigned        offset;
    int unsigned        kind_pick;
    axi_burst_e         burst;
    logic               lock;
    logic        [63:0] page;
    int unsigned        id;
    logic        [63:0] addr;
    logic        [ 3:0] cache;
    tile.x    = COORD_W'(pick(0, (tiles < COLS ? tiles : COLS) - 1));
    tile.y    = COORD_W'(pick(0, (tiles < ROWS ? tiles : ROWS) - 1));
    page      = 64'(pick(0, pages - 1)) << 12;
    size      = pick(0, MAX_SIZE);
    lock      = 1'b0;
    kind_pick = pick(0, 99);
    if (kind_pick < 12) begin
      burst = BURST_FIXED;
      len   = pick(0, 15);
    end else if (kind_pick < 24) begin
      burst = BURST_WRAP;
      len   = (2 << pick(0, 3)) - 1;
    end else begin
      burst = BURST_INCR;
      len   = chance(50) ? pick(0, 15) : pick(0, 255);
      if (kind_pick < 30) begin
        lock = 1'b1;
        len  = pick(0, 15);
      end
    end
    bytes = (len + 1) << size;
    if (burst == BURST_INCR && bytes > PAGE_BYTES) begin
      len   = (PAGE_BYTES >> size) - 1;
      bytes = PAGE_BYTES;
    end
    if (burst == BURST_INCR) begin
      offset = pick(0, PAGE_BYTES - bytes);
      if (chance(50)) offset = offset & ~((1 << size) - 1);
    end else begin
      offset = pick(0, PAGE_BYTES - 1) & ~((1 << size) - 1);
    end
    id    = pick(0, ids - 1);
    addr  = tile_addr(tile, page | 64'(offset));
    cache = chance(70) ? MODIFIABLE : 4'($urandom) & 4'b1101;
    return make_txn(kind, id, addr, len, size, burst, cache, lock);
  endfunction

  function automatic void issue(txn_c txn);
    all_txns.push_back(txn);
    if (txn.kind == KIND_WRITE) begin
      aw_issue.push_back(txn);
      w_issue.push_back(txn);
    end else begin
      ar_issue.push_back(txn);
    end
  endfunction

  // Drive the inputs of the next cycle
  task automatic drive();
    txn_c txn;

    // Hold each AW and AR until it is taken
    if (aw_taken) s_awvalid = 1'b0;
    if (ar_taken) s_arvalid = 1'b0;
    if (w_taken) s_wvalid = 1'b0;
    aw_taken = 1'b0;
    ar_taken = 1'b0;
    w_taken  = 1'b0;
    if (!s_awvalid) begin
      if (aw_issue.size() != 0 && !chance(aw_gap_pct)) begin
        txn        = aw_issue[0];
        s_awvalid  = 1'b1;
        s_awid     = txn.id;
        s_awaddr   = ADDR_W'(txn.addr);
        s_awlen    = AXI_LEN_W'(txn.len);
        s_awsize   = AXI_SIZE_W'(txn.size);
        s_awburst  = txn.burst;
        s_awlock   = txn.lock;
        s_awcache  = txn.cache;
        s_awprot   = txn.prot;
        s_awqos    = txn.qos;
        s_awregion = txn.region;
      end
    end

    if (!s_arvalid) begin
      if (ar_issue.size() != 0 && !chance(ar_gap_pct)) begin
        txn        = ar_issue[0];
        s_arvalid  = 1'b1;
        s_arid     = txn.id;
        s_araddr   = ADDR_W'(txn.addr);
        s_arlen    = AXI_LEN_W'(txn.len);
        s_arsize   = AXI_SIZE_W'(txn.size);
        s_arburst  = txn.burst;
        s_arlock   = txn.lock;
        s_arcache  = txn.cache;
        s_arprot   = txn.prot;
        s_arqos    = txn.qos;
        s_arregion = txn.region;
      end
    end

    // W in AW order, offered also before its AW is taken
    if (!s_wvalid) begin
      if (w_issue.size() != 0 && !w_issue[0].w_hold && !chance(w_gap_pct)) begin
        txn      = w_issue[0];
        s_wvalid = 1'b1;
        s_wdata  = txn.data[txn.w_driven];
        s_wstrb  = txn.strb[txn.w_driven];
        s_wlast  = txn.w_driven == txn.len;
      end
    end

    for (int stream = 0; stream < 2; stream++) begin
      pkt_tready[stream] = chance(pkt_ready_pct[stream]);
    end
    // Like bk_ni_rob, grant a reservation for a stopped slot at once
    rsv_ready = (blocks_used < ROB_BLOCKS && chance(rsv_pct)) ||
        (rsv_valid && 32'(rsv_slot) < NI_SLOTS && live[rsv_slot] && stop[rsv_slot]);

    for (int slot = 0; slot < NI_SLOTS; slot++) begin
      slot_busy[slot] = live[slot];
      slot_free[slot] = !live[slot] && owed[slot][gen[slot]] == 0;
      slot_gen[slot]  = gen[slot];
      slot_stop[slot] = live[slot] && stop[slot];
      slot_done[slot] = (CHUNK_W + 1)'(done[slot]);
    end
  endtask

  // Response side. The target answers once the whole packet has arrived.
  task automatic complete_later(txn_c txn, int slot, bit sent_gen);
    completion_c completion;
    completion      = new();
    completion.txn  = txn;
    completion.slot = slot;
    completion.gen  = sent_gen;
    completion.due  = cycle + pick(complete_min, complete_max);
    completions.push_back(completion);
  endtask

  task automatic stop_slot(int slot);
    txn_c txn;
    txn                   = holder[slot];
    owed[slot][gen[slot]] = txn.sent - done[slot];
    gen[slot]             = !gen[slot];
    stop[slot]            = 1'b1;
    txn.stopped           = 1'b1;
    stops++;
  endtask

  function automatic bit slot_answered(int slot);
    txn_c txn;
    txn = holder[slot];
    if (txn.local_answer || stop[slot]) return 1'b1;
    if (txn.kind == KIND_READ && txn.rsv != txn.chunks) return 1'b0;
    return done[slot] == txn.chunks;
  endfunction

  task automatic update_model();
    completion_c completion;
    txn_c        txn;
    int          index;

    // Take completions, late ones only lower the owed count
    index = 0;
    while (index < completions.size()) begin
      completion = completions[index];
      if (completion.txn.hold || completion.due > cycle) begin
        index++;
        continue;
      end
      completions.delete(index);
      if (live[completion.slot] && holder[completion.slot] == completion.txn &&
          gen[completion.slot] == completion.gen) begin
        done[completion.slot]++;
        if (completion.txn.kind == KIND_READ) begin
          completion.txn.released++;
          block_returns.push_back(cycle + pick(1, 8));
        end
      end else begin
        owed[completion.slot][completion.gen]--;
        late_completions++;
        if (owed[completion.slot][completion.gen] < 0) fail("owed count below zero");
      end
    end

    // Give back read-data blocks as their beats leave
    index = 0;
    while (index < block_returns.size()) begin
      if (block_returns[index] <= cycle) begin
        block_returns.delete(index);
        blocks_used--;
      end else begin
        index++;
      end
    end

    // Free a slot once its answer is delivered. A stopped read gives back its
    // blocks as its error beats leave.
    for (int slot = 0; slot < NI_SLOTS; slot++) begin
      if (!live[slot]) continue;
      txn = holder[slot];
      if (stop[slot] && txn.kind == KIND_READ) begin
        while (txn.released < txn.rsv) begin
          block_returns.push_back(cycle + pick(1, 8));
          txn.released++;
        end
      end
      // The error answer of a stopped read takes a cycle a beat on R
      if (free_at[slot] < 0 && slot_answered(slot)) begin
        free_at[slot] = cycle + pick(free_min, free_max);
        if (stop[slot] && txn.kind == KIND_READ) free_at[slot] += txn.len + 1;
      end
      if (free_at[slot] >= 0 && free_at[slot] <= cycle) begin
        txn = holder[slot];
        if (txn.kind == KIND_READ) begin
          blocks_used -= txn.rsv - txn.released;
          txn.released = txn.rsv;
        end
        txn.freed    = 1'b1;
        live[slot]   = 1'b0;
        stop[slot]   = 1'b0;
        done[slot]   = 0;
        holder[slot] = null;
      end
    end

    // Time out a transaction now and then
    if (stop_per_mille != 0 && $urandom_range(999, 0) < stop_per_mille) begin
      index = pick(0, NI_SLOTS - 1);
      if (live[index] && !stop[index] && !holder[index].local_answer &&
          done[index] < holder[index].chunks) begin
        stop_slot(index);
      end
    end
  endtask

  // Drop from the reservation order the stopped reads that the engine left
  // before the read it now reserves for
  task automatic skip_stopped(int slot);
    while (rsv_order.size() != 0 && rsv_order[0].stopped &&
           (rsv_order[0].slot != slot || holder[slot] != rsv_order[0])) begin
      void'(rsv_order.pop_front());
      rsv_next_chunk = 0;
    end
  endtask

  // Check a finished packet against the reference
  task automatic check_packet(int stream);
    head_t                               head;
    ni_tag_t                             tag;
    req_attr_t                           attr;
    logic        [HEAD_FLITS*FLIT_W-1:0] header;
    txn_c                                txn;
    int unsigned                         beats;
    int unsigned                         first_beat;
    logic        [           FLIT_W-1:0] expected;

    packets++;
    header = '0;
    for (int flit = 0; flit < HEAD_FLITS; flit++) begin
      header[flit*FLIT_W+:FLIT_W] = flits[stream][flit];
    end
    head = head_t'(header[HEAD_W-1:0]);
    tag  = head_tag(head);
    attr = req_attr_t'(header[HEAD_W+:$bits(req_attr_t)]);

    txn  = packet_txn[stream];
    if (txn == null || 32'(tag.slot) != txn.slot) begin
      fail($sformatf("packet for slot %0d, which held nothing at its head", tag.slot));
      return;
    end
    if (tag.kind != txn.kind || 32'(tag.kind) != stream) begin
      fail($sformatf(
           "packet kind %0d on stream %0d for a kind %0d request", tag.kind, stream, txn.kind));
      return;
    end
    if (txn.local_answer) fail($sformatf("packet of locally answered request %0d", txn.serial));
    if (tag.chunk >= txn.chunks) begin
      fail($sformatf("chunk %0d of a %0d-chunk request", tag.chunk, txn.chunks));
      return;
    end
    if (!txn.chunk_sent[tag.chunk]) fail($sformatf("chunk %0d never reported sent", tag.chunk));
    if (txn.chunk_received[tag.chunk]) fail($sformatf("chunk %0d sent twice", tag.chunk));
    txn.chunk_received[tag.chunk] = 1'b1;
    txn.received++;
    complete_later(txn, tag.slot, txn.sent_gen[tag.chunk]);

    beats = chunk_beats(txn, tag.chunk);
    if (tag.gen != txn.sent_gen[tag.chunk]) fail("generation differs from the slot's at sending");
    if (head.dst != txn.dst || head.src != COORD) fail("destination or source wrong");
    if (32'(head.len) != HEAD_FLITS + (stream == WRITE ? beats : 0)) begin
      fail($sformatf("header length %0d for %0d beats", head.len, beats));
    end
    if (flits[stream].size() != 32'(head.len)) begin
      fail($sformatf("%0d flits, header length %0d", flits[stream].size(), head.len));
    end
    if ((header >> REQ_HEADER_BITS) != '0) fail("header padding not zero");
    if (attr.addr != chunk_addr(txn, tag.chunk)) begin
      fail($sformatf(
           "chunk %0d of request %0d at %h, expected %h",
           tag.chunk,
           txn.serial,
           attr.addr,
           chunk_addr(
               txn, tag.chunk
           )
           ));
    end
    if (attr.id != MAX_ID_W'(txn.id) || 32'(attr.beats) != beats - 1 ||
        32'(attr.size) != txn.size || attr.burst != txn.burst || attr.lock != txn.lock ||
        attr.cache != txn.cache || attr.prot != txn.prot || attr.qos != txn.qos ||
        attr.region != txn.region) begin
      fail($sformatf("attributes of chunk %0d of request %0d differ", tag.chunk, txn.serial));
    end

    if (stream == WRITE) begin
      first_beat = 16 * tag.chunk;
      for (int beat = 0; beat < beats && HEAD_FLITS + beat < flits[stream].size(); beat++) begin
        expected = FLIT_W'({txn.strb[first_beat+beat], txn.data[first_beat+beat]});
        if (flits[stream][HEAD_FLITS+beat] != expected) begin
          fail($sformatf("beat %0d of chunk %0d of request %0d differs", beat, tag.chunk, txn.serial
               ));
        end
      end
    end
  endtask

  // Observe the cycle before its clock edge
  task automatic sample ();
    txn_c        txn;
    bit          new_head   [2];
    int          head_slot  [2];
    int unsigned chunk;
    int unsigned lowest;
    head_t       head;
    ni_tag_t     tag;
    axi_resp_e   local_resp;
    txn_c        older;

    if (!rst_n) begin
      if (s_awready || s_wready || s_arready || |pkt_tvalid || alloc_valid || rsv_valid ||
          sent_valid) begin
        fail("handshake offered during reset");
      end
      return;
    end

    // Master handshakes
    if (s_awvalid && s_awready) begin
      txn              = aw_issue.pop_front();
      txn.accepted     = 1'b1;
      txn.accept_cycle = cycle;
      aw_accepted.push_back(txn);
      w_owed += txn.len + 1;
      aw_taken = 1'b1;
    end
    if (s_arvalid && s_arready) begin
      txn              = ar_issue.pop_front();
      txn.accepted     = 1'b1;
      txn.accept_cycle = cycle;
      ar_accepted.push_back(txn);
      ar_taken = 1'b1;
    end
    if (s_wvalid && s_wready) begin
      w_taken = 1'b1;
      if (w_owed == 0) fail("W beat taken before its AW");
      else w_owed--;
      txn = w_issue[0];
      if (txn.w_driven % 16 == 15 || txn.w_driven == txn.len) begin
        txn.w_last_cycle[txn.w_driven/16] = cycle;
      end
      txn.w_driven++;
      if (txn.w_driven > txn.len) void'(w_issue.pop_front());
      if (w_beats == 0) w_first_cycle = cycle;
      w_last_cycle = cycle;
      w_beats++;
    end

    // Check allocations for channel order, the lowest free slot, local answers
    // and rule 2
    if (alloc_valid) begin
      if (alloc_kind == KIND_WRITE) begin
        txn = (aw_accepted.size() != 0) ? aw_accepted.pop_front() : null;
      end else begin
        txn = (ar_accepted.size() != 0) ? ar_accepted.pop_front() : null;
      end
      if (txn == null) begin
        fail("allocation without an accepted request");
      end else begin
        lowest = NI_SLOTS;
        for (int slot = NI_SLOTS - 1; slot >= 0; slot--) begin
          if (slot_free[slot]) lowest = slot;
        end
        if (32'(alloc_slot) != lowest)
          fail($sformatf("slot %0d allocated, lowest free is %0d", alloc_slot, lowest));
        if (alloc_id != txn.id || 32'(alloc_len) != txn.len || alloc_lock != txn.lock ||
            (!txn.decerr && alloc_dst != txn.dst)) begin
          fail($sformatf("allocation does not match request %0d", txn.serial));
        end
        txn.local_answer = txn.decerr || dead_listed(txn.dst);
        local_resp       = txn.decerr ? RESP_DECERR : RESP_SLVERR;
        if (alloc_local != txn.local_answer || (txn.local_answer && alloc_local_resp != local_resp))
        begin
          fail(
              $sformatf(
              "request %0d answered locally %0d with %0d", txn.serial, alloc_local, alloc_local_resp
              ));
        end
        if (32'(alloc_chunks) != (txn.local_answer ? 0 : txn.chunks)) begin
          fail($sformatf(
               "request %0d of %0d chunks allocated with %0d", txn.serial, txn.chunks, alloc_chunks
               ));
        end
        if (!txn.local_answer) begin
          for (int slot = 0; slot < NI_SLOTS; slot++) begin
            if (live[slot] && !holder[slot].local_answer && ordered(holder[slot], txn)) begin
              older = holder[slot];
              fail($sformatf(
                   "request %0d allocated behind ordered request %0d", txn.serial, older.serial));
            end
          end
        end
        if (32'(alloc_slot) < NI_SLOTS && !live[alloc_slot]) begin
          txn.allocated       = 1'b1;
          txn.alloc_cycle     = cycle;
          txn.slot            = alloc_slot;
          live[alloc_slot]    = 1'b1;
          stop[alloc_slot]    = 1'b0;
          done[alloc_slot]    = 0;
          holder[alloc_slot]  = txn;
          free_at[alloc_slot] = -1;
          if (txn.local_answer) local_answers++;
          else if (txn.kind == KIND_READ) rsv_order.push_back(txn);
        end
      end
    end

    // Reservations in AR order, one chunk at a time, and only for a read that
    // still holds its slot. A stopped read may leave before all its chunks are
    // reserved.
    if (rsv_valid) begin
      if (32'(rsv_slot) >= NI_SLOTS || !live[rsv_slot] || holder[rsv_slot] == null ||
          holder[rsv_slot].kind != KIND_READ || holder[rsv_slot].local_answer) begin
        fail($sformatf(
             "reservation for slot %0d chunk %0d, which holds no read in the mesh",
             rsv_slot,
             rsv_chunk
             ));
      end
    end
    if (rsv_active || rsv_valid) begin
      skip_stopped(rsv_valid ? int'(rsv_slot) : int'(rsv_active_slot));
    end
    if (rsv_active) begin
      if (rsv_order.size() == 0 || 32'(rsv_active_slot) != rsv_order[0].slot) begin
        fail($sformatf("reservation of slot %0d shown active out of order", rsv_active_slot));
      end
    end
    if (rsv_valid && rsv_ready) begin
      if (rsv_order.size() == 0) begin
        fail("reservation without a read waiting for it");
      end else begin
        txn = rsv_order[0];
        if (32'(rsv_slot) != txn.slot || 32'(rsv_chunk) != rsv_next_chunk || !rsv_active) begin
          fail($sformatf("reservation of slot %0d chunk %0d", rsv_slot, rsv_chunk));
          fail($sformatf("expected slot %0d chunk %0d", txn.slot, rsv_next_chunk));
        end
        txn.rsv_cycle[rsv_next_chunk] = cycle;
        txn.rsv++;
        if (32'(rsv_slot) < NI_SLOTS && stop[rsv_slot]) txn.released++;
        else blocks_used++;
        rsv_next_chunk++;
        if (rsv_next_chunk == txn.chunks) begin
          void'(rsv_order.pop_front());
          rsv_next_chunk = 0;
        end
      end
    end

    // Packet streams: stable offers and new heads
    for (int stream = 0; stream < 2; stream++) begin
      new_head[stream]  = 1'b0;
      head_slot[stream] = -1;
      if (stalled[stream] && (!pkt_tvalid[stream] || pkt_tdata[stream] != stalled_data[stream] ||
                              pkt_tlast[stream] != stalled_last[stream])) begin
        fail($sformatf("stream %0d changed its offer before READY", stream));
      end
      if (pkt_tvalid[stream] && !in_packet[stream]) begin
        new_head[stream]  = 1'b1;
        in_packet[stream] = 1'b1;
        head              = head_t'(pkt_tdata[stream][HEAD_W-1:0]);
        head_slot[stream] = int'(head_tag(head).slot);
      end
      stalled[stream]      = pkt_tvalid[stream] && !pkt_tready[stream];
      stalled_data[stream] = pkt_tdata[stream];
      stalled_last[stream] = pkt_tlast[stream];
    end

    // A chunk counts as sent when its head is first offered
    if (new_head[READ] && new_head[WRITE]) fail("two heads offered first in one cycle");
    if (sent_valid != (new_head[READ] || new_head[WRITE])) begin
      fail($sformatf("sent %0d with new heads %0d %0d", sent_valid, new_head[READ], new_head[WRITE]
           ));
    end
    for (int stream = 0; stream < 2; stream++) begin
      if (!new_head[stream]) continue;
      head = head_t'(pkt_tdata[stream][HEAD_W-1:0]);
      tag  = head_tag(head);
      if (sent_valid && 32'(sent_slot) != head_slot[stream]) begin
        fail($sformatf("sent slot %0d, head of slot %0d", sent_slot, head_slot[stream]));
      end
      txn                = holder[tag.slot];
      packet_txn[stream] = null;
      if (!live[tag.slot] || txn == null) begin
        fail($sformatf("head of slot %0d, which holds nothing", tag.slot));
        continue;
      end
      chunk = tag.chunk;
      if (stop[tag.slot])
        fail($sformatf("chunk %0d of stopped request %0d sent", chunk, txn.serial));
      if (chunk != txn.sent) fail($sformatf("chunk %0d sent after %0d chunks", chunk, txn.sent));
      if (chunk >= MAX_CHUNKS) continue;
      if (txn.chunk_sent[chunk]) fail($sformatf("chunk %0d offered twice", chunk));
      if (tag.gen != gen[tag.slot]) fail("head generation is not the slot's");
      if (txn.kind == KIND_READ && (txn.rsv <= chunk || txn.rsv_cycle[chunk] >= cycle)) begin
        fail($sformatf("read chunk %0d offered before its block was reserved", chunk));
      end
      if (rule3(txn) && done[tag.slot] != chunk) begin
        fail($sformatf(
             "non-modifiable chunk %0d sent with %0d chunks complete", chunk, done[tag.slot]));
      end
      txn.chunk_sent[chunk] = 1'b1;
      txn.sent_gen[chunk]   = gen[tag.slot];
      txn.sent++;
      packet_txn[stream] = txn;

      if (measure_latency) begin
        if (txn.kind == KIND_READ && chunk == 0) begin
          latency_samples[READ]++;
          if (cycle - txn.accept_cycle > max_latency[READ]) begin
            max_latency[READ] = cycle - txn.accept_cycle;
          end
        end else if (txn.kind == KIND_WRITE && chunk == 0) begin
          latency_samples[WRITE]++;
          if (cycle - txn.w_last_cycle[chunk] > max_latency[WRITE]) begin
            max_latency[WRITE] = cycle - txn.w_last_cycle[chunk];
          end
        end
      end
    end

    // Collect flits and check each packet at its end
    for (int stream = 0; stream < 2; stream++) begin
      if (pkt_tvalid[stream] && pkt_tready[stream]) begin
        flits[stream].push_back(pkt_tdata[stream]);
        if (pkt_tlast[stream]) begin
          check_packet(stream);
          flits[stream].delete();
          in_packet[stream] = 1'b0;
        end
      end
    end

    update_model();
  endtask

  // Clock the bench: drive after the edge, observe before the next
  task automatic step();
    @(posedge clk);
    #1;
    drive();
    @(negedge clk);
    sample ();
    cycle++;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) step();
  endtask

  function automatic bit all_finished();
    txn_c txn;
    if (aw_issue.size() != 0 || ar_issue.size() != 0 || w_issue.size() != 0) return 1'b0;
    if (aw_accepted.size() != 0 || ar_accepted.size() != 0) return 1'b0;
    if (in_packet[READ] || in_packet[WRITE]) return 1'b0;
    for (int slot = 0; slot < NI_SLOTS; slot++) begin
      if (live[slot]) return 1'b0;
    end
    foreach (all_txns[index]) begin
      txn = all_txns[index];
      if (!txn.allocated) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Run until every request is answered, then check what was sent
  task automatic finish(int unsigned limit);
    txn_c        txn;
    int unsigned waited;
    waited = 0;
    while (!all_finished() && waited < limit) begin
      step();
      waited++;
    end
    if (!all_finished()) begin
      fail($sformatf("traffic not finished in %0d cycles", limit));
      $display("tb_ni_req: %0d AW, %0d AR and %0d W bursts still to issue", aw_issue.size(),
               ar_issue.size(), w_issue.size());
    end
    run(8);
    if (!idle) fail("request side not idle after the traffic");
    foreach (all_txns[index]) begin
      txn = all_txns[index];
      if (txn.kind == KIND_WRITE && txn.w_driven != txn.len + 1) begin
        fail($sformatf("write %0d: %0d of %0d W beats taken", txn.serial, txn.w_driven, txn.len + 1
             ));
      end
      if (txn.local_answer || txn.stopped) begin
        if (txn.local_answer && txn.sent != 0) fail("local answer sent a chunk");
      end else if (txn.received != txn.chunks) begin
        fail($sformatf(
             "request %0d: %0d of %0d chunks arrived", txn.serial, txn.received, txn.chunks));
      end
    end
  endtask

  // Start a scenario from reset with empty models
  task automatic clear_models();
    all_txns.delete();
    aw_issue.delete();
    ar_issue.delete();
    w_issue.delete();
    aw_accepted.delete();
    ar_accepted.delete();
    completions.delete();
    block_returns.delete();
    rsv_order.delete();
    rsv_next_chunk = 0;
    blocks_used    = 0;
    w_owed         = 0;
    for (int slot = 0; slot < NI_SLOTS; slot++) begin
      live[slot]    = 1'b0;
      gen[slot]     = 1'b0;
      stop[slot]    = 1'b0;
      owed[slot][0] = 0;
      owed[slot][1] = 0;
      done[slot]    = 0;
      holder[slot]  = null;
      free_at[slot] = -1;
    end
    for (int stream = 0; stream < 2; stream++) begin
      in_packet[stream]  = 1'b0;
      stalled[stream]    = 1'b0;
      packet_txn[stream] = null;
      flits[stream].delete();
    end
    aw_taken   = 1'b0;
    ar_taken   = 1'b0;
    w_taken    = 1'b0;
    s_awvalid  = 1'b0;
    s_arvalid  = 1'b0;
    s_wvalid   = 1'b0;
    pkt_tready = '0;
    rsv_ready  = 1'b0;
  endtask

  task automatic begin_scenario(string name);
    scenario        = name;
    scenario_start  = cycle;
    measure_latency = 1'b0;
    pkt_ready_pct   = '{100, 100};
    rsv_pct         = 100;
    aw_gap_pct      = 0;
    ar_gap_pct      = 0;
    w_gap_pct       = 0;
    complete_min    = 10;
    complete_max    = 40;
    free_min        = 2;
    free_max        = 10;
    stop_per_mille  = 0;
    dead_valid      = '0;
    dead_tile       = '0;
    packets         = 0;
    local_answers   = 0;
    stops           = 0;
    w_beats         = 0;
    $display("tb_ni_req: scenario %s", name);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    clear_models();
    repeat (pick(
        2, 5
    )) begin
      @(negedge clk);
      sample ();
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
  endtask

  task automatic end_scenario();
    $display("tb_ni_req: scenario %s done in %0d cycles, %0d requests, %0d packets", scenario,
             cycle - scenario_start, all_txns.size(), packets);
    $display("tb_ni_req: %0d answered locally, %0d timed out, %0d errors so far", local_answers,
             stops, errors);
  endtask

  // Wait for an allocation, up to a bound
  task automatic wait_allocated(txn_c txn, int unsigned limit, output bit allocated);
    int unsigned waited;
    waited = 0;
    while (!txn.allocated && waited < limit) begin
      step();
      waited++;
    end
    allocated = txn.allocated;
  endtask

  task automatic wait_sent(txn_c txn, int unsigned count, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (txn.sent < count && waited < limit) begin
      step();
      waited++;
    end
    if (txn.sent < count)
      fail($sformatf("request %0d sent %0d chunks, expected %0d", txn.serial, txn.sent, count));
  endtask

  // Scenarios. Latency counts the first chunk, because a later chunk of one
  // write waits for the packet of the chunk before it.
  task automatic test_latency();
    coord_t        tile;
    logic   [63:0] addr;
    begin_scenario("latency");
    measure_latency = 1'b1;
    max_latency     = '{0, 0};
    latency_samples = '{0, 0};
    tile            = '{y: 4'd1, x: 4'd3};
    for (int round = 0; round < 8; round++) begin
      addr = tile_addr(tile, 64'(round) << 8);
      issue(make_txn(KIND_READ, round, addr, round * 9, MAX_SIZE));
      finish(200);
      issue(make_txn(KIND_WRITE, round, addr, round * 5, MAX_SIZE));
      finish(200);
    end
    $display("tb_ni_req: zero-load latency %0d cycles from AR, %0d from the last W beat, bound %0d",
             max_latency[READ], max_latency[WRITE], LATENCY_BOUND);
    if (latency_samples[READ] == 0 || latency_samples[WRITE] == 0) fail("no latency measured");
    if (max_latency[READ] > LATENCY_BOUND || max_latency[WRITE] > LATENCY_BOUND) begin
      fail("zero-load latency above the bound");
    end
    end_scenario();
  endtask

  // Every INCR length, and the unaligned narrow 256-beat burst of 16 chunks
  task automatic test_chunks();
    txn_c            narrow[2];
    coord_t          tile;
    logic     [63:0] addr;
    logic     [ 3:0] cache;
    ni_kind_e        kind;
    begin_scenario("chunks");
    pkt_ready_pct = '{80, 80};
    rsv_pct       = 70;
    tile          = '{y: 4'd3, x: 4'd7};
    for (int len = 0; len < 256; len++) begin
      for (int index = 0; index < 2; index++) begin
        kind  = index ? KIND_WRITE : KIND_READ;
        addr  = tile_addr(tile, (64'(len % 16) << 12) | 64'(pick(0, 3)));
        cache = chance(50) ? MODIFIABLE : 4'b0010;
        issue(make_txn(kind, len % 4, addr, len, 2, BURST_INCR, cache));
      end
    end
    for (int index = 0; index < 2; index++) begin
      kind          = index ? KIND_WRITE : KIND_READ;
      narrow[index] = make_txn(kind, 5, tile_addr(tile, 64'h4), 255, 2);
      issue(narrow[index]);
    end
    finish(200000);
    for (int index = 0; index < 2; index++) begin
      if (narrow[index].chunks != MAX_CHUNKS || narrow[index].received != MAX_CHUNKS) begin
        fail($sformatf(
             "narrow 256-beat burst in %0d chunks, %0d arrived",
             narrow[index].chunks,
             narrow[index].received
             ));
      end
    end
    end_scenario();
  endtask

  // FIXED, WRAP and exclusive bursts travel whole
  task automatic test_bursts();
    txn_c               txn;
    int unsigned        len;
    axi_burst_e         burst;
    logic               lock;
    logic        [63:0] addr;
    begin_scenario("bursts");
    pkt_ready_pct = '{70, 70};
    rsv_pct       = 60;
    aw_gap_pct    = 20;
    ar_gap_pct    = 20;
    w_gap_pct     = 10;
    for (int count = 0; count < 300; count++) begin
      txn  = random_txn(count % 2 ? KIND_WRITE : KIND_READ, 8, 4, 4);
      addr = txn.addr;
      lock = 1'b0;
      if (count % 3 == 0) begin
        burst = BURST_WRAP;
        len   = (2 << (count % 4)) - 1;
        addr  = addr & ~64'((1 << txn.size) - 1);
      end else if (count % 3 == 1) begin
        burst = BURST_FIXED;
        len   = count % 16;
      end else begin
        burst = BURST_INCR;
        lock  = 1'b1;
        len   = count % 16;
        addr  = (addr & ~64'hFFF) | 64'h100;
      end
      txn = make_txn(txn.kind, txn.id, addr, len, txn.size, burst, txn.cache, lock);
      if (txn.chunks != 1) fail("FIXED, WRAP or exclusive burst split");
      issue(txn);
    end
    finish(100000);
    end_scenario();
  endtask

  // Undecodable addresses and dead destinations answered locally, in ID order
  task automatic test_local();
    txn_c            txn;
    coord_t          live_tile;
    coord_t          dead_tile_a;
    coord_t          outside_x;
    coord_t          outside_y;
    ni_kind_e        kind;
    logic     [63:0] high_addr;
    begin_scenario("local");
    pkt_ready_pct = '{60, 60};
    w_gap_pct     = 10;
    live_tile     = '{y: 4'd1, x: 4'd1};
    dead_tile_a   = '{y: 4'd2, x: 4'd2};
    outside_x     = '{y: 4'd0, x: 4'(COLS)};
    outside_y     = '{y: 4'(ROWS), x: 4'd0};
    high_addr     = (64'd1 << (ADDR_W - 1)) | 64'h80;
    dead_valid    = 4'b0101;
    dead_tile[0]  = dead_tile_a;
    dead_tile[2]  = '{y: 4'd0, x: 4'd3};

    // One ID to a live tile, a dead tile and addresses that do not decode
    for (int index = 0; index < 2; index++) begin
      kind = index ? KIND_WRITE : KIND_READ;
      issue(make_txn(kind, 2, tile_addr(live_tile, 64'h40), 20, MAX_SIZE));
      issue(make_txn(kind, 2, tile_addr(dead_tile_a, 64'h40), 20, MAX_SIZE));
      issue(make_txn(kind, 2, tile_addr(outside_x, 64'h40), 3, MAX_SIZE));
      issue(make_txn(kind, 2, tile_addr(outside_y, 64'h0), 0, 0, BURST_FIXED));
      if (ADDR_W > TILE_SHIFT + 2 * COORD_W) begin
        issue(make_txn(kind, 2, high_addr, 1, MAX_SIZE));
      end
    end

    // Mixed with traffic to live tiles
    for (int count = 0; count < 200; count++) begin
      txn = random_txn(count % 2 ? KIND_WRITE : KIND_READ, 4, 4, 4);
      if (count % 5 == 0) txn.addr[TILE_SHIFT+:8] = {4'(ROWS + count % 3), 4'd1};
      if (count % 7 == 0) txn.addr[TILE_SHIFT+:8] = {4'd2, 4'd2};
      decode(txn);
      issue(txn);
    end
    finish(100000);
    if (local_answers == 0) fail("no local answer");
    end_scenario();
  endtask

  // Expect the younger same-ID request to wait, or to go ahead
  task automatic expect_wait(txn_c older, txn_c younger, string what);
    bit allocated;
    older.hold = 1'b1;
    issue(older);
    wait_sent(older, older.chunks, 400);
    issue(younger);
    wait_allocated(younger, 80, allocated);
    if (allocated) fail($sformatf("%s: younger request allocated while the older is busy", what));
    else rule2_waits++;
    older.hold = 1'b0;
    wait_allocated(younger, 400, allocated);
    if (!allocated) fail($sformatf("%s: younger request never allocated", what));
    else if (!older.freed) fail($sformatf("%s: younger allocated before the older freed", what));
    finish(2000);
  endtask

  task automatic expect_go(txn_c older, txn_c younger, string what);
    bit allocated;
    older.hold = 1'b1;
    issue(older);
    wait_sent(older, older.chunks, 400);
    issue(younger);
    wait_allocated(younger, 40, allocated);
    if (!allocated) fail($sformatf("%s: younger request held back", what));
    older.hold = 1'b0;
    finish(2000);
  endtask

  task automatic test_order();
    coord_t   tile;
    coord_t   other;
    ni_kind_e kind;
    ni_kind_e other_kind;
    txn_c     older;
    txn_c     younger;
    begin_scenario("order");
    tile  = '{y: 4'd4, x: 4'd6};
    other = '{y: 4'd4, x: 4'd7};
    for (int index = 0; index < 2; index++) begin
      kind       = index ? KIND_WRITE : KIND_READ;
      other_kind = index ? KIND_READ : KIND_WRITE;

      older      = make_txn(kind, 3, tile_addr(tile, 64'h100), 3, MAX_SIZE);
      younger    = make_txn(kind, 3, tile_addr(tile, 64'h108), 0, 2);
      expect_wait(older, younger, "overlap");

      older   = make_txn(kind, 3, tile_addr(tile, 64'h800), 0, 0, BURST_INCR, DEVICE);
      younger = make_txn(kind, 3, tile_addr(tile, 64'h000), 1, 0);
      expect_wait(older, younger, "older non-modifiable");

      older   = make_txn(kind, 3, tile_addr(tile, 64'h800), 0, 0);
      younger = make_txn(kind, 3, tile_addr(tile, 64'h000), 1, 0, BURST_INCR, 4'b0001);
      expect_wait(older, younger, "younger non-modifiable");

      older   = make_txn(kind, 3, tile_addr(tile, 64'h13C), 7, 2, BURST_WRAP);
      younger = make_txn(kind, 3, tile_addr(tile, 64'h120), 0, 0, BURST_FIXED);
      expect_wait(older, younger, "wrap container");

      older   = make_txn(kind, 3, tile_addr(tile, 64'h104), 40, 2);
      younger = make_txn(kind, 3, tile_addr(tile, 64'h1A0), 0, 2);
      expect_wait(older, younger, "long burst end");

      older   = make_txn(kind, 3, tile_addr(tile, 64'h100), 3, MAX_SIZE);
      younger = make_txn(kind, 4, tile_addr(tile, 64'h100), 3, MAX_SIZE);
      expect_go(older, younger, "other ID");

      older   = make_txn(kind, 3, tile_addr(tile, 64'h100), 3, 2);
      younger = make_txn(kind, 3, tile_addr(tile, 64'h110), 3, 2);
      expect_go(older, younger, "disjoint modifiable");

      older   = make_txn(kind, 3, tile_addr(tile, 64'h13C), 7, 2, BURST_WRAP);
      younger = make_txn(kind, 3, tile_addr(tile, 64'h140), 0, 2, BURST_FIXED);
      expect_go(older, younger, "outside the wrap container");

      older   = make_txn(kind, 3, tile_addr(tile, 64'h100), 3, MAX_SIZE, BURST_INCR, DEVICE);
      younger = make_txn(kind, 3, tile_addr(other, 64'h100), 3, MAX_SIZE, BURST_INCR, DEVICE);
      expect_go(older, younger, "other tile");

      older   = make_txn(kind, 3, tile_addr(tile, 64'h100), 3, MAX_SIZE, BURST_INCR, DEVICE);
      younger = make_txn(other_kind, 3, tile_addr(tile, 64'h100), 3, MAX_SIZE, BURST_INCR, DEVICE);
      expect_go(older, younger, "other channel");

      // A tile of one page has no other page to try
      if (TILE_SHIFT > 12) begin
        older   = make_txn(kind, 3, tile_addr(tile, 64'h100), 3, MAX_SIZE, BURST_INCR, DEVICE);
        younger = make_txn(kind, 3, tile_addr(tile, 64'h1100), 3, MAX_SIZE);
        expect_wait(older, younger, "other page, older non-modifiable");

        older   = make_txn(kind, 3, tile_addr(tile, 64'h100), 3, MAX_SIZE);
        younger = make_txn(kind, 3, tile_addr(tile, 64'h1100), 3, MAX_SIZE);
        expect_go(older, younger, "other page, both modifiable");
      end
    end
    $display("tb_ni_req: %0d same-ID requests waited as required", rule2_waits);
    end_scenario();
  endtask

  // Send non-modifiable chunks one at a time and modifiable ones back to back
  task automatic test_rule3();
    txn_c            txn;
    coord_t          tile;
    ni_kind_e        kind;
    logic     [ 3:0] cache;
    logic     [63:0] addr;
    begin_scenario("rule3");
    tile = '{y: 4'd0, x: 4'd2};
    for (int index = 0; index < 2; index++) begin
      kind = index ? KIND_WRITE : KIND_READ;
      for (int modifiable = 0; modifiable < 2; modifiable++) begin
        cache    = modifiable ? MODIFIABLE : DEVICE;
        txn      = make_txn(kind, 1, tile_addr(tile, 64'h200), 63, 2, BURST_INCR, cache);
        txn.hold = 1'b1;
        issue(txn);
        run(150);
        if (txn.sent != (modifiable ? 4 : 1)) begin
          fail($sformatf(
               "%0d of 4 chunks sent with completions held, modifiable %0d", txn.sent, modifiable));
        end
        txn.hold = 1'b0;
        finish(2000);
      end
    end

    // Long device bursts of three IDs
    for (int count = 0; count < 40; count++) begin
      kind = count % 2 ? KIND_WRITE : KIND_READ;
      addr = tile_addr(tile, 64'(count) << 12);
      issue(make_txn(kind, count % 3, addr, pick(16, 255 >> (count % 3)), 0, BURST_INCR, DEVICE));
    end
    finish(40000);
    end_scenario();
  endtask

  // A write whose W waits for the master's read must not hold the read back
  task automatic test_w_later();
    txn_c        write;
    txn_c        read;
    int unsigned waited;
    begin_scenario("w_later");
    for (int round = 0; round < 4; round++) begin
      write = make_txn(KIND_WRITE, 0, tile_addr('{y: 4'd1, x: 4'd0}, 0), 15 * round + 7, MAX_SIZE);
      read = make_txn(KIND_READ, 1, tile_addr('{y: 4'd0, x: 4'd1}, 0), 20 * round, MAX_SIZE);
      write.w_hold = 1'b1;
      issue(write);
      issue(read);
      waited = 0;
      while (read.received < read.chunks && waited < 300) begin
        step();
        waited++;
      end
      if (read.received != read.chunks) fail("read held back by a write without its W beats");
      if (write.sent != 0) fail("write sent before its W beats");
      write.w_hold = 1'b0;
      finish(2000);
    end
    end_scenario();
  endtask

  // Time out transactions, whose W beats are dropped, whose later chunks stay
  // unsent and whose blocks are still reserved
  task automatic test_stop();
    txn_c     txn;
    bit       allocated;
    coord_t   tile;
    ni_kind_e kind;
    begin_scenario("stop");
    tile       = '{y: 4'd5, x: 4'd5};

    // Stopped before any W beat
    txn        = make_txn(KIND_WRITE, 2, tile_addr(tile, 64'h0), 40, MAX_SIZE);
    txn.w_hold = 1'b1;
    issue(txn);
    wait_allocated(txn, 50, allocated);
    run(3);
    stop_slot(txn.slot);
    run(5);
    txn.w_hold = 1'b0;
    finish(2000);
    if (txn.sent != 0) fail("stopped write sent a chunk");

    // Stopped after its first chunk
    for (int index = 0; index < 2; index++) begin
      kind     = index ? KIND_WRITE : KIND_READ;
      rsv_pct  = index ? 100 : 15;
      txn      = make_txn(kind, 2, tile_addr(tile, 64'h400), 63, 2, BURST_INCR, DEVICE);
      txn.hold = 1'b1;
      issue(txn);
      wait_sent(txn, 1, 400);
      run(pick(0, 6));
      stop_slot(txn.slot);
      txn.hold = 1'b0;
      finish(4000);
      if (txn.sent != 1) fail($sformatf("stopped request sent %0d chunks", txn.sent));
    end

    // Random timeouts under load
    rsv_pct        = 50;
    pkt_ready_pct  = '{50, 50};
    stop_per_mille = 20;
    w_gap_pct      = 20;
    complete_min   = 20;
    complete_max   = 200;
    for (int count = 0; count < 400; count++) begin
      issue(random_txn(count % 2 ? KIND_WRITE : KIND_READ, 4, 2, 3));
    end
    finish(200000);
    $display("tb_ni_req: %0d late completions, %0d write chunks and %0d read chunks dropped",
             late_completions, write_drops, read_skips);
    if (write_drops == 0 || read_skips == 0) fail("stopped chunks never dropped");
    end_scenario();
  endtask

  // A read that times out while it waits in the engine's queue is answered,
  // and its slot is freed and taken again, by a write and then by a read,
  // before the engine reaches it. The engine must leave it without a
  // reservation or a chunk (network interface specification, Timeouts).
  task automatic test_stale_read();
    txn_c        long_read;
    txn_c        stale;
    txn_c        write;
    txn_c        read;
    txn_c        taker;
    bit          allocated;
    int unsigned waited;
    begin_scenario("stale_read");
    for (int round = 0; round < 2; round++) begin
      // Hold the engine on a 16-chunk read that gets no block for now
      rsv_pct   = 0;
      long_read = make_txn(KIND_READ, 1, tile_addr('{y: 4'd0, x: 4'd1}, 64'h0), 255, 3);
      issue(long_read);
      wait_allocated(long_read, 50, allocated);
      stale = make_txn(KIND_READ, 2, tile_addr('{y: 4'd1, x: 4'd1}, 64'h40), 0, 3);
      issue(stale);
      wait_allocated(stale, 50, allocated);
      if (!allocated) fail("queued read never allocated");
      run(3);
      if (long_read.rsv != 0 || stale.rsv != 0) fail("engine not held on the long read");

      // Time the queued read out and free its slot once its answer has left
      stop_slot(stale.slot);
      waited = 0;
      while (!stale.freed && waited < 200) begin
        step();
        waited++;
      end
      if (!stale.freed) fail("timed-out read never freed");

      // Take the slot again: a write and a read, or a read alone
      write = make_txn(KIND_WRITE, 5, tile_addr('{y: 4'd1, x: 4'd0}, 64'h80), 0, 3);
      read  = make_txn(KIND_READ, 4, tile_addr('{y: 4'd1, x: 4'd0}, 64'hC0), 0, 3);
      taker = (round == 0) ? write : read;
      if (round == 0) issue(write);
      issue(read);
      wait_allocated(taker, 50, allocated);
      if (!allocated || taker.slot != stale.slot) begin
        fail($sformatf("slot %0d of the timed-out read not taken again", stale.slot));
      end
      run(5);

      // Let the engine through the long read to the stale entry
      rsv_pct = 100;
      finish(4000);
      if (stale.rsv != 0 || stale.sent != 0) begin
        fail($sformatf(
             "timed-out queued read got %0d reservations and sent %0d chunks", stale.rsv, stale.sent
             ));
      end
      if (read.received != read.chunks || long_read.received != long_read.chunks) begin
        fail("reads after the timed-out one not sent");
      end
    end
    end_scenario();
  endtask

  task automatic random_traffic(int unsigned count, int unsigned ids, int unsigned pages,
                                int unsigned tiles);
    for (int index = 0; index < count; index++) begin
      issue(random_txn(chance(50) ? KIND_WRITE : KIND_READ, ids, pages, tiles));
    end
  endtask

  task automatic test_random();
    begin_scenario("random");
    pkt_ready_pct = '{pick(30, 90), pick(30, 90)};
    rsv_pct       = pick(20, 90);
    aw_gap_pct    = pick(0, 50);
    ar_gap_pct    = pick(0, 50);
    w_gap_pct     = pick(0, 40);
    complete_min  = 5;
    complete_max  = 300;
    free_max      = 30;
    dead_valid    = 4'b0001;
    dead_tile[0]  = '{y: 4'd1, x: 4'd2};
    $display("tb_ni_req: READY %0d %% and %0d %%, grants %0d %%, gaps %0d %0d %0d %%",
             pkt_ready_pct[READ], pkt_ready_pct[WRITE], rsv_pct, aw_gap_pct, ar_gap_pct, w_gap_pct);
    random_traffic(1500, 4, 3, 3);
    finish(400000);
    end_scenario();
  endtask

  // Reset in mid-traffic, then clean traffic
  task automatic test_reset();
    begin_scenario("reset");
    pkt_ready_pct = '{60, 60};
    rsv_pct       = 60;
    w_gap_pct     = 10;
    random_traffic(300, 4, 3, 3);
    run(pick(300, 900));
    $display("tb_ni_req: reset with %0d requests in flight", all_txns.size());
    begin_scenario("reset, after");
    pkt_ready_pct = '{60, 60};
    rsv_pct       = 60;
    random_traffic(300, 4, 3, 3);
    finish(100000);
    end_scenario();
  endtask

  // One initiator, 16-beat writes on four IDs, W at full rate
  task automatic test_bandwidth();
    real         rate;
    real         ceiling;
    real         bound;
    logic [63:0] addr;
    begin_scenario("bandwidth");

    // Three header flits leave 16 of every 19 flits for data, below the
    // target, so that build is held to the ceiling of its packet format
    ceiling      = real'(CHUNK_BEATS) / real'(CHUNK_BEATS + HEAD_FLITS);
    bound        = (ceiling < BANDWIDTH_BOUND) ? 0.99 * ceiling : BANDWIDTH_BOUND;
    complete_min = 20;
    complete_max = 30;
    free_min     = 2;
    free_max     = 4;
    for (int count = 0; count < 200; count++) begin
      addr = tile_addr('{y: 4'd0, x: 4'd1}, 64'(count) << 9);
      issue(make_txn(KIND_WRITE, count % 4, addr, 15, MAX_SIZE));
    end
    finish(20000);
    rate = real'(w_beats) / real'(w_last_cycle - w_first_cycle + 1);
    $display("tb_ni_req: %0d W beats in %0d cycles, %.3f beats per cycle, bound %.3f", w_beats,
             w_last_cycle - w_first_cycle + 1, rate, bound);
    if (rate < bound) fail("write bandwidth below the bound");
    end_scenario();
  endtask

  initial begin
    errors           = 0;
    cycle            = 0;
    serial           = 0;
    rule2_waits      = 0;
    late_completions = 0;
    write_drops      = 0;
    read_skips       = 0;
    rst_n            = 1'b0;
    scenario         = "reset";
    s_awvalid        = 1'b0;
    s_arvalid        = 1'b0;
    s_wvalid         = 1'b0;
    $display("tb_ni_req: DATA_W %0d, FLIT_W %0d, %0d header flits, %0d slots, %0d W blocks",
             DATA_W, FLIT_W, HEAD_FLITS, NI_SLOTS, W_BLOCKS);

    test_latency();
    test_chunks();
    test_bursts();
    test_local();
    test_order();
    test_rule3();
    test_w_later();
    test_stale_read();
    test_stop();
    test_random();
    test_reset();
    test_bandwidth();

    if (errors == 0) $display("PASS tb_ni_req");
    else $error("FAIL tb_ni_req: %0d errors", errors);
    $finish;
  end

endmodule
