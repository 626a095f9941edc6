// AXI4 testbench classes

package tb_axi_pkg;
  import bk_pkg::*;
  import bk_axi_pkg::*;

  localparam int unsigned TB_DATA_W = 256;
  localparam int unsigned TB_STRB_W = TB_DATA_W / 8;
  localparam int unsigned MAX_TILES = 256;
  localparam int unsigned MAX_IDS = 256;
  localparam longint unsigned SLICE_BYTES = 64'h1_0000;
  localparam longint unsigned PAGE_BYTES = 4096;

  typedef logic [TB_DATA_W-1:0] data_t;
  typedef logic [TB_STRB_W-1:0] strb_t;
  typedef logic [63:0] addr_t;

  // One bit per axi_resp_e value
  typedef logic [3:0] resp_mask_t;
  localparam resp_mask_t MASK_NONE = 4'b0000;
  localparam resp_mask_t MASK_OKAY = 4'b0001;
  localparam resp_mask_t MASK_EXOKAY = 4'b0010;
  localparam resp_mask_t MASK_SLVERR = 4'b0100;
  localparam resp_mask_t MASK_DECERR = 4'b1000;

  longint unsigned cycle;
  int unsigned errors;

  // Crossing latencies from the probe, when the test binds it
  bit probe_bound;
  int unsigned latency_samples[4][$];

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic string resp_name(axi_resp_e resp);
    case (resp)
      RESP_OKAY:   return "OKAY";
      RESP_EXOKAY: return "EXOKAY";
      RESP_SLVERR: return "SLVERR";
      default:     return "DECERR";
    endcase
  endfunction

  function automatic string mask_name(resp_mask_t mask);
    string text = "";
    for (int unsigned code = 0; code < 4; code++) begin
      if (mask[code]) text = {text, (text == "") ? "" : "|", resp_name(axi_resp_e'(code))};
    end
    return (text == "") ? "none" : text;
  endfunction

  // Value of a byte that no write has touched
  function automatic logic [7:0] initial_byte(addr_t addr);
    logic [63:0] mixed;
    mixed = (addr ^ (addr >> 29)) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ mixed[23:16];
  endfunction

  // Burst arithmetic of AXI4
  function automatic addr_t align_down(addr_t addr, int unsigned size);
    return addr & ~((addr_t'(1) << size) - 1);
  endfunction

  function automatic addr_t beat_address(addr_t addr, int unsigned len, int unsigned size,
                                         axi_burst_e burst, int unsigned beat);
    addr_t aligned = align_down(addr, size);
    addr_t bytes = addr_t'(1) << size;
    addr_t wrap_bytes = bytes * (len + 1);
    addr_t wrap_base = addr & ~(wrap_bytes - 1);
    addr_t next;
    if (burst == BURST_FIXED || beat == 0) return addr;
    next = aligned + bytes * beat;
    if (burst == BURST_WRAP && next >= wrap_base + wrap_bytes) next -= wrap_bytes;
    return next;
  endfunction

  // Byte lanes that carry data in a beat, low and high
  function automatic void beat_lanes(addr_t beat_addr, int unsigned size, int unsigned data_bytes,
                                     output int unsigned low, output int unsigned high);
    low  = int'(beat_addr % data_bytes);
    high = int'(align_down(beat_addr, size) % data_bytes) + (1 << size) - 1;
  endfunction

  // Byte range that the ordering rule compares, first and last byte
  function automatic void byte_range(addr_t addr, int unsigned len, int unsigned size,
                                     axi_burst_e burst, output addr_t first, output addr_t last);
    addr_t bytes = addr_t'(1) << size;
    case (burst)
      BURST_WRAP: begin
        first = addr & ~(bytes * (len + 1) - 1);
        last  = first + bytes * (len + 1) - 1;
      end
      BURST_FIXED: begin
        first = align_down(addr, size);
        last  = first + bytes - 1;
      end
      default: begin
        first = align_down(addr, size);
        last  = first + bytes * (len + 1) - 1;
      end
    endcase
  endfunction

  typedef struct {
    longint unsigned cycle;
    resp_mask_t      mask;
  } mask_change_t;

  typedef struct {
    int unsigned beat;
    int unsigned lane;
    addr_t       addr;
    logic [7:0]  value;
    int unsigned version;
  } byte_check_t;

  // Per-tile behaviour of the master model
  typedef struct {
    int unsigned bready_pct;
    int unsigned rready_pct;
    int unsigned w_gap_pct;
    bit          w_early;
  } master_knobs_t;

  // Per-tile behaviour of the slave model
  typedef struct {
    int unsigned awready_pct;
    int unsigned wready_pct;
    int unsigned arready_pct;
    int unsigned delay_min;
    int unsigned delay_max;
    bit          interleave;
    bit          extremes;
    bit          never_read;
    bit          never_write;
    int          wready_drop_beat;
    int unsigned wready_drop_cycles;
    int unsigned wready_drop_skip;
    bit          aw_waits_w;
    int          stall_beat;
    int unsigned stall_cycles;
    int          read_budget;
  } slave_knobs_t;

  // Random traffic of one test phase
  typedef struct {
    int unsigned write_pct;
    int unsigned max_len;
    int unsigned long_pct;
    int unsigned fixed_pct;
    int unsigned wrap_pct;
    int unsigned narrow_pct;
    int unsigned unaligned_pct;
    int unsigned partial_strobe_pct;
    int unsigned modifiable_pct;
    int unsigned exclusive_pct;
    int unsigned undecoded_pct;
    int unsigned id_count;
    int unsigned pages;
    int unsigned gap_max;
  } traffic_t;

  localparam traffic_t TRAFFIC_MIXED = '{
      write_pct: 50,
      max_len: 16,
      long_pct: 10,
      fixed_pct: 10,
      wrap_pct: 15,
      narrow_pct: 25,
      unaligned_pct: 25,
      partial_strobe_pct: 20,
      modifiable_pct: 80,
      exclusive_pct: 3,
      undecoded_pct: 2,
      id_count: 8,
      pages: 4,
      gap_max: 20
  };

  typedef class axi_txn;

  class axi_chunk;
    axi_txn          txn;
    int unsigned     index;
    addr_t           addr;
    int unsigned     beats;
    int unsigned     first_beat;
    bit              seen;
    bit              done;
    longint unsigned seen_cycle;
    longint unsigned done_cycle;
    bit              sent;
    longint unsigned sent_cycle;
    bit              closed;
    longint unsigned closed_cycle;
    axi_resp_e       slave_resp;
  endclass

  class axi_txn;
    static int unsigned       next_serial;
    int unsigned              serial;
    bit                       write;
    int unsigned              source;
    int unsigned              id;
    addr_t                    addr;
    int unsigned              len;
    int unsigned              size;
    axi_burst_e               burst;
    bit                       lock;
    logic               [3:0] cache;
    logic               [2:0] prot;
    logic               [3:0] qos;
    logic               [3:0] region;
    data_t                    data           [];
    strb_t                    strb           [];
    int                       target;

    // Issue control of the master model
    longint unsigned          not_before;
    axi_txn                   after;
    axi_txn                   w_after;
    int                       w_pause_beat;
    int unsigned              w_pause_cycles;

    // Expectation
    resp_mask_t               expect_mask;
    resp_mask_t               local_resp;
    bit                       check_data;
    byte_check_t              checks         [$     ];
    logic               [7:0] written        [addr_t];
    int unsigned              write_version  [addr_t];
    axi_chunk                 chunks         [$     ];

    // Progress
    bit                       issued;
    bit                       accepted;
    bit                       answered;
    longint unsigned          accept_cycle;
    longint unsigned          answer_cycle;
    int unsigned              beat;
    int unsigned              check_index;
    int unsigned              chunk_state    [];
    axi_resp_e                resp;
    axi_resp_e                beat_resp      [];

    function new();
      serial       = next_serial++;
      w_pause_beat = -1;
      target       = -1;
      check_data   = 1'b1;
      expect_mask  = MASK_NONE;
      local_resp   = MASK_NONE;
      resp         = RESP_OKAY;
      cache        = 4'b0011;
      burst        = BURST_INCR;
    endfunction

    function int unsigned beats();
      return len + 1;
    endfunction

    function string describe();
      return $sformatf(
          "%s #%0d tile %0d ID %0d addr 0x%0h len %0d size %0d %s%s cache %b",
          write ? "write" : "read",
          serial,
          source,
          id,
          addr,
          len,
          size,
          burst.name(),
          lock ? " exclusive" : "",
          cache
      );
    endfunction
  endclass

  // A burst as the slave model holds it
  class slave_burst;
    logic            [15:0] ext_id;
    addr_t                  addr;
    int unsigned            len;
    int unsigned            size;
    axi_burst_e             burst;
    bit                     lock;
    axi_chunk               chunk;
    int unsigned            beats_done;
    longint unsigned        ready_cycle;
    longint unsigned        stall_until;
    longint unsigned        taken_cycle;
    bit                     stalled;
    data_t                  data        [];
    strb_t                  strb        [];
    axi_resp_e              resp;
  endclass

  class axi_env;
    int unsigned           cols;
    int unsigned           rows;
    int unsigned           tiles;
    int unsigned           data_bytes;
    int unsigned           addr_w;
    int unsigned           id_w;
    int unsigned           tile_shift;

    // Requests waiting to be issued by each master
    axi_txn                aw_queue               [MAX_TILES] [$];
    axi_txn                ar_queue               [MAX_TILES] [$];

    // Accepted requests by (tile, ID), oldest first
    axi_txn                open_write[int]                    [$];
    axi_txn                open_read[int]                     [$];
    axi_txn                read_current           [MAX_TILES];

    // Chunks not yet seen at a slave, by (target, source, kind, ID)
    axi_chunk              expected_chunks[int]               [$];

    // Reference memory
    logic            [7:0] reference              [   addr_t];
    bit                    unknown                [   addr_t];
    int unsigned           pending                [   addr_t];
    int                    pending_key            [   addr_t];
    int unsigned           version                [   addr_t];

    // Expected answers of destinations, sources and pairs over time
    mask_change_t          destination_log        [MAX_TILES] [$];
    mask_change_t          source_log             [MAX_TILES] [$];
    mask_change_t          pair_log[int]                      [$];

    master_knobs_t         master_knobs           [MAX_TILES];
    slave_knobs_t          slave_knobs            [MAX_TILES];
    bit                    w_hold                 [MAX_TILES];
    bit                    zero_strobe_ok         [MAX_TILES];
    axi_txn                stalled_write          [MAX_TILES];
    int unsigned           stalled_beat           [MAX_TILES];
    int unsigned           cleared_beats          [MAX_TILES];
    longint unsigned       first_cleared_cycle    [MAX_TILES];
    bit                    timeouts_possible;

    // Statistics
    int unsigned           accepted_count         [MAX_TILES];
    int unsigned           answered_count         [MAX_TILES];
    longint unsigned       beats_answered;
    longint unsigned       checked_bytes;
    int unsigned           response_count         [        2] [4];
    int unsigned           slave_bursts;
    int unsigned           open_count;
    int unsigned           hazards;
    int unsigned           slave_max_open_reads   [MAX_TILES];
    int unsigned           slave_zero_strobe_beats[MAX_TILES];
    int unsigned           slave_requests         [MAX_TILES];
    longint unsigned       slave_worst_answer     [MAX_TILES];
    longint unsigned       last_progress;
    longint unsigned       first_accept_cycle;
    longint unsigned       last_answer_cycle;

    function new(int unsigned cols, int unsigned rows, int unsigned data_w, int unsigned addr_w,
                 int unsigned id_w, int unsigned tile_shift);
      this.cols       = cols;
      this.rows       = rows;
      this.tiles      = cols * rows;
      this.data_bytes = data_w / 8;
      this.addr_w     = addr_w;
      this.id_w       = id_w;
      this.tile_shift = tile_shift;
      for (int unsigned tile = 0; tile < MAX_TILES; tile++) begin
        master_knobs[tile] = '{bready_pct: 100, rready_pct: 100, w_gap_pct: 0, w_early: 0};
        slave_knobs[tile]  = default_slave();
      end
    endfunction

    function slave_knobs_t default_slave();
      slave_knobs_t knobs = '{
          awready_pct: 100,
          wready_pct: 100,
          arready_pct: 100,
          delay_min: 0,
          delay_max: 0,
          interleave: 0,
          extremes: 0,
          never_read: 0,
          never_write: 0,
          wready_drop_beat: -1,
          wready_drop_cycles: 0,
          wready_drop_skip: 0,
          aw_waits_w: 0,
          stall_beat: -1,
          stall_cycles: 0,
          read_budget: -1
      };
      return knobs;
    endfunction

    // Address map
    function int decode(addr_t addr);
      int unsigned x;
      int unsigned y;
      if ((addr >> (tile_shift + 8)) != 0) return -1;
      x = int'((addr >> tile_shift) & 15);
      y = int'((addr >> (tile_shift + 4)) & 15);
      if (x >= cols || y >= rows) return -1;
      return int'(y * cols + x);
    endfunction

    function addr_t tile_base(int unsigned tile);
      addr_t coords = addr_t'({4'(tile / cols), 4'(tile % cols)});
      return coords << tile_shift;
    endfunction

    function logic [7:0] coord_of(int unsigned tile);
      return {4'(tile / cols), 4'(tile % cols)};
    endfunction

    // Expected answer sets. A log entry of MASK_NONE adds no constraint.
    function void expect_destination(int unsigned tile, resp_mask_t mask);
      destination_log[tile].push_back('{cycle, mask});
    endfunction

    function void expect_source(int unsigned tile, resp_mask_t mask);
      source_log[tile].push_back('{cycle, mask});
    endfunction

    function void expect_pair(int unsigned source, int unsigned target, resp_mask_t mask);
      pair_log[source*MAX_TILES+target].push_back('{cycle, mask});
    endfunction

    function resp_mask_t log_value(mask_change_t log[$], longint unsigned when);
      resp_mask_t mask = MASK_NONE;
      foreach (log[index]) begin
        if (log[index].cycle <= when) mask = log[index].mask;
      end
      return mask;
    endfunction

    function resp_mask_t mask_at(int unsigned source, int unsigned target, longint unsigned when);
      resp_mask_t pair = MASK_NONE;
      resp_mask_t from = log_value(source_log[source], when);
      resp_mask_t to = log_value(destination_log[target], when);
      if (pair_log.exists(source * MAX_TILES + target)) begin
        pair = log_value(pair_log[source*MAX_TILES+target], when);
      end
      if (pair != MASK_NONE) return pair;
      if (from == MASK_DECERR || to == MASK_DECERR) return MASK_DECERR;
      if ((from | to) != MASK_NONE) return from | to;
      return MASK_OKAY;
    endfunction

    function resp_mask_t changes_after(axi_txn txn, mask_change_t log[$]);
      resp_mask_t mask = MASK_NONE;
      foreach (log[index]) begin
        if (log[index].cycle > txn.accept_cycle) begin
          mask |= mask_at(txn.source, txn.target, log[index].cycle);
        end
      end
      return mask;
    endfunction

    // Union of the expected sets over the life of a transaction
    function resp_mask_t allowed(axi_txn txn);
      resp_mask_t  mask;
      int unsigned pair_key;
      if (txn.expect_mask != MASK_NONE) return txn.expect_mask;
      if (txn.local_resp != MASK_NONE) return txn.local_resp;
      pair_key = txn.source * MAX_TILES + txn.target;
      mask     = mask_at(txn.source, txn.target, txn.accept_cycle);
      mask |= changes_after(txn, source_log[txn.source]);
      mask |= changes_after(txn, destination_log[txn.target]);
      if (pair_log.exists(pair_key)) mask |= changes_after(txn, pair_log[pair_key]);

      // Our slaves support exclusive access, so an exclusive read that reaches one is EXOKAY
      if (txn.lock && mask[RESP_OKAY]) begin
        mask[RESP_EXOKAY] = 1'b1;
        if (!txn.write) mask[RESP_OKAY] = 1'b0;
      end
      return mask;
    endfunction

    // Chunks of a burst as the request travels
    function void make_chunks(axi_txn txn);
      int unsigned count = chunk_count(txn);
      txn.chunks.delete();
      for (int unsigned index = 0; index < count; index++) begin
        axi_chunk chunk = new();
        chunk.txn = txn;
        chunk.index = index;
        chunk.first_beat = index * CHUNK_BEATS;
        chunk.beats      = (count == 1) ? txn.beats() :
            ((txn.beats() - chunk.first_beat < CHUNK_BEATS) ? txn.beats() - chunk.first_beat :
                                                              CHUNK_BEATS);
        chunk.addr = (index == 0) ? txn.addr :
            align_down(txn.addr, txn.size) + (addr_t'(chunk.first_beat) << txn.size);
        txn.chunks.push_back(chunk);
      end
    endfunction

    function data_t data_mask();
      return (data_t'(1) << (8 * data_bytes)) - 1;
    endfunction

    function int unsigned chunk_count(axi_txn txn);
      return (txn.burst == BURST_INCR && !txn.lock) ? (txn.len + CHUNK_BEATS) / CHUNK_BEATS : 1;
    endfunction

    function int chunk_key(int unsigned target, int unsigned source, bit write, int unsigned id);
      return int'(((target * MAX_TILES + source) * 2 + write) * MAX_IDS + id);
    endfunction

    function int chunk_of_beat(axi_txn txn, int unsigned beat);
      return (txn.chunks.size() > 1) ? int'(beat / CHUNK_BEATS) : 0;
    endfunction

    // Master model: queue a request
    function void issue(axi_txn txn);
      txn.target = decode(txn.addr);
      if (txn.write) aw_queue[txn.source].push_back(txn);
      else ar_queue[txn.source].push_back(txn);
    endfunction

    // Master model: request handshake
    function void accept(axi_txn txn);
      int key = int'(txn.source * MAX_IDS + txn.id);
      int pair_key = int'(txn.source * MAX_TILES + txn.target);
      int chunk_list;
      txn.accepted     = 1'b1;
      txn.accept_cycle = cycle;
      open_count++;
      if (first_accept_cycle == 0) first_accept_cycle = cycle;
      accepted_count[txn.source]++;
      if (txn.target < 0) begin
        txn.local_resp = MASK_DECERR;
      end else if (pair_log.exists(
              pair_key
          ) && log_value(
              pair_log[pair_key], cycle
          ) == MASK_SLVERR) begin
        txn.local_resp = MASK_SLVERR;
      end else begin
        make_chunks(txn);
        chunk_list = chunk_key(txn.target, txn.source, txn.write, txn.id);
        foreach (txn.chunks[index]) expected_chunks[chunk_list].push_back(txn.chunks[index]);
      end
      if (txn.target >= 0 && waits_behind(txn)) hazards++;
      txn.chunk_state = new[(txn.chunks.size() > 0) ? txn.chunks.size() : 1];
      txn.beat_resp   = new[txn.beats()];
      if (txn.write) begin
        open_write[key].push_back(txn);
        if (txn.target >= 0) note_write(txn);
      end else begin
        open_read[key].push_back(txn);
        if (txn.target >= 0 && txn.check_data) snapshot_read(txn);
      end
    endfunction

    // Reference memory: a write is pending from its acceptance to its answer
    function void note_write(axi_txn txn);
      int writer = int'(txn.source * MAX_IDS + txn.id);
      for (int unsigned beat = 0; beat < txn.beats(); beat++) begin
        addr_t       at = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat);
        addr_t       base = at - (at % data_bytes);
        int unsigned low;
        int unsigned high;
        beat_lanes(at, txn.size, data_bytes, low, high);
        for (int unsigned lane = low; lane <= high; lane++) begin
          if (txn.strb[beat][lane]) txn.written[base+lane] = txn.data[beat][8*lane+:8];
        end
      end
      foreach (txn.written[at]) begin
        if (!pending.exists(at) || pending[at] == 0) begin
          pending[at]     = 0;
          pending_key[at] = writer;
        end else if (pending_key[at] != writer) begin
          // Writes of two threads to one byte land in any order
          unknown[at]     = 1'b1;
          pending_key[at] = -1;
        end
        pending[at]++;
        version[at]           = version.exists(at) ? version[at] + 1 : 1;
        txn.write_version[at] = version[at];
      end
    endfunction

    function void settle_write(axi_txn txn, axi_resp_e resp);
      bit landed = txn.lock ? (resp == RESP_EXOKAY) : (resp == RESP_OKAY);
      bit failed = (resp == RESP_SLVERR || resp == RESP_DECERR) && txn.local_resp == MASK_NONE;
      foreach (txn.written[at]) begin
        pending[at]--;
        if (failed) begin
          unknown[at] = 1'b1;
        end else if (version[at] == txn.write_version[at] && pending[at] == 0) begin
          if (landed) begin
            reference[at] = txn.written[at];
            unknown[at]   = 1'b0;
          end
        end
      end
    endfunction

    function bit byte_known(addr_t at);
      if (pending.exists(at) && pending[at] != 0) return 0;
      if (unknown.exists(at) && unknown[at]) return 0;
      return 1;
    endfunction

    function logic [7:0] expected_byte(addr_t at);
      return reference.exists(at) ? reference[at] : initial_byte(at);
    endfunction

    // Reference memory: bytes of a read whose value is settled at its acceptance
    function void snapshot_read(axi_txn txn);
      txn.checks.delete();
      for (int unsigned beat = 0; beat < txn.beats(); beat++) begin
        addr_t       at = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat);
        addr_t       base = at - (at % data_bytes);
        int unsigned low;
        int unsigned high;
        beat_lanes(at, txn.size, data_bytes, low, high);
        for (int unsigned lane = low; lane <= high; lane++) begin
          addr_t byte_addr = base + lane;
          if (byte_known(byte_addr)) begin
            txn.checks.push_back('{beat, lane, byte_addr, expected_byte(byte_addr),
                                 version.exists(byte_addr) ? version[byte_addr] : 0});
          end
        end
      end
    endfunction

    // Master model: B handshake
    function void write_answer(int unsigned tile, int unsigned id, axi_resp_e resp);
      int         key = int'(tile * MAX_IDS + id);
      axi_txn     txn;
      resp_mask_t mask;
      if (!open_write.exists(key) || open_write[key].size() == 0) begin
        fail($sformatf("tile %0d: B for ID %0d with no write outstanding", tile, id));
        return;
      end
      txn      = open_write[key].pop_front();
      txn.resp = resp;
      mask     = allowed(txn);
      foreach (txn.chunks[index]) close_chunk(txn.chunks[index]);
      if (!mask[resp]) begin
        fail($sformatf(
             "%s answered %s, expected %s", txn.describe(), resp_name(resp), mask_name(mask)));
      end
      if (resp == RESP_EXOKAY && !txn.lock)
        fail($sformatf("%s: EXOKAY without AWLOCK", txn.describe()));
      if (resp == RESP_OKAY || resp == RESP_EXOKAY) begin
        foreach (txn.chunks[index]) begin
          if (!txn.chunks[index].done) begin
            fail($sformatf(
                 "%s answered %s before its slave answered chunk %0d",
                 txn.describe(),
                 resp_name(
                     resp
                 ),
                 index
                 ));
          end
        end
      end
      if (txn.target >= 0) settle_write(txn, resp);
      finish_txn(txn, resp);
    endfunction

    // Master model: R handshake
    function void read_beat(int unsigned tile, int unsigned id, data_t data, axi_resp_e resp,
                            bit last);
      int          key = int'(tile * MAX_IDS + id);
      axi_txn      txn = read_current[tile];
      resp_mask_t  mask;
      int          chunk;
      int unsigned beat;
      if (txn == null) begin
        if (!open_read.exists(key) || open_read[key].size() == 0) begin
          fail($sformatf("tile %0d: R for ID %0d with no read outstanding", tile, id));
          return;
        end
        txn                = open_read[key][0];
        txn.beat           = 0;
        txn.check_index    = 0;
        read_current[tile] = txn;
      end else if (txn.id != id) begin
        fail($sformatf("tile %0d: R beat of ID %0d inside the burst of %s", tile, id, txn.describe()
             ));
        return;
      end
      beat                = txn.beat;
      chunk               = chunk_of_beat(txn, beat);
      mask                = allowed(txn);
      txn.beat_resp[beat] = resp;
      if (!mask[resp]) begin
        fail($sformatf(
             "%s beat %0d answered %s, expected %s",
             txn.describe(),
             beat,
             resp_name(
                 resp
             ),
             mask_name(
                 mask
             )
             ));
      end

      // Chunk granularity: a refused chunk is DECERR throughout, a timed-out tail is SLVERR
      if (txn.local_resp == MASK_NONE) begin
        if (beat == txn.chunks[chunk].first_beat) begin
          close_chunk(txn.chunks[chunk]);
          txn.chunk_state[chunk] = resp;
        end else if ((txn.chunk_state[chunk] == RESP_DECERR) != (resp == RESP_DECERR)) begin
          fail($sformatf(
               "%s beat %0d %s inside a chunk begun with %s",
               txn.describe(),
               beat,
               resp_name(
                   resp
               ),
               resp_name(
                   axi_resp_e'(txn.chunk_state[chunk])
               )
               ));
        end else if (txn.chunk_state[chunk] == RESP_SLVERR && resp != RESP_SLVERR) begin
          fail($sformatf(
               "%s beat %0d %s after a SLVERR beat of its chunk",
               txn.describe(),
               beat,
               resp_name(
                   resp
               )
               ));
        end else begin
          txn.chunk_state[chunk] = resp;
        end
        if ((resp == RESP_OKAY || resp == RESP_EXOKAY) && !txn.chunks[chunk].seen) begin
          fail($sformatf(
               "%s beat %0d %s but chunk %0d never reached the slave",
               txn.describe(),
               beat,
               resp_name(
                   resp
               ),
               chunk
               ));
        end
      end
      if ((resp == RESP_SLVERR || txn.local_resp != MASK_NONE) && (data & data_mask()) != '0) begin
        fail($sformatf(
             "%s beat %0d %s with data 0x%0h, expected zero",
             txn.describe(),
             beat,
             resp_name(
                 resp
             ),
             data & data_mask()
             ));
      end

      // Settled bytes of a beat that the slave answered
      while (txn.check_index < txn.checks.size() && txn.checks[txn.check_index].beat == beat) begin
        byte_check_t check = txn.checks[txn.check_index++];
        int unsigned now_version = version.exists(check.addr) ? version[check.addr] : 0;
        if ((resp == RESP_OKAY || resp == RESP_EXOKAY) && now_version == check.version) begin
          checked_bytes++;
          if (data[8*check.lane+:8] !== check.value) begin
            fail($sformatf(
                 "%s beat %0d byte 0x%0h lane %0d reads 0x%02h, expected 0x%02h",
                 txn.describe(),
                 beat,
                 check.addr,
                 check.lane,
                 data[8*check.lane+:8],
                 check.value
                 ));
          end
        end
      end

      if (last != (beat == txn.len)) begin
        fail($sformatf("%s: RLAST %0b on beat %0d of %0d", txn.describe(), last, beat, txn.beats()
             ));
      end
      txn.beat++;
      if (last || txn.beat == txn.beats()) begin
        void'(open_read[key].pop_front());
        read_current[tile] = null;
        txn.resp           = resp;
        if (txn.local_resp == MASK_NONE) begin
          for (int unsigned index = 0; index < txn.chunks.size(); index++) begin
            if (txn.chunk_state[index] inside {RESP_OKAY, RESP_EXOKAY}
                && !txn.chunks[index].done) begin
              fail($sformatf(
                   "%s: chunk %0d delivered before its slave finished it", txn.describe(), index));
            end
          end
        end
        finish_txn(txn, resp);
      end
    endfunction

    function void finish_txn(axi_txn txn, axi_resp_e resp);
      open_count--;
      txn.answered     = 1'b1;
      txn.answer_cycle = cycle;
      answered_count[txn.source]++;
      response_count[txn.write][resp]++;
      beats_answered += txn.beats();
      last_progress     = cycle;
      last_answer_cycle = cycle;
    endfunction

    function bit chunk_matches(axi_chunk chunk, addr_t addr, int unsigned len, int unsigned size,
                               axi_burst_e burst, bit lock, logic [3:0] cache, logic [2:0] prot,
                               logic [3:0] qos, logic [3:0] region);
      axi_txn txn = chunk.txn;
      return chunk.addr == addr && chunk.beats == len + 1 && txn.size == size
          && txn.burst == burst && txn.lock == lock && txn.cache == cache && txn.prot == prot
          && txn.qos == qos && txn.region == region;
    endfunction

    // The master has taken the first beat of a chunk, or the B of its write, so a chunk that is
    // not sent by now must never be sent
    function void close_chunk(axi_chunk chunk);
      if (chunk.closed) return;
      chunk.closed       = 1'b1;
      chunk.closed_cycle = cycle;
    endfunction

    // Request mesh: an initiator offered the head of a request packet in a given cycle
    function void request_sent(int unsigned source, longint unsigned offer_cycle, head_t head,
                               req_attr_t attr);
      bit       write = head_tag(head).kind == KIND_WRITE;
      int       target = int'(head.dst.y) * int'(cols) + int'(head.dst.x);
      int       key;
      axi_chunk late;
      string    what;
      what = $sformatf(
          "tile %0d request packet %s to tile (%0d, %0d) ID %0d addr 0x%0h %0d beats offered in cycle %0d",
          source,
          write ? "write" : "read",
          head.dst.x,
          head.dst.y,
          attr.id,
          attr.addr,
          attr.beats + 1,
          offer_cycle
      );
      if (head.dst.x >= cols || head.dst.y >= rows) begin
        fail($sformatf("%s: destination outside the mesh", what));
        return;
      end
      key = chunk_key(target, source, write, attr.id);
      if (expected_chunks.exists(key)) begin
        for (int index = 0; index < expected_chunks[key].size(); index++) begin
          axi_chunk chunk = expected_chunks[key][index];
          if (chunk.sent || !chunk_matches(
                  chunk,
                  attr.addr,
                  attr.beats,
                  attr.size,
                  attr.burst,
                  attr.lock,
                  attr.cache,
                  attr.prot,
                  attr.qos,
                  attr.region
              )) begin
            continue;
          end
          if (!chunk.closed || chunk.closed_cycle >= offer_cycle) begin
            chunk.sent       = 1'b1;
            chunk.sent_cycle = offer_cycle;
            return;
          end
          if (late == null) late = chunk;
        end
      end
      if (late != null) begin
        late.sent       = 1'b1;
        late.sent_cycle = offer_cycle;
        fail($sformatf(
             "%s: chunk %0d of %s sent after its answer reached the master in cycle %0d",
             what,
             late.index,
             late.txn.describe(),
             late.closed_cycle
             ));
        return;
      end
      fail($sformatf("%s: matches no unsent chunk of an accepted request", what));
    endfunction

    // A chunk at a slave must have been sent, and sent before its answer was decided
    function void check_sent(axi_chunk chunk, string what);
      if (!chunk.sent) begin
        fail($sformatf(
             "%s: chunk %0d of %s reached the slave, but its initiator never sent it%s",
             what,
             chunk.index,
             chunk.txn.describe(),
             chunk.closed ? $sformatf(
                 ", and it was answered in cycle %0d", chunk.closed_cycle
             ) : ""
             ));
      end else if (chunk.closed && chunk.sent_cycle > chunk.closed_cycle) begin
        fail($sformatf(
             "%s: chunk %0d of %s reached the slave, sent in cycle %0d after its answer in cycle %0d",
             what,
             chunk.index,
             chunk.txn.describe(),
             chunk.sent_cycle,
             chunk.closed_cycle
             ));
      end
    endfunction

    // Slave model: a request issued by a target
    function axi_chunk slave_request(int unsigned target, bit write, logic [15:0] ext_id,
                                     addr_t addr, int unsigned len, int unsigned size,
                                     axi_burst_e burst, bit lock, logic [3:0] cache,
                                     logic [2:0] prot, logic [3:0] qos, logic [3:0] region);
      int unsigned x = ext_id[id_w+:4];
      int unsigned y = ext_id[id_w+4+:4];
      int unsigned id = ext_id & ((1 << id_w) - 1);
      int unsigned source = y * cols + x;
      int          key;
      string       what;
      what = $sformatf(
          "tile %0d slave %s ID 0x%0h addr 0x%0h len %0d size %0d %s lock %0b",
          target,
          write ? "AW" : "AR",
          ext_id,
          addr,
          len,
          size,
          burst.name(),
          lock
      );
      slave_bursts++;
      slave_requests[target]++;
      if (x >= cols || y >= rows) begin
        fail($sformatf("%s: ID prefix names no tile", what));
        return null;
      end
      if (len >= CHUNK_BEATS) fail($sformatf("%s: longer than a chunk", what));
      if (decode(addr) != int'(target)) fail($sformatf("%s: address of another tile", what));
      key = chunk_key(target, source, write, id);
      if (expected_chunks.exists(key)) begin
        // Take a sent chunk first, so that an unsent one of the same fields is not used up
        for (int pass = 0; pass < 2; pass++) begin
          for (int index = 0; index < expected_chunks[key].size(); index++) begin
            axi_chunk chunk = expected_chunks[key][index];
            if (chunk.sent != (pass == 0)) continue;
            if (chunk_matches(chunk, addr, len, size, burst, lock, cache, prot, qos, region)) begin
              expected_chunks[key].delete(index);
              check_order(chunk);
              check_sent(chunk, what);
              chunk.seen       = 1'b1;
              chunk.seen_cycle = cycle;
              return chunk;
            end
          end
        end
      end
      fail($sformatf("%s: matches no chunk of an accepted request of tile %0d", what, source));
      if (expected_chunks.exists(key) && expected_chunks[key].size() != 0) begin
        axi_chunk chunk = expected_chunks[key][0];
        $display("  oldest expected: chunk %0d of %s, addr 0x%0h, %0d beats", chunk.index,
                 chunk.txn.describe(), chunk.addr, chunk.beats);
      end
      return null;
    endfunction

    // An older request of the same ID and channel that the ordering rule makes this one wait for
    function bit waits_behind(axi_txn txn);
      int     key = int'(txn.source * MAX_IDS + txn.id);
      axi_txn older_list                                [$];
      addr_t  first;
      addr_t  last;
      byte_range(txn.addr, txn.len, txn.size, txn.burst, first, last);
      if (txn.write ? !open_write.exists(key) : !open_read.exists(key)) return 0;
      older_list = txn.write ? open_write[key] : open_read[key];
      foreach (older_list[index]) begin
        addr_t older_first;
        addr_t older_last;
        if (older_list[index].target != txn.target) continue;
        byte_range(older_list[index].addr, older_list[index].len, older_list[index].size,
                   older_list[index].burst, older_first, older_last);
        if (!older_list[index].cache[1] || !txn.cache[1]
            || (first <= older_last && older_first <= last)) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // Same-ID hazards and non-modifiable chunk order, as the target sees them
    function void check_order(axi_chunk chunk);
      axi_txn txn = chunk.txn;
      int     key = int'(txn.source * MAX_IDS + txn.id);
      addr_t  first;
      addr_t  last;
      axi_txn older_list                                [$];
      if (chunk.index > 0 && !txn.cache[1] && !timeouts_possible
          && !txn.chunks[chunk.index-1].done) begin
        fail($sformatf(
             "%s: non-modifiable chunk %0d issued before chunk %0d completed",
             txn.describe(),
             chunk.index,
             chunk.index - 1
             ));
      end
      byte_range(txn.addr, txn.len, txn.size, txn.burst, first, last);
      if (txn.write ? !open_write.exists(key) : !open_read.exists(key)) return;
      older_list = txn.write ? open_write[key] : open_read[key];
      foreach (older_list[index]) begin
        axi_txn older = older_list[index];
        addr_t  older_first;
        addr_t  older_last;
        bit     conflict;
        if (older == txn) break;
        if (older.target != txn.target) continue;
        byte_range(older.addr, older.len, older.size, older.burst, older_first, older_last);
        conflict = !older.cache[1] || !txn.cache[1] || (first <= older_last && older_first <= last);
        if (!conflict) continue;
        foreach (older.chunks[part]) begin
          if (!older.chunks[part].done) begin
            fail($sformatf(
                 "%s reached its slave while the older %s was unanswered",
                 txn.describe(),
                 older.describe()
                 ));
            return;
          end
        end
      end
    endfunction

    function void slave_answer(axi_chunk chunk);
      if (chunk == null) return;
      chunk.done       = 1'b1;
      chunk.done_cycle = cycle;
    endfunction

    // Requests waiting to issue or to be answered
    function int unsigned waiting();
      int unsigned count = open_count;
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        count += aw_queue[tile].size() + ar_queue[tile].size();
      end
      return count;
    endfunction

    function void report_waiting();
      int unsigned shown = 0;
      foreach (open_write[key]) begin
        for (int index = 0; index < open_write[key].size(); index++) begin
          if (shown++ < 8) $display("  waiting: %s", open_write[key][index].describe());
        end
      end
      foreach (open_read[key]) begin
        for (int index = 0; index < open_read[key].size(); index++) begin
          if (shown++ < 16) begin
            $display("  waiting: %s, %0d beats received", open_read[key][index].describe(),
                     open_read[key][index].beat);
          end
        end
      end
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        if (aw_queue[tile].size() + ar_queue[tile].size() != 0) begin
          $display("  tile %0d: %0d AW and %0d AR not yet accepted", tile, aw_queue[tile].size(),
                   ar_queue[tile].size());
        end
      end
    endfunction

    // Reset of the block and of every tile model: pending writes leave their bytes unknown
    function void forget();
      for (int unsigned tile = 0; tile < MAX_TILES; tile++) begin
        aw_queue[tile].delete();
        ar_queue[tile].delete();
        read_current[tile] = null;
      end
      open_write.delete();
      open_read.delete();
      expected_chunks.delete();
      open_count     = 0;
      accepted_count = '{default: 0};
      answered_count = '{default: 0};
      foreach (pending[at]) begin
        if (pending[at] != 0) unknown[at] = 1'b1;
        pending[at] = 0;
      end
    endfunction

    // Random request of one master toward one tile. Writes go to the master's own slice of the
    // tile, so that writes of different masters never meet; reads go to any slice.
    function axi_txn random_txn(int unsigned source, int unsigned target, bit write,
                                traffic_t traffic);
      axi_txn      txn = new();
      int unsigned max_size = $clog2(data_bytes);
      int unsigned owner = write ? source : $urandom_range(tiles - 1);
      int unsigned choice = $urandom_range(99);
      addr_t       page;
      addr_t       bytes;
      addr_t       span;
      txn.write = write;
      txn.source = source;
      txn.id = $urandom_range(traffic.id_count - 1);
      txn.size = ($urandom_range(99) < traffic.narrow_pct) ? $urandom_range(max_size) : max_size;
      bytes = addr_t'(1) << txn.size;
      page = tile_base(target) + owner * SLICE_BYTES +
          $urandom_range(traffic.pages - 1) * PAGE_BYTES;
      if (choice < traffic.fixed_pct) begin
        txn.burst = BURST_FIXED;
        txn.len   = $urandom_range(15);
        txn.addr  = page + align_down($urandom_range(PAGE_BYTES - bytes), txn.size);
        if ($urandom_range(99) < traffic.unaligned_pct) txn.addr += $urandom_range(bytes - 1);
      end else if (choice < traffic.fixed_pct + traffic.wrap_pct) begin
        txn.burst = BURST_WRAP;
        txn.len   = (2 << $urandom_range(3)) - 1;
        txn.addr  = page + align_down($urandom_range(PAGE_BYTES - 1), txn.size);
      end else begin
        txn.burst = BURST_INCR;
        txn.len = ($urandom_range(99) < traffic.long_pct) ? $urandom_range(255, 16) :
            $urandom_range(traffic.max_len - 1);
        if ((txn.len + 1) * bytes > PAGE_BYTES) txn.len = PAGE_BYTES / bytes - 1;
        span     = (txn.len + 1) * bytes;
        txn.addr = page + align_down($urandom_range(PAGE_BYTES - span), txn.size);
        if ($urandom_range(99) < traffic.unaligned_pct) txn.addr += $urandom_range(bytes - 1);
      end
      txn.cache = ($urandom_range(99) < traffic.modifiable_pct) ?
          {2'($urandom), 1'b1, 1'($urandom)} : {3'b000, 1'($urandom)};
      txn.prot = 3'($urandom);
      txn.qos = 4'($urandom);
      txn.region = 4'($urandom);
      if (write) fill_write(txn, traffic.partial_strobe_pct);
      if ($urandom_range(99) < traffic.undecoded_pct) txn.addr = undecoded(txn.addr);
      return txn;
    endfunction

    // Data and strobes of a write: every lane of each beat, or a random part of them
    function void fill_write(axi_txn txn, int unsigned partial_pct);
      txn.data = new[txn.beats()];
      txn.strb = new[txn.beats()];
      for (int unsigned beat = 0; beat < txn.beats(); beat++) begin
        addr_t       at = beat_address(txn.addr, txn.len, txn.size, txn.burst, beat);
        int unsigned low;
        int unsigned high;
        beat_lanes(at, txn.size, data_bytes, low, high);
        txn.data[beat] = {8{$urandom}};
        txn.strb[beat] = '0;
        for (int unsigned lane = low; lane <= high; lane++) begin
          txn.strb[beat][lane] = ($urandom_range(99) < partial_pct) ? 1'($urandom) : 1'b1;
        end
      end
    endfunction

    // The same offset with a bit set above the tile bits, or a column outside the mesh
    function addr_t undecoded(addr_t addr);
      if (addr_w > tile_shift + 8 && (cols == 16 || $urandom_range(1))) begin
        return addr | (addr_t'(1) << $urandom_range(addr_w - 1, tile_shift + 8));
      end
      return (addr & ~(addr_t'(15) << tile_shift)) | (addr_t'($urandom_range(
          15, cols
      )) << tile_shift);
    endfunction

    // Exclusive read and the exclusive write that follows its answer, on the master's slice
    function void exclusive_pair(int unsigned source, int unsigned target, int unsigned id,
                                 int unsigned page_index, output axi_txn read,
                                 output axi_txn write);
      int unsigned max_size = $clog2(data_bytes);
      int unsigned size = $urandom_range(max_size);
      int unsigned total_log = $urandom_range((size + 4 < 7) ? size + 4 : 7, size);
      addr_t       total = addr_t'(1) << total_log;
      addr_t       page = tile_base(target) + source * SLICE_BYTES + page_index * PAGE_BYTES;
      read         = new();
      read.write   = 1'b0;
      read.source  = source;
      read.id      = id;
      read.size    = size;
      read.len     = (1 << (total_log - size)) - 1;
      read.burst   = BURST_INCR;
      read.lock    = 1'b1;
      read.addr    = page + ($urandom_range(PAGE_BYTES - 1) & ~(total - 1));
      read.cache   = 4'b0011;
      read.prot    = 3'($urandom);
      read.qos     = 4'($urandom);
      read.region  = 4'($urandom);
      write        = new();
      write.write  = 1'b1;
      write.source = source;
      write.id     = id;
      write.size   = size;
      write.len    = read.len;
      write.burst  = BURST_INCR;
      write.lock   = 1'b1;
      write.addr   = read.addr;
      write.cache  = read.cache;
      write.prot   = read.prot;
      write.qos    = read.qos;
      write.region = read.region;
      write.after  = read;
      fill_write(write, 0);
    endfunction

    function void summary();
      $display(
          "%0d requests answered (%0d data beats), %0d read bytes compared, %0d slave bursts",
          response_count[0][0] + response_count[0][1] + response_count[0][2] + response_count[0][3] + response_count[1][0] + response_count[1][1] + response_count[1][2] + response_count[1][3],
          beats_answered, checked_bytes, slave_bursts);
      $display("%0d requests accepted behind an older one of their ID that they must wait for",
               hazards);
      $display("reads  OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d", response_count[0][0],
               response_count[0][1], response_count[0][2], response_count[0][3]);
      $display("writes OKAY %0d EXOKAY %0d SLVERR %0d DECERR %0d", response_count[1][0],
               response_count[1][1], response_count[1][2], response_count[1][3]);
    endfunction
  endclass

  axi_env env;

endpackage
