// Reorder buffer unit testbench

module tb_ni_rob #(
  parameter int unsigned DATA_W     = 256,
  parameter int unsigned FLIT_W     = 288,
  parameter int unsigned ID_W       = 6,
  parameter int unsigned NI_SLOTS   = 16,
  parameter int unsigned ROB_BLOCKS = 16
);
  import bk_pkg::*;
  import bk_axi_pkg::*;

  // Targets of the network interface specification (section Performance)
  localparam int unsigned LATENCY_BOUND = 4;
  localparam real THROUGHPUT_TARGET = 0.85;
  localparam int unsigned THROUGHPUT_MIN_BLOCKS = 16;

  localparam int unsigned NUM_IDS = 4;
  localparam int LATENCY_LENGTHS[4] = '{0, 3, 15, 40};
  localparam int unsigned NUM_DESTS = 8;
  localparam int RELEASE_FILL[3] = '{1, 2, 3};
  localparam int RELEASE_OTHER = 4;
  localparam int unsigned MAX_BEATS = 256;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned MAX_REPORTS = 30;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  typedef enum int {
    DEST_NORMAL,
    DEST_REFUSE,
    DEST_HOLD
  } dest_mode_e;

  typedef enum int {
    CHUNK_PENDING,
    CHUNK_DATA,
    CHUNK_REFUSED
  } chunk_state_e;

  // DUT ports
  logic                                    clk;
  logic                                    rst_n;
  logic                                    bvalid;
  logic                                    bready;
  logic      [        ID_W-1:0]            bid;
  logic      [  AXI_RESP_W-1:0]            bresp;
  logic                                    rvalid;
  logic                                    rready;
  logic      [        ID_W-1:0]            rid;
  logic      [      DATA_W-1:0]            rdata;
  logic      [  AXI_RESP_W-1:0]            rresp;
  logic                                    rlast;
  logic                                    ej_tvalid;
  logic                                    ej_tready;
  logic      [      FLIT_W-1:0]            ej_tdata;
  logic                                    ej_tlast;
  logic                                    err_valid;
  logic                                    err_ready;
  err_resp_t                               err_data;
  logic      [    NI_SLOTS-1:0]            slot_free;
  logic      [    NI_SLOTS-1:0]            slot_busy;
  logic      [    NI_SLOTS-1:0]            slot_gen;
  logic      [    NI_SLOTS-1:0]            slot_stop;
  logic      [    NI_SLOTS-1:0][CHUNK_W:0] slot_done;
  logic                                    alloc_valid;
  logic      [      SLOT_W-1:0]            alloc_slot;
  ni_kind_e                                alloc_kind;
  logic      [        ID_W-1:0]            alloc_id;
  coord_t                                  alloc_dst;
  logic      [   AXI_LEN_W-1:0]            alloc_len;
  logic      [       CHUNK_W:0]            alloc_chunks;
  logic                                    alloc_lock;
  logic                                    alloc_local;
  axi_resp_e                               alloc_local_resp;
  logic                                    sent_valid;
  logic      [      SLOT_W-1:0]            sent_slot;
  logic                                    rsv_valid;
  logic                                    rsv_ready;
  logic      [      SLOT_W-1:0]            rsv_slot;
  logic      [     CHUNK_W-1:0]            rsv_chunk;
  logic                                    rsv_active;
  logic      [      SLOT_W-1:0]            rsv_active_slot;
  logic                                    tick;
  logic                                    paused;
  logic      [            15:0]            timeout;
  logic                                    dead_insert;
  coord_t                                  dead_tile;
  logic                                    release_pulse;
  coord_t                                  release_tile;
  logic                                    release_pending;
  logic      [DEAD_ENTRIES-1:0]            release_waiting_bits;
  coord_t    [DEAD_ENTRIES-1:0]            release_waiting_tiles;
  logic                                    req_inj_idle;
  logic                                    req_paused;
  logic                                    req_busy;
  logic                                    req_inj_hold;
  logic                                    response;
  logic                                    refusal;
  logic                                    timeout_event;
  logic                                    late_drop;
  logic                                    idle;

  bk_ni_rob #(
    .DATA_W    (DATA_W),
    .FLIT_W    (FLIT_W),
    .ID_W      (ID_W),
    .NI_SLOTS  (NI_SLOTS),
    .ROB_BLOCKS(ROB_BLOCKS)
  ) u_rob (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .s_bvalid_o            (bvalid),
    .s_bready_i            (bready),
    .s_bid_o               (bid),
    .s_bresp_o             (bresp),
    .s_rvalid_o            (rvalid),
    .s_rready_i            (rready),
    .s_rid_o               (rid),
    .s_rdata_o             (rdata),
    .s_rresp_o             (rresp),
    .s_rlast_o             (rlast),
    .rsp_ej_tvalid_i       (ej_tvalid),
    .rsp_ej_tready_o       (ej_tready),
    .rsp_ej_tdata_i        (ej_tdata),
    .rsp_ej_tlast_i        (ej_tlast),
    .req_err_valid_i       (err_valid),
    .req_err_ready_o       (err_ready),
    .req_err_data_i        (err_data),
    .slot_free_o           (slot_free),
    .slot_busy_o           (slot_busy),
    .slot_gen_o            (slot_gen),
    .slot_stop_o           (slot_stop),
    .slot_done_o           (slot_done),
    .alloc_valid_i         (alloc_valid),
    .alloc_slot_i          (alloc_slot),
    .alloc_kind_i          (alloc_kind),
    .alloc_id_i            (alloc_id),
    .alloc_dst_i           (alloc_dst),
    .alloc_len_i           (alloc_len),
    .alloc_chunks_i        (alloc_chunks),
    .alloc_lock_i          (alloc_lock),
    .alloc_local_i         (alloc_local),
    .alloc_local_resp_i    (alloc_local_resp),
    .sent_valid_i          (sent_valid),
    .sent_slot_i           (sent_slot),
    .rsv_valid_i           (rsv_valid),
    .rsv_ready_o           (rsv_ready),
    .rsv_slot_i            (rsv_slot),
    .rsv_chunk_i           (rsv_chunk),
    .rsv_active_i          (rsv_active),
    .rsv_active_slot_i     (rsv_active_slot),
    // Every write's W beats are taken by its allocation, as when the master
    // sends W ahead of AW
    .wdone_i               (alloc_valid && alloc_kind == KIND_WRITE),
    .wdone_slot_i          (alloc_slot),
    .req_disabled_i        (1'b0),
    .drained_o             (),
    .tick_i                (tick),
    .paused_i              (paused),
    .timeout_i             (timeout),
    .dead_insert_o         (dead_insert),
    .dead_tile_o           (dead_tile),
    .release_i             (release_pulse),
    .release_tile_i        (release_tile),
    .release_pending_o     (release_pending),
    .release_waiting_o     (release_waiting_bits),
    .release_waiting_tile_o(release_waiting_tiles),
    .req_inj_idle_i        (req_inj_idle),
    .req_paused_i          (req_paused),
    .req_busy_i            (req_busy),
    .req_inj_hold_o        (req_inj_hold),
    .response_o            (response),
    .refusal_o             (refusal),
    .timeout_o             (timeout_event),
    .late_drop_o           (late_drop),
    .idle_o                (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Reference of one transaction
  class Txn;
    int                        uid;
    bit                        is_write;
    int                        id;
    int                        slot;
    int                        len;
    int                        total;
    bit                        is_local;
    axi_resp_e                 local_code;
    bit                        lock;
    int                        dst;
    int                        sent;
    int                        reserved;
    int                        completed;
    bit                        timed_out;
    bit                        answered;
    axi_resp_e                 bresp;
    chunk_state_e              chunk_state [MAX_CHUNKS];
    int                        arrived     [MAX_CHUNKS];
    logic         [DATA_W-1:0] beat_data   [ MAX_BEATS];
    axi_resp_e                 beat_resp   [ MAX_BEATS];
    longint                    head_cycle;
    longint                    offer_cycle;
  endclass

  // A response packet or refusal echo on its way back
  class Packet;
    Txn                     txn;
    int                     slot;
    int                     chunk;
    bit                     gen;
    int                     beats;
    bit                     echo;
    err_code_e              code;
    logic      [DATA_W-1:0] data        [CHUNK_BEATS];
    axi_resp_e              resp        [CHUNK_BEATS];
    axi_resp_e              bresp;
    longint                 ready_cycle;
    bit                     own;
    bit                     refused;
  endclass

  // Knobs of the running phase
  int unsigned alloc_percent;
  int unsigned write_percent;
  int unsigned local_percent;
  int unsigned lock_percent;
  int unsigned long_percent;
  int unsigned refuse_percent;
  int unsigned error_percent;
  int unsigned send_percent;
  int unsigned rsv_percent;
  int unsigned gap_percent;
  int unsigned rready_percent;
  int unsigned bready_percent;
  int unsigned pause_percent;
  int unsigned stall_percent;
  int unsigned release_permille;
  bit          hold_req_pause;
  bit          ingress_hold;
  int unsigned delay_min;
  int unsigned delay_max;
  int unsigned fixed_len;
  bit          use_fixed_len;
  bit          reads_only;
  bit          keep_stopped;
  bit          random_on;
  int unsigned prescale;
  dest_mode_e  dest_mode              [NUM_DESTS];

  // Reference state
  Txn          slot_txn               [ NI_SLOTS];
  bit          gen_m                  [ NI_SLOTS];
  int          owed_m                 [ NI_SLOTS] [2];
  int          owed_dst_m             [ NI_SLOTS] [2];
  longint      since_progress         [ NI_SLOTS];
  longint      raw_since              [ NI_SLOTS];
  bit          paused_since           [ NI_SLOTS];
  bit          late_reported          [ NI_SLOTS];
  Txn          read_queue             [  NUM_IDS] [$];
  Txn          write_queue            [  NUM_IDS] [$];
  Txn          rsv_queue              [        $];
  Txn          directed               [        $];
  Packet       flight                 [        $];
  Packet       echo_pool              [        $];
  Packet       eject_pool             [        $];
  Packet       ej_packet;
  int          ej_flit;
  Packet       err_packet;
  Txn          r_open;
  int          r_beat;
  int          expect_dead            [        $];
  logic        prev_stop              [ NI_SLOTS];
  logic        prev_rvalid;
  logic        prev_rready;
  logic        prev_bvalid;
  logic        prev_bready;

  int unsigned errors;
  int unsigned checks;
  longint      cycle;
  longint      last_activity;
  int          next_uid;
  int unsigned prescale_count;
  int unsigned pause_left;
  int unsigned reset_left;
  bit          reset_request;

  // Event tallies, expected and seen
  int unsigned exp_late;
  int unsigned got_late;
  int unsigned exp_refusal;
  int unsigned got_refusal;
  int unsigned exp_response;
  int unsigned got_response;
  int unsigned exp_timeout;
  int unsigned got_timeout;
  int unsigned total_late;
  int unsigned total_timeouts;
  int unsigned total_refusals;
  int unsigned total_answers;
  int unsigned total_releases;
  int unsigned total_refused_releases;
  int unsigned total_beats;
  int unsigned max_latency;
  int unsigned latency_samples;

  // Request injection: the packet being injected, a stall of the mesh and
  // the releases waiting to be applied
  Packet       inj_packet;
  int unsigned inj_left;
  bit          inj_stall;
  int unsigned req_pause_left;
  int unsigned stall_left;
  int          release_waiting        [        $];
  bit          prev_release_pending;
  bit          prev_inj_taken;

  // Request side and network state of this cycle

  Txn          alloc_txn;
  Txn          rsv_txn;
  Txn          sent_txn;
  bit          prev_rsv_granted;
  bit          prev_ej_taken;

  int          release_request;
  bit          zero_load;

  // Throughput window
  bit          measure;
  longint      measure_start;
  longint      measure_end;
  int unsigned measure_beats;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic int chunk_beats(Txn t, int chunk);
    if (chunk == t.total - 1) return (t.len % CHUNK_BEATS) + 1;
    return CHUNK_BEATS;
  endfunction

  function automatic coord_t dest_coord(int dst);
    return '{y: COORD_W'(dst / 4 + 1), x: COORD_W'(dst % 4)};
  endfunction

  function automatic axi_resp_e random_resp(bit lock);
    int unsigned draw;
    draw = $urandom_range(99, 0);
    if (lock) return draw < 50 ? RESP_EXOKAY : draw < 90 ? RESP_OKAY : RESP_SLVERR;
    if (draw >= error_percent) return draw < error_percent + 3 ? RESP_EXOKAY : RESP_OKAY;
    return draw % 2 ? RESP_SLVERR : RESP_DECERR;
  endfunction

  // Draw a transaction of the running phase
  function automatic Txn new_txn();
    Txn t;
    t          = new();
    t.uid      = next_uid++;
    t.is_write = !reads_only && $urandom_range(99, 0) < write_percent;
    t.id       = $urandom_range(NUM_IDS - 1, 0);
    if (use_fixed_len) t.len = fixed_len;
    else if ($urandom_range(99, 0) < long_percent) t.len = $urandom_range(MAX_BEATS - 1, 16);
    else t.len = $urandom_range(15, 0);
    t.is_local   = $urandom_range(99, 0) < local_percent;
    t.local_code = $urandom_range(1, 0) ? RESP_DECERR : RESP_SLVERR;
    t.lock       = !t.is_local && t.len < 16 && $urandom_range(99, 0) < lock_percent;
    t.dst        = $urandom_range(NUM_DESTS - 1, 0);
    return t;
  endfunction

  function automatic Txn make_txn(bit is_write, int id, int len, int dst, bit is_local,
                                  axi_resp_e local_code);
    Txn t;
    t            = new();
    t.uid        = next_uid++;
    t.is_write   = is_write;
    t.id         = id;
    t.len        = len;
    t.dst        = dst;
    t.is_local   = is_local;
    t.local_code = local_code;
    t.lock       = 1'b0;
    return t;
  endfunction

  function automatic int lowest_free();
    for (int s = 0; s < NI_SLOTS; s++) begin
      if (slot_free[s]) return s;
    end
    return -1;
  endfunction

  // Number of completions still on their way for a transaction
  function automatic int in_flight(Txn t);
    int count;
    count = 0;
    foreach (flight[i]) if (flight[i].txn == t) count++;
    foreach (echo_pool[i]) if (echo_pool[i].txn == t) count++;
    foreach (eject_pool[i]) if (eject_pool[i].txn == t) count++;
    if (ej_packet != null && ej_packet.txn == t && ej_flit == 0) count++;
    if (err_packet != null && err_packet.txn == t) count++;
    if (inj_packet != null && inj_packet.echo && !inj_packet.refused && inj_packet.txn == t)
      count++;
    return count;
  endfunction

  function automatic int outstanding();
    int count;
    count = 0;
    for (int s = 0; s < NI_SLOTS; s++) if (slot_txn[s] != null) count++;
    return count + directed.size();
  endfunction

  function automatic int network_size();
    return flight.size() + echo_pool.size() + eject_pool.size() + (ej_packet != null)
         + (err_packet != null) + (inj_packet != null && inj_packet.echo && !inj_packet.refused);
  endfunction

  // Build the completion of a sent chunk
  function automatic void send_chunk(Txn t);
    Packet p;
    p       = new();
    p.txn   = t;
    p.slot  = t.slot;
    p.chunk = t.sent;
    p.gen   = slot_gen[t.slot];
    p.beats = t.is_write ? 0 : chunk_beats(t, t.sent);
    p.echo  = dest_mode[t.dst] == DEST_REFUSE || $urandom_range(99, 0) < refuse_percent;
    p.code  = $urandom_range(1, 0) ? ERR_DST_DISABLED : ERR_SRC_DISABLED;
    p.bresp = random_resp(t.lock);
    for (int b = 0; b < p.beats; b++) begin
      p.data[b] = {(DATA_W + 31) / 32{$urandom()}};
      p.resp[b] = random_resp(t.lock);
    end
    if (dest_mode[t.dst] == DEST_HOLD) p.ready_cycle = NEVER;
    else p.ready_cycle = cycle + $urandom_range(delay_max, delay_min);
    inj_packet = p;
    inj_left   = req_header_flits(FLIT_W) + (t.is_write ? chunk_beats(t, t.sent) : 0);
    if (!p.echo) flight.push_back(p);
    t.sent++;
  endfunction

  // Move packets whose time has come to the echo channel or the ejection pool
  function automatic void advance_network();
    for (int i = flight.size() - 1; i >= 0; i--) begin
      if (flight[i].ready_cycle <= cycle) begin
        if (flight[i].echo) echo_pool.push_back(flight[i]);
        else eject_pool.push_back(flight[i]);
        flight.delete(i);
      end
    end
  endfunction

  // Deliver every held completion of a destination
  function automatic void deliver_held(int dst);
    foreach (flight[i]) begin
      if (flight[i].txn.dst == dst && flight[i].ready_cycle == NEVER) begin
        flight[i].ready_cycle = cycle + $urandom_range(20, 1);
      end
    end
  endfunction

  // Flit of the packet in the ejection stream
  function automatic logic [FLIT_W-1:0] packet_flit(Packet p, int flit);
    logic    [FLIT_W-1:0] value;
    ni_tag_t              tag;
    value = '0;
    if (flit == 0) begin
      tag.kind          = p.txn.is_write ? KIND_WRITE : KIND_READ;
      tag.slot          = SLOT_W'(p.slot);
      tag.chunk         = CHUNK_W'(p.chunk);
      tag.gen           = p.gen;
      value[HEAD_W-1:0] = tag_head('0, dest_coord(p.txn.dst), tag, LEN_W'(p.beats + 1));
      if (p.txn.is_write) value[BRESP_LSB+:AXI_RESP_W] = p.bresp;
    end else begin
      value[DATA_W-1:0]         = p.data[flit-1];
      value[DATA_W+:AXI_RESP_W] = p.resp[flit-1];
    end
    return value;
  endfunction

  // Decide at the head or echo whether the slot takes the completion. The
  // interface takes it when the slot is live, not timed out and in the tag's
  // generation; that must name exactly the packet's own transaction.
  function automatic bit take_completion(Packet p);
    Txn owner;
    bit own_dut;
    bit own_true;
    owner    = slot_txn[p.slot];
    own_dut  = owner != null && !owner.timed_out && gen_m[p.slot] == p.gen;
    own_true = owner == p.txn && !p.txn.timed_out;
    check(own_dut == own_true, $sformatf(
          "completion of transaction %0d (slot %0d gen %0d) would be taken by transaction %0d",
          p.txn.uid,
          p.slot,
          p.gen,
          owner == null ? -1 : owner.uid
          ));
    if (!own_dut) begin
      check(owed_m[p.slot][p.gen] > 0, $sformatf(
            "late completion for slot %0d gen %0d owes none", p.slot, p.gen));
      if (owed_m[p.slot][p.gen] > 0) owed_m[p.slot][p.gen]--;
      exp_late++;
      total_late++;
    end
    p.own = own_dut;
    return own_dut;
  endfunction

  function automatic void progress(int slot);
    since_progress[slot] = 0;
    raw_since[slot]      = 0;
    paused_since[slot]   = 1'b0;
    late_reported[slot]  = 1'b0;
  endfunction

  // Take a completion of a write or an echo
  function automatic void complete_chunk(Packet p, axi_resp_e resp);
    Txn t;
    t = p.txn;
    t.completed++;
    if (!t.is_write) begin
      t.chunk_state[p.chunk] = CHUNK_REFUSED;
    end else begin
      t.bresp = resp_merge(t.bresp, resp);
    end
    progress(p.slot);
  endfunction

  // Expected beat of a read on R
  function automatic void expected_beat(Txn t, int beat, output logic [DATA_W-1:0] data,
                                        output axi_resp_e resp);
    int chunk;
    chunk = beat / CHUNK_BEATS;
    data  = '0;
    resp  = RESP_SLVERR;
    if (t.is_local) begin
      resp = t.local_code;
    end else if (t.chunk_state[chunk] == CHUNK_REFUSED) begin
      resp = RESP_DECERR;
    end else if (t.chunk_state[chunk] == CHUNK_DATA) begin
      check(t.arrived[chunk] > beat % CHUNK_BEATS, $sformatf(
            "read %0d beat %0d on R before its data flit arrived", t.uid, beat));
      data = t.beat_data[beat];
      resp = t.beat_resp[beat];
      if (!t.lock && resp == RESP_EXOKAY) resp = RESP_OKAY;
    end else begin
      check(t.timed_out, $sformatf("read %0d beat %0d on R before its chunk completed", t.uid, beat
            ));
    end
  endfunction

  function automatic void free_slot(Txn t);
    t.answered       = 1'b1;
    slot_txn[t.slot] = null;
    exp_response++;
    total_answers++;
  endfunction

  // Check an R beat at its handshake
  function automatic void take_r();
    Txn                     t;
    logic      [DATA_W-1:0] data;
    axi_resp_e              resp;
    if (r_open == null) begin
      if (read_queue[rid].size() == 0) begin
        fail($sformatf("R beat with ID %0d and no read outstanding", rid));
        return;
      end
      r_open = read_queue[rid][0];
      r_beat = 0;
    end else if (rid != ID_W'(r_open.id)) begin
      fail($sformatf(
           "R beat of ID %0d inside the burst of read %0d (ID %0d)", rid, r_open.uid, r_open.id));
      return;
    end
    t = r_open;
    expected_beat(t, r_beat, data, resp);
    check(rdata == data, $sformatf(
          "read %0d beat %0d data %0h, expected %0h", t.uid, r_beat, rdata, data));
    check(rresp == resp, $sformatf(
          "read %0d beat %0d RRESP %0d, expected %0d", t.uid, r_beat, rresp, resp));
    check(rlast == (r_beat == t.len), $sformatf(
          "read %0d beat %0d of %0d: RLAST %0d", t.uid, r_beat, t.len + 1, rlast));
    total_beats++;
    if (measure) measure_beats++;
    if (rlast || r_beat == t.len) begin
      void'(read_queue[t.id].pop_front());
      free_slot(t);
      r_open = null;
    end else begin
      r_beat++;
    end
  endfunction

  // Check a B answer at its handshake
  function automatic void take_b();
    Txn        t;
    axi_resp_e resp;
    if (write_queue[bid].size() == 0) begin
      fail($sformatf("B with ID %0d and no write outstanding", bid));
      return;
    end
    t = write_queue[bid].pop_front();
    if (t.is_local) resp = t.local_code;
    else if (t.timed_out) resp = RESP_SLVERR;
    else resp = t.bresp;
    check(t.is_local || t.timed_out || t.completed == t.total, $sformatf(
          "write %0d answered with %0d of %0d chunks", t.uid, t.completed, t.total));
    check(bresp == resp, $sformatf("write %0d BRESP %0d, expected %0d", t.uid, bresp, resp));
    free_slot(t);
  endfunction

  // Record a timeout seen on slot_stop and check its time against the
  // bounds of the specification (section Timeouts)
  function automatic void take_timeout(int s);
    Txn     t;
    bit     old_gen;
    longint low;
    longint high;
    t = slot_txn[s];
    if (t == null) begin
      fail($sformatf("slot %0d stopped with no transaction", s));
      return;
    end
    check(!t.is_local && t.completed < t.total, $sformatf(
          "transaction %0d timed out with %0d sent, %0d of %0d complete",
          t.uid,
          t.sent,
          t.completed,
          t.total
          ));
    low  = longint'(timeout) * (prescale + 1);
    high = (longint'(timeout) + 1) * (prescale + 1) + 4;
    // The counts include the cycle of the progress itself
    if (!paused_since[s]) begin
      check(since_progress[s] - 1 >= low && since_progress[s] - 1 <= high, $sformatf(
            "transaction %0d timed out %0d cycles after progress, bounds %0d..%0d",
            t.uid,
            since_progress[s] - 1,
            low,
            high
            ));
    end else begin
      check(raw_since[s] - 1 >= low, $sformatf(
            "transaction %0d timed out %0d cycles after progress, below %0d",
            t.uid,
            raw_since[s] - 1,
            low
            ));
    end
    t.timed_out = 1'b1;
    old_gen     = gen_m[s];
    check(owed_m[s][old_gen] == 0, $sformatf("slot %0d timed out over owed completions", s));
    owed_m[s][old_gen]     = in_flight(t);
    owed_dst_m[s][old_gen] = t.dst;
    check(owed_m[s][old_gen] == t.sent - t.completed, $sformatf(
          "transaction %0d: %0d completions in flight, %0d sent and %0d complete",
          t.uid,
          owed_m[s][old_gen],
          t.sent,
          t.completed
          ));
    gen_m[s] = !old_gen;
    expect_dead.push_back(t.dst);
    exp_timeout++;
    total_timeouts++;
  endfunction

  // Forget the completions owed by a destination, as once it is retired
  function automatic void release_dest(int dst);
    bit to_come;
    to_come = inj_packet != null && inj_packet.echo && !inj_packet.refused
           && inj_packet.txn.dst == dst && inj_packet.txn.timed_out;
    foreach (flight[i]) begin
      if (flight[i].echo && flight[i].txn.dst == dst && flight[i].txn.timed_out) to_come = 1'b1;
    end
    foreach (echo_pool[i]) begin
      if (echo_pool[i].txn.dst == dst && echo_pool[i].txn.timed_out) to_come = 1'b1;
    end
    if (err_packet != null && err_packet.txn.dst == dst && err_packet.txn.timed_out) begin
      to_come = 1'b1;
    end
    check(!to_come, $sformatf(
          "release of tile %0d applied while a refusal to it can still come", dst));
    for (int i = flight.size() - 1; i >= 0; i--) begin
      if (flight[i].txn.dst == dst && flight[i].txn.timed_out) flight.delete(i);
    end
    for (int i = eject_pool.size() - 1; i >= 0; i--) begin
      if (eject_pool[i].txn.dst == dst && eject_pool[i].txn.timed_out) eject_pool.delete(i);
    end
    for (int s = 0; s < NI_SLOTS; s++) begin
      for (int g = 0; g < 2; g++) begin
        if (owed_dst_m[s][g] == dst) owed_m[s][g] = 0;
      end
    end
  endfunction

  // Clear the reference at reset
  function automatic void clear_reference();
    for (int s = 0; s < NI_SLOTS; s++) begin
      slot_txn[s]      = null;
      gen_m[s]         = 1'b0;
      owed_m[s][0]     = 0;
      owed_m[s][1]     = 0;
      owed_dst_m[s][0] = -1;
      owed_dst_m[s][1] = -1;
      prev_stop[s]     = 1'b0;
      progress(s);
    end
    for (int i = 0; i < NUM_IDS; i++) begin
      read_queue[i].delete();
      write_queue[i].delete();
    end
    rsv_queue.delete();
    flight.delete();
    echo_pool.delete();
    eject_pool.delete();
    expect_dead.delete();
    ej_packet  = null;
    err_packet = null;
    inj_packet = null;
    inj_left   = 0;
    release_waiting.delete();
    prev_release_pending = 1'b0;
    prev_inj_taken       = 1'b0;
    r_open               = null;
    exp_late             = 0;
    got_late             = 0;
    exp_refusal          = 0;
    got_refusal          = 0;
    exp_response         = 0;
    got_response         = 0;
    exp_timeout          = 0;
    got_timeout          = 0;
    prev_rvalid          = 1'b0;
    prev_bvalid          = 1'b0;
  endfunction

  function automatic void drive_idle();
    alloc_valid      = 1'b0;
    alloc_slot       = '0;
    alloc_kind       = KIND_READ;
    alloc_id         = '0;
    alloc_dst        = '0;
    alloc_len        = '0;
    alloc_chunks     = '0;
    alloc_lock       = 1'b0;
    alloc_local      = 1'b0;
    alloc_local_resp = RESP_OKAY;
    sent_valid       = 1'b0;
    sent_slot        = '0;
    rsv_valid        = 1'b0;
    rsv_slot         = '0;
    rsv_chunk        = '0;
    rsv_active       = 1'b0;
    rsv_active_slot  = '0;
    ej_tvalid        = 1'b0;
    ej_tdata         = '0;
    ej_tlast         = 1'b0;
    err_valid        = 1'b0;
    err_data         = '0;
    rready           = 1'b0;
    bready           = 1'b0;
    tick             = 1'b0;
    paused           = 1'b0;
    release_pulse    = 1'b0;
    release_tile     = '0;
    req_inj_idle     = 1'b1;
    req_paused       = 1'b0;
    req_busy         = 1'b0;
  endfunction

  // Compare the slot table with the reference after the last edge
  function automatic void observe();
    // A release is applied at the edge where its pending state falls
    if (prev_release_pending && !release_pending) begin
      check(release_waiting.size() > 0, "release applied with none requested");
      foreach (release_waiting[i]) release_dest(release_waiting[i]);
      total_releases++;
      release_waiting.delete();
    end
    if (release_pending) begin
      check(req_inj_hold, "request injection not held while a release is pending");
    end
    prev_release_pending = release_pending;

    for (int s = 0; s < NI_SLOTS; s++) begin
      if (slot_stop[s] && !prev_stop[s]) take_timeout(s);
      prev_stop[s] = slot_stop[s];
    end
    for (int s = 0; s < NI_SLOTS; s++) begin
      Txn t;
      t = slot_txn[s];
      check(slot_busy[s] == (t != null), $sformatf("slot %0d busy %0d", s, slot_busy[s]));
      check(slot_gen[s] == gen_m[s], $sformatf(
            "slot %0d generation %0d, expected %0d", s, slot_gen[s], gen_m[s]));
      if (t != null) begin
        check(slot_done[s] == (CHUNK_W + 1)'(t.completed), $sformatf(
              "slot %0d done %0d, expected %0d", s, slot_done[s], t.completed));
        check(slot_stop[s] == t.timed_out, $sformatf("slot %0d stop %0d", s, slot_stop[s]));
      end
      if (slot_free[s]) begin
        check(t == null && owed_m[s][gen_m[s]] == 0, $sformatf(
              "slot %0d free while it holds a transaction or owes %0d", s, owed_m[s][gen_m[s]]));
      end
    end
    check(idle == (outstanding() == directed.size()), "idle_o does not match the slot table");

    // Events of the last edge
    if (late_drop) got_late++;
    if (refusal) got_refusal++;
    if (response) got_response++;
    if (timeout_event) got_timeout++;
    if (dead_insert) begin
      int found;
      found = -1;
      foreach (expect_dead[i]) if (dest_coord(expect_dead[i]) == dead_tile) found = i;
      check(found >= 0, $sformatf("dead list insert of tile %0h without a timeout to it", dead_tile
            ));
      if (found >= 0) expect_dead.delete(found);
    end

    // Handshake rules toward the master
    if (prev_rvalid && !prev_rready) check(rvalid, "RVALID withdrawn before its handshake");
    if (prev_bvalid && !prev_bready) check(bvalid, "BVALID withdrawn before its handshake");
  endfunction

  // Timer inputs
  function automatic void drive_timer();
    tick           = prescale_count >= prescale;
    prescale_count = tick ? 0 : prescale_count + 1;
    if (pause_left > 0) pause_left--;
    else if ($urandom_range(999, 0) < pause_percent) pause_left = $urandom_range(60, 1);
    if (req_pause_left > 0) req_pause_left--;
    else if ($urandom_range(999, 0) < pause_percent) req_pause_left = $urandom_range(60, 1);
    req_paused = req_pause_left > 0 || hold_req_pause;
    if (stall_left > 0) stall_left--;
    else if ($urandom_range(999, 0) < stall_percent) stall_left = $urandom_range(40, 1);
    paused = req_paused || pause_left > 0;
  endfunction

  // Allocate a slot as the request side does, one per cycle
  function automatic void drive_alloc();
    int s;
    alloc_txn = null;
    s         = lowest_free();
    if (s < 0) return;
    if (directed.size() > 0) alloc_txn = directed.pop_front();
    else if (random_on && $urandom_range(99, 0) < alloc_percent) alloc_txn = new_txn();
    if (alloc_txn == null) return;
    alloc_txn.slot        = s;
    alloc_txn.total       = alloc_txn.is_local ? 0 : alloc_txn.len / CHUNK_BEATS + 1;
    alloc_txn.bresp       = alloc_txn.lock ? RESP_EXOKAY : RESP_OKAY;
    alloc_txn.head_cycle  = -1;
    alloc_txn.offer_cycle = -1;
    for (int c = 0; c < MAX_CHUNKS; c++) begin
      alloc_txn.chunk_state[c] = CHUNK_PENDING;
      alloc_txn.arrived[c]     = 0;
    end
    alloc_valid      = 1'b1;
    alloc_slot       = SLOT_W'(s);
    alloc_kind       = alloc_txn.is_write ? KIND_WRITE : KIND_READ;
    alloc_id         = ID_W'(alloc_txn.id);
    alloc_dst        = dest_coord(alloc_txn.dst);
    alloc_len        = AXI_LEN_W'(alloc_txn.len);
    alloc_chunks     = (CHUNK_W + 1)'(alloc_txn.total);
    alloc_lock       = alloc_txn.lock;
    alloc_local      = alloc_txn.is_local;
    alloc_local_resp = alloc_txn.local_code;
  endfunction

  // Reserve read blocks in allocation order, one chunk at a time
  function automatic void drive_rsv();
    // Hold a request until it is granted
    if (rsv_valid && !prev_rsv_granted) return;
    rsv_valid = 1'b0;
    while (rsv_queue.size() > 0) begin
      Txn t;
      t = rsv_queue[0];
      if (t.answered || t.reserved == t.total || (t.timed_out && !keep_stopped)) begin
        void'(rsv_queue.pop_front());
      end else begin
        break;
      end
    end
    rsv_active      = rsv_queue.size() > 0;
    rsv_active_slot = rsv_queue.size() > 0 ? SLOT_W'(rsv_queue[0].slot) : '0;
    if (rsv_queue.size() > 0 && $urandom_range(99, 0) < rsv_percent) begin
      rsv_txn   = rsv_queue[0];
      rsv_valid = 1'b1;
      rsv_slot  = SLOT_W'(rsv_txn.slot);
      rsv_chunk = CHUNK_W'(rsv_txn.reserved);
    end
  endfunction

  // Send one chunk per cycle of a transaction that is not stopped
  function automatic void drive_sent();
    Txn candidates[$];
    sent_txn = null;
    if (inj_left > 0 || req_inj_hold || $urandom_range(99, 0) >= send_percent) return;
    for (int s = 0; s < NI_SLOTS; s++) begin
      Txn t;
      t = slot_txn[s];
      if (t == null || t.is_local || t.timed_out || slot_stop[s] || t.sent == t.total) continue;
      if (!t.is_write && t.sent >= t.reserved) continue;
      candidates.push_back(t);
    end
    if (candidates.size() == 0) return;
    sent_txn   = candidates[$urandom_range(candidates.size()-1, 0)];
    sent_valid = 1'b1;
    sent_slot  = SLOT_W'(sent_txn.slot);
  endfunction

  // Show the ingress busy while it holds a flit taken in the last cycle, a
  // head still to be refused, or an echo not yet taken
  function automatic void drive_busy();
    req_busy = prev_inj_taken || echo_pool.size() > 0 || err_packet != null;
    foreach (flight[i]) if (flight[i].echo) req_busy = 1'b1;
  endfunction

  // Let the ingress refuse the heads that it holds
  function automatic void free_held_heads();
    foreach (flight[i]) begin
      if (flight[i].echo && flight[i].ready_cycle == NEVER) flight[i].ready_cycle = cycle + 2;
    end
  endfunction

  // Refuse a release as the register window does: four other releases wait
  function automatic bit release_refused(int dst);
    if (release_waiting_bits != '1) return 1'b0;
    for (int i = 0; i < DEAD_ENTRIES; i++) begin
      if (release_waiting_tiles[i] == dest_coord(dst)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int releases_waiting();
    return $countones(release_waiting_bits);
  endfunction

  // Offer echoes and ejected flits
  function automatic void drive_network();
    if (err_packet == null && echo_pool.size() > 0) begin
      int pick;
      pick       = $urandom_range(echo_pool.size() - 1, 0);
      err_packet = echo_pool[pick];
      echo_pool.delete(pick);
    end
    err_valid = err_packet != null;
    if (err_packet != null) begin
      err_data.code = err_packet.code;
      err_data.head = head_t'(packet_flit(err_packet, 0));
    end

    if (ej_tvalid && !prev_ej_taken) return;
    ej_tvalid = 1'b0;
    if (ej_packet == null && eject_pool.size() > 0 && $urandom_range(99, 0) >= gap_percent) begin
      int pick;
      pick      = $urandom_range(eject_pool.size() - 1, 0);
      ej_packet = eject_pool[pick];
      eject_pool.delete(pick);
      ej_flit = 0;
    end
    if (ej_packet != null && (ej_flit == 0 || $urandom_range(99, 0) >= gap_percent)) begin
      ej_tvalid = 1'b1;
      ej_tdata  = packet_flit(ej_packet, ej_flit);
      ej_tlast  = ej_flit == ej_packet.beats;
    end
  endfunction

  // Apply this cycle's handshakes to the reference
  function automatic void commit();
    bit ej_take;
    bit r_take;
    bit b_take;

    // Allocation
    if (alloc_valid) begin
      Txn t;
      t                = alloc_txn;
      slot_txn[t.slot] = t;
      if (t.is_write) write_queue[t.id].push_back(t);
      else read_queue[t.id].push_back(t);
      if (!t.is_write && !t.is_local) rsv_queue.push_back(t);
      progress(t.slot);
    end

    // Reservation and sending
    prev_rsv_granted = rsv_valid && rsv_ready;
    if (rsv_valid && rsv_ready) rsv_txn.reserved++;
    if (sent_valid) begin
      send_chunk(sent_txn);
      progress(sent_txn.slot);
    end

    // The ingress takes one flit per cycle unless paused or stalled, and
    // refuses a head two cycles after taking it
    prev_inj_taken = 1'b0;
    if (inj_left > 0 && !req_paused && !inj_stall && stall_left == 0) begin
      if (inj_packet.echo && !inj_packet.refused) begin
        inj_packet.refused     = 1'b1;
        inj_packet.ready_cycle = ingress_hold ? NEVER : cycle + 2;
        flight.push_back(inj_packet);
      end
      prev_inj_taken = 1'b1;
      inj_left--;
      if (inj_left == 0) inj_packet = null;
    end

    // Echo of a refused chunk
    if (err_valid && err_ready) begin
      exp_refusal++;
      total_refusals++;
      if (take_completion(err_packet)) complete_chunk(err_packet, RESP_DECERR);
      err_packet = null;
    end

    // Ejected flit
    ej_take       = ej_tvalid && ej_tready;
    prev_ej_taken = ej_take;
    if (ej_packet != null && ej_flit > 0 && ej_packet.own) progress(ej_packet.slot);
    if (ej_take) begin
      Packet p;
      p = ej_packet;
      if (ej_flit == 0) begin
        if (take_completion(p)) begin
          progress(p.slot);
          if (p.txn.is_write) begin
            complete_chunk(p, p.bresp);
          end else begin
            p.txn.chunk_state[p.chunk] = CHUNK_DATA;
            for (int b = 0; b < p.beats; b++) begin
              p.txn.beat_data[p.chunk*CHUNK_BEATS+b] = p.data[b];
              p.txn.beat_resp[p.chunk*CHUNK_BEATS+b] = p.resp[b];
            end
            if (p.chunk == 0) p.txn.head_cycle = cycle;
          end
          if (p.txn.is_write) p.txn.head_cycle = cycle;
        end
      end else if (p.own) begin
        p.txn.arrived[p.chunk]++;
        if (ej_tlast) p.txn.completed++;
      end
      if (ej_tlast) ej_packet = null;
      else ej_flit++;
      last_activity = cycle;
    end

    // Answers to the master
    r_take = rvalid && rready;
    b_take = bvalid && bready;
    if (rvalid && r_open == null && read_queue[rid].size() > 0) begin
      Txn t;
      t = read_queue[rid][0];
      if (t.offer_cycle < 0) begin
        t.offer_cycle = cycle;
        if (t.head_cycle >= 0) record_latency(t);
      end
    end
    if (bvalid && write_queue[bid].size() > 0) begin
      Txn t;
      t = write_queue[bid][0];
      if (t.offer_cycle < 0) begin
        t.offer_cycle = cycle;
        if (t.head_cycle >= 0) record_latency(t);
      end
    end
    if (r_take) begin
      take_r();
      last_activity = cycle;
    end
    if (b_take) begin
      take_b();
      last_activity = cycle;
    end
    prev_rvalid = rvalid;
    prev_rready = rready;
    prev_bvalid = bvalid;
    prev_bready = bready;

    // Time since progress

    for (int s = 0; s < NI_SLOTS; s++) begin
      raw_since[s]++;
      if (paused) paused_since[s] = 1'b1;
      else since_progress[s]++;
    end
  endfunction

  function automatic void record_latency(Txn t);
    int unsigned latency;
    latency = int'(t.offer_cycle - t.head_cycle);
    if (!zero_load) return;
    latency_samples++;
    if (latency > max_latency) max_latency = latency;
    check(latency <= LATENCY_BOUND, $sformatf(
          "%s %0d offered %0d cycles after its response head, bound %0d",
          t.is_write ? "write" : "read",
          t.uid,
          latency,
          LATENCY_BOUND
          ));
  endfunction

  // Late timeouts: a waiting transaction must not outlive the upper bound
  function automatic void check_overdue();
    longint high;
    if (timeout == 0) return;
    high = (longint'(timeout) + 1) * (prescale + 1) + 4;
    for (int s = 0; s < NI_SLOTS; s++) begin
      Txn t;
      t = slot_txn[s];
      if (t == null || t.is_local || t.timed_out || t.completed == t.total) continue;
      if (paused_since[s] || late_reported[s]) continue;
      if (since_progress[s] > high) begin
        fail($sformatf(
             "transaction %0d waited %0d cycles without a timeout, bound %0d",
             t.uid,
             since_progress[s],
             high
             ));
        late_reported[s] = 1'b1;
      end
    end
  endfunction

  // One cycle of the request side, the network and the master
  always @(negedge clk) begin
    cycle++;
    if (reset_request) begin
      reset_request = 1'b0;
      reset_left    = 3;
      rst_n         = 1'b0;
      drive_idle();
      clear_reference();
    end else if (reset_left > 0) begin
      reset_left--;
      check(!rvalid && !bvalid && idle, "answer offered or slot held during reset");
      if (reset_left == 0) rst_n = 1'b1;
      last_activity = cycle;
    end else if (rst_n) begin
      observe();
      check_overdue();
      advance_network();
      alloc_valid   = 1'b0;
      sent_valid    = 1'b0;
      release_pulse = 1'b0;
      if (random_on && release_request < 0 && $urandom_range(999, 0) < release_permille) begin
        release_request = $urandom_range(NUM_DESTS - 1, 0);
      end
      if (release_request >= 0 && release_refused(release_request)) begin
        total_refused_releases++;
        release_request = -1;
      end else if (release_request >= 0) begin
        release_pulse = 1'b1;
        release_tile  = dest_coord(release_request);
        release_waiting.push_back(release_request);
        release_request = -1;
      end
      drive_timer();
      req_inj_idle = inj_left == 0;
      drive_alloc();
      drive_rsv();
      drive_sent();
      drive_network();
      drive_busy();
      rready = $urandom_range(99, 0) < rready_percent;
      bready = $urandom_range(99, 0) < bready_percent;
      #1;
      commit();
      if (outstanding() > 0 && cycle - last_activity > WATCHDOG) begin
        fail($sformatf(
             "no progress for %0d cycles with %0d transactions outstanding", WATCHDOG, outstanding()
             ));
        last_activity = cycle;
      end
    end
  end

  // Phase control
  function automatic void set_defaults();
    alloc_percent    = 40;
    write_percent    = 40;
    local_percent    = 8;
    lock_percent     = 5;
    long_percent     = 15;
    refuse_percent   = 5;
    error_percent    = 10;
    send_percent     = 70;
    rsv_percent      = 80;
    gap_percent      = 15;
    rready_percent   = 70;
    bready_percent   = 70;
    pause_percent    = 0;
    stall_percent    = 0;
    release_permille = 0;
    hold_req_pause   = 1'b0;
    ingress_hold     = 1'b0;
    inj_stall        = 1'b0;
    delay_min        = 4;
    delay_max        = 60;
    use_fixed_len    = 1'b0;
    reads_only       = 1'b0;
    keep_stopped     = 1'b0;
    random_on        = 1'b0;
    zero_load        = 1'b0;
    measure          = 1'b0;
    for (int d = 0; d < NUM_DESTS; d++) dest_mode[d] = DEST_NORMAL;
  endfunction

  task automatic set_timeout(int unsigned value, int unsigned divider);
    @(posedge clk);
    timeout  = 16'(value);
    prescale = divider;
  endtask

  // Wait until every transaction is answered and every event reported
  task automatic drain(string name);
    longint start;
    random_on = 1'b0;
    start     = cycle;
    while ((outstanding() > 0 || network_size() > held_count()) && cycle - start < 200000) begin
      @(posedge clk);
    end
    repeat (NI_SLOTS + 8) @(posedge clk);
    check(outstanding() == 0, $sformatf("%s: %0d transactions never answered", name, outstanding()
          ));
    check(got_late == exp_late, $sformatf(
          "%s: %0d late drops reported, %0d expected", name, got_late, exp_late));
    check(got_refusal == exp_refusal, $sformatf(
          "%s: %0d refusals reported, %0d expected", name, got_refusal, exp_refusal));
    check(got_response == exp_response, $sformatf(
          "%s: %0d responses reported, %0d expected", name, got_response, exp_response));
    check(got_timeout == exp_timeout, $sformatf(
          "%s: %0d timeouts reported, %0d expected", name, got_timeout, exp_timeout));
    check(expect_dead.size() == 0, $sformatf(
          "%s: %0d dead list inserts missing", name, expect_dead.size()));
    $display("tb_ni_rob: %s done at cycle %0d: %0d answers, %0d timeouts, %0d late, %0d refusals",
             name, cycle, total_answers, total_timeouts, total_late, total_refusals);
  endtask

  function automatic int held_count();
    int count;
    count = 0;
    foreach (flight[i]) if (flight[i].ready_cycle == NEVER) count++;
    return count;
  endfunction

  task automatic run_random(string name, int unsigned cycles);
    $display("tb_ni_rob: %s for %0d cycles", name, cycles);
    random_on = 1'b1;
    repeat (cycles) @(posedge clk);
    drain(name);
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_answered(Txn t, int unsigned limit);
    int unsigned count;
    count = 0;
    while (!t.answered && count < limit) begin
      @(posedge clk);
      count++;
    end
    check(t.answered, $sformatf("transaction %0d not answered within %0d cycles", t.uid, limit));
  endtask

  task automatic wait_timed_out(Txn t, int unsigned limit);
    int unsigned count;
    count = 0;
    while (!t.timed_out && count < limit) begin
      @(posedge clk);
      count++;
    end
    check(t.timed_out, $sformatf("transaction %0d did not time out within %0d cycles", t.uid, limit
          ));
  endtask

  // Zero-load latency of single reads and writes of several lengths
  task automatic phase_latency();
    Txn t;
    $display("tb_ni_rob: zero-load latency");
    set_defaults();
    zero_load      = 1'b1;
    gap_percent    = 0;
    rready_percent = 100;
    bready_percent = 100;
    send_percent   = 100;
    refuse_percent = 0;
    foreach (LATENCY_LENGTHS[i]) begin
      t = make_txn(1'b0, i % NUM_IDS, LATENCY_LENGTHS[i], 1, 1'b0, RESP_OKAY);
      directed.push_back(t);
      wait_answered(t, 500);
      wait_cycles(4);
      t = make_txn(1'b1, i % NUM_IDS, LATENCY_LENGTHS[i], 2, 1'b0, RESP_OKAY);
      directed.push_back(t);
      wait_answered(t, 500);
      wait_cycles(4);
    end
    check(latency_samples == 2 * $size(LATENCY_LENGTHS), $sformatf(
          "latency measured %0d times", latency_samples));
    $display("tb_ni_rob: zero-load latency at most %0d cycles over %0d answers", max_latency,
             latency_samples);
    drain("latency");
  endtask

  // R throughput with 16-beat reads of four IDs
  task automatic phase_throughput();
    real rate;
    $display("tb_ni_rob: throughput of 16-beat reads, %0d IDs", NUM_IDS);
    set_defaults();
    reads_only     = 1'b1;
    use_fixed_len  = 1'b1;
    fixed_len      = 15;
    local_percent  = 0;
    lock_percent   = 0;
    refuse_percent = 0;
    alloc_percent  = 100;
    send_percent   = 100;
    gap_percent    = 0;
    rready_percent = 100;
    delay_min      = 20;
    delay_max      = 20;
    random_on      = 1'b1;
    wait_cycles(300);
    measure_beats = 0;
    measure_start = cycle;
    measure       = 1'b1;
    wait_cycles(3000);
    measure     = 1'b0;
    measure_end = cycle;
    rate        = real'(measure_beats) / real'(measure_end - measure_start);
    if (ROB_BLOCKS >= THROUGHPUT_MIN_BLOCKS) begin
      check(rate >= THROUGHPUT_TARGET, $sformatf(
            "R throughput %0.3f beats per cycle, target %0.2f", rate, THROUGHPUT_TARGET));
      $display("tb_ni_rob: R throughput %0.3f beats per cycle, target %0.2f", rate,
               THROUGHPUT_TARGET);
    end else begin
      $display(
          "tb_ni_rob: R throughput %0.3f beats per cycle with %0d blocks (target checked at %0d)",
          rate, ROB_BLOCKS, THROUGHPUT_MIN_BLOCKS);
    end
    drain("throughput");
  endtask

  // Sample the interface between edges, after the cycle's inputs
  task automatic settle();
    @(negedge clk);
    #2;
  endtask

  // Late completions at two generations of one slot
  task automatic phase_generations();
    Txn first;
    Txn second;
    Txn third;
    int slot;
    bit first_gen;
    $display("tb_ni_rob: late completions at two generations");
    set_defaults();
    refuse_percent = 0;
    error_percent  = 0;
    gap_percent    = 0;
    rready_percent = 100;
    bready_percent = 100;
    send_percent   = 100;
    set_timeout(3, 3);
    dest_mode[5] = DEST_HOLD;

    // Time out a read at one generation, then a write in the same slot at
    // the other generation, and hold that write's B so that it stays live
    first        = make_txn(1'b0, 1, 20, 5, 1'b0, RESP_OKAY);
    directed.push_back(first);
    wait_timed_out(first, 400);
    slot      = first.slot;
    first_gen = !gen_m[slot];
    wait_answered(first, 400);
    settle();
    check(slot_free[slot], $sformatf("slot %0d not free in its new generation", slot));
    bready_percent = 0;
    second         = make_txn(1'b1, 1, 0, 5, 1'b0, RESP_OKAY);
    directed.push_back(second);
    wait_timed_out(second, 400);
    check(second.slot == slot, $sformatf(
          "second transaction took slot %0d, not %0d", second.slot, slot));
    settle();
    check(slot_gen[slot] == first_gen, "slot not back at its first generation after two timeouts");

    // Late answers of both generations arrive while the timed-out write
    // holds the slot at the first generation
    deliver_held(5);
    wait_cycles(60);
    check(!second.answered, "held write answered");
    bready_percent = 100;
    wait_answered(second, 400);
    settle();
    check(slot_free[slot], $sformatf("slot %0d not free after its late completions", slot));

    // Two timeouts, then the slot owes at its generation and stays out of use
    first = make_txn(1'b0, 2, 3, 5, 1'b0, RESP_OKAY);
    directed.push_back(first);
    wait_timed_out(first, 400);
    slot = first.slot;
    wait_answered(first, 400);
    second = make_txn(1'b0, 2, 33, 5, 1'b0, RESP_OKAY);
    directed.push_back(second);
    wait_timed_out(second, 400);
    check(second.slot == slot, $sformatf("second read took slot %0d, not %0d", second.slot, slot));
    wait_answered(second, 400);
    wait_cycles(NI_SLOTS + 4);
    settle();
    check(!slot_free[slot], $sformatf("slot %0d free while its generation owes", slot));
    third = make_txn(1'b1, 2, 0, 3, 1'b0, RESP_OKAY);
    directed.push_back(third);
    wait_answered(third, 400);
    check(third.slot != slot, "a write took the slot whose generation owes");

    // Release the destination and the slot is free again
    release_request = 5;
    wait_cycles(4);
    settle();
    check(slot_free[slot], $sformatf("slot %0d not free after the release", slot));

    set_timeout(0, 0);
    dest_mode[5] = DEST_NORMAL;
    drain("generations");
  endtask

  // A release waits while a refusal of a chunk to its destination can still
  // come: first from a head that the mesh has not yet taken, then from one
  // held by a paused ingress
  task automatic phase_release();
    Txn          first;
    int          slot;
    int unsigned count;
    $display("tb_ni_rob: release with a refusal still to come");
    set_defaults();
    rready_percent = 100;
    send_percent   = 100;
    dest_mode[6]   = DEST_REFUSE;
    set_timeout(3, 3);

    inj_stall = 1'b1;
    first     = make_txn(1'b0, 0, 0, 6, 1'b0, RESP_OKAY);
    directed.push_back(first);
    wait_timed_out(first, 400);
    check(first.sent == 1, "stalled read not sent");
    slot = first.slot;
    wait_answered(first, 400);
    release_request = 6;
    wait_cycles(50);
    settle();
    check(release_pending, "release applied while the refused head waits in the injection port");
    check(owed_m[slot][!gen_m[slot]] == 1, $sformatf(
          "slot %0d owes %0d, expected 1", slot, owed_m[slot][!gen_m[slot]]));
    inj_stall = 1'b0;
    wait_cycles(20);
    settle();
    check(!release_pending, "release still pending after the refusal arrived");
    check(owed_m[slot][!gen_m[slot]] == 0, $sformatf("slot %0d still owes after the refusal", slot
          ));

    inj_stall = 1'b1;
    first     = make_txn(1'b1, 0, 20, 6, 1'b0, RESP_OKAY);
    directed.push_back(first);
    wait_timed_out(first, 400);
    slot = first.slot;
    wait_answered(first, 400);
    hold_req_pause  = 1'b1;
    inj_stall       = 1'b0;
    release_request = 6;
    wait_cycles(50);
    settle();
    check(release_pending, "release applied while the ingress is paused");
    hold_req_pause = 1'b0;
    wait_cycles(40);
    settle();
    check(!release_pending, "release still pending after the ingress reopened");
    check(owed_m[slot][!gen_m[slot]] == 0, $sformatf("slot %0d still owes after the refusal", slot
          ));

    // The ingress has taken the head but holds it, as for a local input port
    // without credit, so only busy shows that its refusal can still come
    ingress_hold = 1'b1;
    first        = make_txn(1'b0, 0, 0, 6, 1'b0, RESP_OKAY);
    directed.push_back(first);
    wait_timed_out(first, 400);
    slot = first.slot;
    wait_answered(first, 400);
    release_request = 6;
    wait_cycles(50);
    settle();
    check(release_pending && req_busy, "release applied while the ingress holds a head to refuse");
    check(owed_m[slot][!gen_m[slot]] == 1, $sformatf(
          "slot %0d owes %0d, expected 1", slot, owed_m[slot][!gen_m[slot]]));

    // A release of a waiting tile joins it, four fill the queue, and a fifth
    // of another tile would be refused
    release_request = 6;
    wait_cycles(2);
    settle();
    check(releases_waiting() == 1, $sformatf(
          "%0d releases wait after a join, expected 1", releases_waiting()));
    foreach (RELEASE_FILL[i]) begin
      release_request = RELEASE_FILL[i];
      wait_cycles(2);
    end
    settle();
    check(release_waiting_bits == '1, $sformatf(
          "releases waiting %b after four tiles", release_waiting_bits));
    foreach (RELEASE_FILL[i]) begin
      check(!release_refused(RELEASE_FILL[i]), $sformatf(
            "release of waiting tile %0d would be refused", RELEASE_FILL[i]));
    end
    check(release_refused(RELEASE_OTHER), "release of a fifth tile would not be refused");
    count           = total_refused_releases;
    release_request = 6;
    wait_cycles(2);
    release_request = RELEASE_OTHER;
    wait_cycles(2);
    settle();
    check(total_refused_releases == count + 1, "fifth release not refused");
    check(release_waiting_bits == '1 && release_pending, "queue changed by a join or a refusal");

    // Once the head is refused and its echo taken, all four apply together
    ingress_hold = 1'b0;
    free_held_heads();
    wait_cycles(20);
    settle();
    check(!release_pending && release_waiting_bits == '0, "releases still waiting after the echo");
    check(owed_m[slot][!gen_m[slot]] == 0, $sformatf("slot %0d still owes after the refusal", slot
          ));

    set_timeout(0, 0);
    drain("release");
  endtask

  // A read that times out before any chunk has a block, with a younger local
  // read of its ID behind it: both answered, the first with SLVERR beats
  task automatic phase_unsent_timeout();
    Txn first;
    Txn second;
    $display("tb_ni_rob: timeout of a read without blocks");
    set_defaults();
    rready_percent = 100;
    rsv_percent    = 0;
    set_timeout(3, 3);
    first  = make_txn(1'b0, 3, 40, 2, 1'b0, RESP_OKAY);
    second = make_txn(1'b0, 3, 5, 2, 1'b1, RESP_DECERR);
    directed.push_back(first);
    directed.push_back(second);
    wait_timed_out(first, 400);
    check(first.sent == 0, "read sent a chunk without a block");
    wait_answered(first, 400);
    wait_answered(second, 400);
    rsv_percent = 80;
    set_timeout(0, 0);
    drain("timeout without blocks");
  endtask

  initial begin
    errors                 = 0;
    checks                 = 0;
    cycle                  = 0;
    last_activity          = 0;
    next_uid               = 0;
    prescale               = 0;
    prescale_count         = 0;
    pause_left             = 0;
    reset_left             = 0;
    reset_request          = 1'b0;
    release_request        = -1;
    total_late             = 0;
    total_timeouts         = 0;
    total_refusals         = 0;
    total_answers          = 0;
    total_releases         = 0;
    total_refused_releases = 0;
    total_beats            = 0;
    max_latency            = 0;
    latency_samples        = 0;
    timeout                = '0;
    prev_rsv_granted       = 1'b0;
    prev_ej_taken          = 1'b0;
    set_defaults();
    drive_idle();
    clear_reference();
    rst_n = 1'b0;
    $display("tb_ni_rob: DATA_W %0d, FLIT_W %0d, ID_W %0d, NI_SLOTS %0d, ROB_BLOCKS %0d", DATA_W,
             FLIT_W, ID_W, NI_SLOTS, ROB_BLOCKS);
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;

    phase_latency();
    phase_throughput();

    // Out-of-order answers, refusals, local answers and backpressure
    set_defaults();
    run_random("random traffic", 8000);

    // Long bursts against few blocks: no lock-up of R
    set_defaults();
    long_percent   = 60;
    write_percent  = 20;
    rready_percent = 50;
    run_random("long bursts", 6000);

    // Timeouts with late completions, pauses and stopped reservations
    set_defaults();
    set_timeout(2, 3);
    pause_percent    = 5;
    stall_percent    = 5;
    release_permille = 3;
    keep_stopped     = 1'b1;
    run_random("timeouts", 8000);
    set_defaults();
    set_timeout(4, 1);
    delay_max = 40;
    run_random("timeouts, dropped reservations", 6000);
    set_timeout(0, 0);

    phase_generations();
    phase_unsent_timeout();
    phase_release();

    // Reset in the middle of traffic, then traffic again
    set_defaults();
    set_timeout(3, 2);
    random_on = 1'b1;
    wait_cycles(1500);
    $display("tb_ni_rob: reset in mid-traffic");
    @(posedge clk);
    reset_request = 1'b1;
    wait_cycles(10);
    set_timeout(0, 0);
    run_random("traffic after reset", 4000);

    $display(
        "tb_ni_rob: %0d checks, %0d answers, %0d R beats, %0d timeouts, %0d late, %0d releases",
        checks, total_answers, total_beats, total_timeouts, total_late, total_releases);
    $display("tb_ni_rob: %0d releases refused with four others waiting", total_refused_releases);
    if (errors == 0 && checks > 1000 && total_timeouts > 0 && total_late > 0 && total_releases > 2
        && total_refused_releases > 0)
      $display("PASS tb_ni_rob");
    else $error("FAIL tb_ni_rob: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
