// NI target unit testbench

module tb_ni_tgt;
  import bk_pkg::*;
  import bk_axi_pkg::*;

  parameter int unsigned DATA_W = 256;
  parameter int unsigned FLIT_W = 288;
  parameter int unsigned ADDR_W = 40;
  parameter int unsigned ID_W = 6;
  parameter int unsigned TGT_SLOTS = 16;
  parameter int unsigned TGT_READ_BLOCKS = 4;

  localparam int unsigned EXT_ID_W = EXT_ID_PREFIX_W + ID_W;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned HEAD_FLITS = req_header_flits(FLIT_W);
  localparam int unsigned MAX_SIZE = $clog2(STRB_W);
  localparam coord_t HOME = '{y: 4'd2, x: 4'd3};
  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned PICK_MARGIN = 4;

  // Performance figures of the specification
  localparam int unsigned LATENCY_BOUND = 4;
  localparam real BANDWIDTH_BOUND = 0.85;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [STRB_W-1:0] strb_t;
  typedef logic [FLIT_W-1:0] flit_t;
  typedef logic [EXT_ID_W-1:0] ext_id_t;

  typedef enum int {
    ANSWER_NONE,
    ANSWER_SLAVE,
    ANSWER_TIMEOUT,
    ANSWER_ISOLATED,
    ANSWER_CLEARED
  } answer_e;

  typedef enum int {
    ORDER_RANDOM,
    ORDER_EXTREME
  } r_order_e;

  class request_c;
    int unsigned              number;
    coord_t                   src;
    logic        [  ID_W-1:0] id;
    ni_tag_t                  tag;
    bit                       write;
    logic        [ADDR_W-1:0] addr;
    int unsigned              beats;
    logic        [       2:0] size;
    axi_burst_e               burst;
    bit                       lock;
    logic        [       3:0] cache;
    logic        [       2:0] prot;
    logic        [       3:0] qos;
    logic        [       3:0] region;
    data_t                    wdata        [$];
    strb_t                    wstrb        [$];
    // Progress seen by the testbench
    bit                       iso;
    int unsigned              take_cycle;
    int unsigned              take_ticks;
    bit                       in_table;
    bit                       issued;
    bit                       started;
    int unsigned              start_cycle;
    bit                       running;
    int unsigned              run_ticks;
    int unsigned              issue_cycle;
    int unsigned              w_last_cycle;
    data_t                    rdata        [$];
    axi_resp_e                rresp        [$];
    int unsigned              w_count;
    bit                       w_zero;
    bit                       w_done;
    strb_t                    w_strb_seen  [$];
    int unsigned              w_cycle_seen [$];
    bit                       slave_done;
    int unsigned              done_cycle;
    int unsigned              done_ticks;
    int unsigned              answer_cycle;
    axi_resp_e                answer_resp;
    axi_resp_e                bresp;
    answer_e                  answer;
    int unsigned              passed;

    function ext_id_t ext_id();
      return {src, id};
    endfunction
  endclass

  // Open slave-side transaction
  class slave_entry_c;
    request_c    request;
    int unsigned ready_cycle;
  endclass

  logic                          clk;
  logic                          rst_n;
  logic                          req_ej_tvalid;
  logic                          req_ej_tready;
  flit_t                         req_ej_tdata;
  logic                          req_ej_tlast;
  logic                          m_awvalid;
  logic                          m_awready;
  ext_id_t                       m_awid;
  logic       [      ADDR_W-1:0] m_awaddr;
  logic       [   AXI_LEN_W-1:0] m_awlen;
  logic       [  AXI_SIZE_W-1:0] m_awsize;
  logic       [ AXI_BURST_W-1:0] m_awburst;
  logic                          m_awlock;
  logic       [ AXI_CACHE_W-1:0] m_awcache;
  logic       [  AXI_PROT_W-1:0] m_awprot;
  logic       [   AXI_QOS_W-1:0] m_awqos;
  logic       [AXI_REGION_W-1:0] m_awregion;
  logic                          m_wvalid;
  logic                          m_wready;
  data_t                         m_wdata;
  strb_t                         m_wstrb;
  logic                          m_wlast;
  logic                          m_bvalid;
  logic                          m_bready;
  ext_id_t                       m_bid;
  logic       [  AXI_RESP_W-1:0] m_bresp;
  logic                          m_arvalid;
  logic                          m_arready;
  ext_id_t                       m_arid;
  logic       [      ADDR_W-1:0] m_araddr;
  logic       [   AXI_LEN_W-1:0] m_arlen;
  logic       [  AXI_SIZE_W-1:0] m_arsize;
  logic       [ AXI_BURST_W-1:0] m_arburst;
  logic                          m_arlock;
  logic       [ AXI_CACHE_W-1:0] m_arcache;
  logic       [  AXI_PROT_W-1:0] m_arprot;
  logic       [   AXI_QOS_W-1:0] m_arqos;
  logic       [AXI_REGION_W-1:0] m_arregion;
  logic                          m_rvalid;
  logic                          m_rready;
  ext_id_t                       m_rid;
  data_t                         m_rdata;
  logic       [  AXI_RESP_W-1:0] m_rresp;
  logic                          m_rlast;
  logic                          rsp_inj_tvalid;
  logic                          rsp_inj_tready;
  flit_t                         rsp_inj_tdata;
  logic                          rsp_inj_tlast;
  logic                          rsp_err_valid;
  logic                          rsp_err_ready;
  err_resp_t                     rsp_err_data;
  logic                          tick;
  logic                          paused;
  logic       [            15:0] timeout;
  logic                          isolated;
  logic                          isolate;
  iso_cause_e                    isolate_cause;
  logic                          timeout_event;
  logic                          late_drop;
  logic                          isolated_request;
  logic                          refusal;
  logic                          idle;

  bk_ni_tgt #(
    .DATA_W         (DATA_W),
    .FLIT_W         (FLIT_W),
    .ADDR_W         (ADDR_W),
    .ID_W           (ID_W),
    .TGT_SLOTS      (TGT_SLOTS),
    .TGT_READ_BLOCKS(TGT_READ_BLOCKS)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .coord_i           (HOME),
    .req_ej_tvalid_i   (req_ej_tvalid),
    .req_ej_tready_o   (req_ej_tready),
    .req_ej_tdata_i    (req_ej_tdata),
    .req_ej_tlast_i    (req_ej_tlast),
    .m_awvalid_o       (m_awvalid),
    .m_awready_i       (m_awready),
    .m_awid_o          (m_awid),
    .m_awaddr_o        (m_awaddr),
    .m_awlen_o         (m_awlen),
    .m_awsize_o        (m_awsize),
    .m_awburst_o       (m_awburst),
    .m_awlock_o        (m_awlock),
    .m_awcache_o       (m_awcache),
    .m_awprot_o        (m_awprot),
    .m_awqos_o         (m_awqos),
    .m_awregion_o      (m_awregion),
    .m_wvalid_o        (m_wvalid),
    .m_wready_i        (m_wready),
    .m_wdata_o         (m_wdata),
    .m_wstrb_o         (m_wstrb),
    .m_wlast_o         (m_wlast),
    .m_bvalid_i        (m_bvalid),
    .m_bready_o        (m_bready),
    .m_bid_i           (m_bid),
    .m_bresp_i         (m_bresp),
    .m_arvalid_o       (m_arvalid),
    .m_arready_i       (m_arready),
    .m_arid_o          (m_arid),
    .m_araddr_o        (m_araddr),
    .m_arlen_o         (m_arlen),
    .m_arsize_o        (m_arsize),
    .m_arburst_o       (m_arburst),
    .m_arlock_o        (m_arlock),
    .m_arcache_o       (m_arcache),
    .m_arprot_o        (m_arprot),
    .m_arqos_o         (m_arqos),
    .m_arregion_o      (m_arregion),
    .m_rvalid_i        (m_rvalid),
    .m_rready_o        (m_rready),
    .m_rid_i           (m_rid),
    .m_rdata_i         (m_rdata),
    .m_rresp_i         (m_rresp),
    .m_rlast_i         (m_rlast),
    .rsp_inj_tvalid_o  (rsp_inj_tvalid),
    .rsp_inj_tready_i  (rsp_inj_tready),
    .rsp_inj_tdata_o   (rsp_inj_tdata),
    .rsp_inj_tlast_o   (rsp_inj_tlast),
    .rsp_err_valid_i   (rsp_err_valid),
    .rsp_err_ready_o   (rsp_err_ready),
    .rsp_err_data_i    (rsp_err_data),
    .tick_i            (tick),
    .paused_i          (paused),
    .timeout_i         (timeout),
    .isolated_i        (isolated),
    .isolate_o         (isolate),
    .isolate_cause_o   (isolate_cause),
    .timeout_o         (timeout_event),
    .late_drop_o       (late_drop),
    .isolated_request_o(isolated_request),
    .refusal_o         (refusal),
    .idle_o            (idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Knobs of the running test

  int unsigned  cycle;
  int unsigned  errors;
  string        test_name;
  int unsigned  ej_gap_percent;
  int unsigned  ar_ready_percent;
  int unsigned  aw_ready_percent;
  int unsigned  w_ready_percent;
  int unsigned  rsp_ready_percent;
  int unsigned  r_gap_percent;
  int unsigned  r_delay_min;
  int unsigned  r_delay_max;
  int unsigned  b_delay_min;
  int unsigned  b_delay_max;
  int unsigned  ej_last_delay;
  r_order_e     r_order;
  int unsigned  extreme_ids;
  bit           mute_reads;
  int unsigned  mute_from_beat;
  bit           mute_writes;
  bit           ar_stuck;
  bit           aw_stuck;
  int           w_stall_after;
  bit           w_zero_allowed;
  bit           timeouts_on;
  bit           slave_errors;
  int unsigned  prescale;
  int unsigned  err_percent;
  bit           rsp_gated;
  int unsigned  rsp_credits;

  // Results of the running test
  int unsigned  unpaused_ticks;
  int unsigned  taken;
  int unsigned  answered;
  int unsigned  count_slave;
  int unsigned  count_timeout;
  int unsigned  count_isolated;
  int unsigned  count_cleared;
  int unsigned  events_timeout;
  int unsigned  events_late;
  int unsigned  events_isolated;
  int unsigned  events_refusal;
  int unsigned  echoes_sent;
  int unsigned  isolate_pulses;
  iso_cause_e   first_cause;
  int unsigned  w_beats_total;
  int unsigned  r_flits_total;
  int unsigned  checked_transfers;
  int unsigned  checked_packets;
  int unsigned  last_head_take_cycle;
  int unsigned  last_ar_valid_cycle;
  int unsigned  last_aw_valid_cycle;
  int unsigned  last_answer_cycle;
  int unsigned  last_rsp_head_cycle;
  int unsigned  last_timeout_cycle;
  int unsigned  most_passed;
  int unsigned  head_wait_cycles;
  int unsigned  longest_queue_ticks;
  int unsigned  isolation_cycle;
  int unsigned  first_timeout_cycle;

  // Queues of the reference
  request_c     send_q               [$];
  request_c     read_issue_q         [$];
  request_c     write_issue_q        [$];
  request_c     w_expect_q           [$];
  request_c     live                 [int];
  slave_entry_c rd_open              [$];
  slave_entry_c wr_open              [$];
  slave_entry_c b_open               [$];
  int unsigned  next_number;
  int unsigned  next_addr;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $error("FAIL %s cycle %0d: %s", test_name, cycle, message);
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int i = 0; i < DATA_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  function automatic strb_t random_strb();
    strb_t value;
    for (int i = 0; i < STRB_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  function automatic int key_of(coord_t src, ni_tag_t tag);
    return int'({src, tag});
  endfunction

  // ---------------------------------------------------------------------------
  // When each target timer runs

  // The slave has taken the request. A timer that isolation already runs keeps its count.
  function automatic void mark_started(request_c r);
    r.started     = 1'b1;
    r.start_cycle = cycle;
    if (!r.running) begin
      r.running   = 1'b1;
      r.run_ticks = unpaused_ticks;
    end
    if (r.in_table && unpaused_ticks - r.take_ticks > longest_queue_ticks) begin
      longest_queue_ticks = unpaused_ticks - r.take_ticks;
    end
  endfunction

  // Isolation runs the timer of every slot
  function automatic void isolation_begins();
    isolation_cycle = cycle;
    foreach (live[key]) begin
      request_c r;
      r = live[key];
      if (r.in_table && !r.running) begin
        r.running   = 1'b1;
        r.run_ticks = unpaused_ticks;
      end
    end
  endfunction

  // A slot that the slave has still not taken stops and restarts from zero
  function automatic void isolation_ends();
    foreach (live[key]) begin
      request_c r;
      r = live[key];
      if (r.running && !r.started) begin
        r.running = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Request packets

  function automatic request_c make_request(bit write, coord_t src, int unsigned id);
    request_c    r;
    int unsigned pick;
    int unsigned offset;
    r       = new();
    r.write = write;
    r.src   = src;
    r.id    = ID_W'(id);
    pick    = $urandom_range(99, 0);
    r.size  = 3'($urandom_range(MAX_SIZE, 0));
    r.lock  = $urandom_range(99, 0) < 10;
    if (r.lock) begin
      r.burst = BURST_INCR;
      r.beats = 1 << $urandom_range(4, 0);
      while (r.beats * (1 << r.size) > 128) r.beats = r.beats / 2;
      if (r.beats == 0) r.beats = 1;
    end else if (pick < 60) begin
      r.burst = BURST_INCR;
      r.beats = $urandom_range(16, 1);
    end else if (pick < 80) begin
      r.burst = BURST_FIXED;
      r.beats = $urandom_range(16, 1);
    end else begin
      r.burst = BURST_WRAP;
      r.beats = 2 << $urandom_range(3, 0);
    end
    offset = $urandom_range(4095, 0);
    if (r.burst == BURST_WRAP || r.lock) offset = offset & ~((1 << r.size) - 1);
    if (r.burst == BURST_INCR && !r.lock) begin
      offset = offset & ~((1 << r.size) - 1);
      if (offset + r.beats * (1 << r.size) > 4096) offset = 4096 - r.beats * (1 << r.size);
      offset = offset + $urandom_range((1 << r.size) - 1, 0);
      if (offset >= 4096) offset = 4095;
    end
    r.addr = ADDR_W'({next_addr, 12'(offset)});
    next_addr++;
    r.cache  = 4'($urandom);
    r.prot   = 3'($urandom);
    r.qos    = 4'($urandom);
    r.region = 4'($urandom);
    do begin
      r.tag.kind  = write ? KIND_WRITE : KIND_READ;
      r.tag.slot  = SLOT_W'($urandom);
      r.tag.chunk = CHUNK_W'($urandom);
      r.tag.gen   = 1'($urandom);
    end while (live.exists(
        key_of(src, r.tag)
    ));
    if (write) begin
      for (int b = 0; b < r.beats; b++) begin
        r.wdata.push_back(random_data());
        r.wstrb.push_back(random_strb());
      end
    end
    r.number                 = next_number++;
    r.answer                 = ANSWER_NONE;
    live[key_of(src, r.tag)] = r;
    return r;
  endfunction

  function automatic void pack(request_c r, ref flit_t flits[$]);
    logic      [HEAD_FLITS*FLIT_W-1:0] header;
    head_t                             head;
    req_attr_t                         attr;
    head = tag_head(HOME, r.src, r.tag, LEN_W'(HEAD_FLITS + (r.write ? r.beats : 0)));
    attr = '0;
    attr.addr = MAX_ADDR_W'(r.addr);
    attr.id = MAX_ID_W'(r.id);
    attr.beats = BEAT_W'(r.beats - 1);
    attr.size = r.size;
    attr.burst = r.burst;
    attr.lock = r.lock;
    attr.cache = r.cache;
    attr.prot = r.prot;
    attr.qos = r.qos;
    attr.region = r.region;
    header = '0;
    header[HEAD_W-1:0] = head;
    header[HEAD_W+:$bits(req_attr_t)] = attr;
    flits.delete();
    for (int i = 0; i < HEAD_FLITS; i++) flits.push_back(header[i*FLIT_W+:FLIT_W]);
    if (r.write) begin
      for (int b = 0; b < r.beats; b++) flits.push_back(FLIT_W'({r.wstrb[b], r.wdata[b]}));
    end
  endfunction

  // Queue a request to the target
  task automatic send(request_c r);
    send_q.push_back(r);
  endtask

  // ---------------------------------------------------------------------------
  // Request mesh ejection

  request_c    ej_request;
  flit_t       ej_flits      [$];
  int unsigned ej_index;
  int unsigned ej_hold_until;
  bit          in_packet;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_ej_tvalid <= 1'b0;
      req_ej_tdata  <= '0;
      req_ej_tlast  <= 1'b0;
      ej_request    = null;
      in_packet     = 1'b0;
      ej_hold_until = 0;
    end else begin
      if (req_ej_tvalid && !req_ej_tready && ej_index == 0) head_wait_cycles++;
      if (req_ej_tvalid && req_ej_tready) begin
        if (ej_index == 0) begin
          ej_request.iso        = isolated;
          ej_request.take_cycle = cycle;
          ej_request.take_ticks = unpaused_ticks;
          last_head_take_cycle  = cycle;
          taken++;
          if (!ej_request.iso) begin
            ej_request.in_table = 1'b1;
            if (ej_request.write) begin
              write_issue_q.push_back(ej_request);
              w_expect_q.push_back(ej_request);
            end else begin
              read_issue_q.push_back(ej_request);
            end
          end
        end
        in_packet = !req_ej_tlast;
        if (req_ej_tlast != (ej_index == ej_flits.size() - 1))
          fail("tlast misplaced by the driver");
        ej_index++;

        // Hold the last W beat of a write back when the test asks for it
        if (ej_last_delay > 0 && ej_request.write && ej_index >= HEAD_FLITS
            && ej_index == ej_flits.size() - 1) begin
          ej_hold_until = cycle + ej_last_delay;
        end
        if (ej_index == ej_flits.size()) ej_request = null;
      end

      if (ej_request == null && send_q.size() > 0) begin
        ej_request = send_q.pop_front();
        pack(ej_request, ej_flits);
        ej_index = 0;
      end

      // Hold a beat until taken; insert gaps only before raising valid
      if (ej_request != null) begin
        if (req_ej_tvalid && !req_ej_tready) begin
          req_ej_tvalid <= 1'b1;
        end else if (cycle < ej_hold_until) begin
          req_ej_tvalid <= 1'b0;
        end else begin
          req_ej_tvalid <= $urandom_range(99, 0) >= ej_gap_percent;
        end
        req_ej_tdata <= ej_flits[ej_index];
        req_ej_tlast <= ej_index == ej_flits.size() - 1;
      end else begin
        req_ej_tvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slave: AR and AW

  function automatic void check_attr(
      string channel, request_c r, ext_id_t id, logic [ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
      logic [2:0] size, logic [1:0] burst, logic lock, logic [3:0] cache, logic [2:0] prot,
      logic [3:0] qos, logic [3:0] region);
    checked_transfers++;
    if (id !== r.ext_id() || addr !== r.addr || len !== AXI_LEN_W'(r.beats - 1)
        || size !== r.size || burst !== r.burst || lock !== r.lock || cache !== r.cache
        || prot !== r.prot || qos !== r.qos || region !== r.region) begin
      fail($sformatf(
           "%s of request %0d: id %h addr %h len %0d size %0d burst %0d lock %0d, expected %h %h %0d %0d %0d %0d",
           channel,
           r.number,
           id,
           addr,
           len,
           size,
           burst,
           lock,
           r.ext_id(),
           r.addr,
           r.beats - 1,
           r.size,
           r.burst,
           r.lock
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_arready <= 1'b0;
      m_awready <= 1'b0;
    end else begin
      if (m_arvalid && m_arready) begin
        if (read_issue_q.size() == 0) begin
          fail("AR without a read request waiting");
        end else begin
          slave_entry_c e;
          request_c     r;
          r = read_issue_q.pop_front();
          check_attr("AR", r, m_arid, m_araddr, m_arlen, m_arsize, m_arburst, m_arlock, m_arcache,
                     m_arprot, m_arqos, m_arregion);
          r.issued      = 1'b1;
          r.issue_cycle = cycle;
          mark_started(r);
          e             = new();
          e.request     = r;
          e.ready_cycle = cycle + $urandom_range(r_delay_max, r_delay_min);
          rd_open.push_back(e);
        end
      end
      if (m_awvalid && m_awready) begin
        if (write_issue_q.size() == 0) begin
          fail("AW without a write request waiting");
        end else begin
          slave_entry_c e;
          request_c     r;
          r = write_issue_q.pop_front();
          check_attr("AW", r, m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awlock, m_awcache,
                     m_awprot, m_awqos, m_awregion);
          r.issued      = 1'b1;
          r.issue_cycle = cycle;
          if (r.w_done) mark_started(r);
          e         = new();
          e.request = r;
          wr_open.push_back(e);
        end
      end
      m_arready <= !ar_stuck && $urandom_range(99, 0) < ar_ready_percent;
      m_awready <= !aw_stuck && $urandom_range(99, 0) < aw_ready_percent;
    end
  end

  // Track AR and AW valid for the latency figure
  logic ar_valid_before;
  logic aw_valid_before;

  always @(posedge clk) begin
    if (m_arvalid && !ar_valid_before) last_ar_valid_cycle = cycle;
    if (m_awvalid && !aw_valid_before) last_aw_valid_cycle = cycle;
    ar_valid_before = m_arvalid;
    aw_valid_before = m_awvalid;
  end

  // ---------------------------------------------------------------------------
  // Slave: W and B

  int unsigned w_seen;
  bit          w_stalled;

  // Queue the B of a write whose AW and W are both complete, in AW order
  function automatic void b_schedule();
    while (wr_open.size() > 0 && wr_open[0].request.w_done) begin
      slave_entry_c e;
      e             = wr_open.pop_front();
      e.ready_cycle = cycle + $urandom_range(b_delay_max, b_delay_min);
      b_open.push_back(e);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_wready <= 1'b0;
      w_seen    = 0;
      w_stalled = 1'b0;
    end else begin
      if (m_wvalid && m_wready) begin
        w_beats_total++;
        w_seen++;
        if (w_expect_q.size() == 0) begin
          fail("W beat without a write request");
        end else begin
          request_c    r;
          int unsigned b;
          r = w_expect_q[0];
          b = r.w_count;
          checked_transfers++;
          if (m_wstrb == '0 && m_wdata == '0 && w_zero_allowed) begin
            r.w_zero = 1'b1;
          end else if (r.w_zero) begin
            fail($sformatf(
                 "W beat %0d of request %0d with strobes after a beat without", b, r.number));
          end else if (m_wdata !== r.wdata[b] || m_wstrb !== r.wstrb[b]) begin
            fail($sformatf("W beat %0d of request %0d: data or strobes differ", b, r.number));
          end
          r.w_strb_seen.push_back(m_wstrb);
          r.w_cycle_seen.push_back(cycle);
          if (m_wlast !== (b == r.beats - 1)) begin
            fail($sformatf(
                 "WLAST %0d on beat %0d of %0d, request %0d", m_wlast, b, r.beats, r.number));
          end
          r.w_count++;
          if (r.w_count == r.beats) begin
            r.w_done       = 1'b1;
            r.w_last_cycle = cycle;
            if (r.issued) mark_started(r);
            void'(w_expect_q.pop_front());
          end
        end
      end
      b_schedule();
      if (w_stall_after >= 0 && w_seen >= w_stall_after) w_stalled = 1'b1;
      m_wready <= !w_stalled && $urandom_range(99, 0) < w_ready_percent;
    end
  end

  // Answer B per ID in AW order
  always @(posedge clk) begin
    if (!rst_n) begin
      m_bvalid <= 1'b0;
      m_bid    <= '0;
      m_bresp  <= '0;
    end else begin
      if (m_bvalid && m_bready) begin
        request_c r;
        r = b_open[0].request;
        for (int i = 0; i < b_open.size(); i++) begin
          if (b_open[i].request.ext_id() == m_bid) begin
            r = b_open[i].request;
            b_open.delete(i);
            break;
          end
        end
        r.slave_done = 1'b1;
        r.done_cycle = cycle;
        r.done_ticks = unpaused_ticks;
        r.bresp      = axi_resp_e'(m_bresp);
      end
      if (!m_bvalid || m_bready) begin
        int choice[       $];
        bit seen  [ext_id_t];
        choice.delete();
        seen.delete();
        m_bvalid <= 1'b0;
        for (int i = 0; i < b_open.size(); i++) begin
          ext_id_t id;
          id = b_open[i].request.ext_id();
          if (seen.exists(id)) continue;
          seen[id] = 1'b1;
          if (!mute_writes && b_open[i].ready_cycle <= cycle) choice.push_back(i);
        end
        if (choice.size() > 0) begin
          request_c r;
          r = b_open[choice[$urandom_range(choice.size()-1, 0)]].request;
          m_bvalid <= 1'b1;
          m_bid    <= r.ext_id();
          if (r.lock && $urandom_range(1, 0)) m_bresp <= RESP_EXOKAY;
          else if (slave_errors && $urandom_range(9, 0) == 0) m_bresp <= RESP_SLVERR;
          else m_bresp <= RESP_OKAY;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slave: R, interleaved across IDs

  ext_id_t     plan_q        [$];
  int unsigned r_idle_cycles;
  int unsigned rd_count_last;

  // Head entry of each ID that may send now
  function automatic void r_candidates(ref int choice[$]);
    bit seen[ext_id_t];
    choice.delete();
    for (int i = 0; i < rd_open.size(); i++) begin
      ext_id_t id;
      id = rd_open[i].request.ext_id();
      if (seen.exists(id)) continue;
      seen[id] = 1'b1;
      if ((!mute_reads || rd_open[i].request.rdata.size() < mute_from_beat)
          && rd_open[i].ready_cycle <= cycle) begin
        choice.push_back(i);
      end
    end
  endfunction

  function automatic int head_of(ext_id_t id);
    for (int i = 0; i < rd_open.size(); i++) begin
      if (rd_open[i].request.ext_id() == id) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rvalid <= 1'b0;
      m_rid    <= '0;
      m_rdata  <= '0;
      m_rresp  <= '0;
      m_rlast  <= 1'b0;
      plan_q.delete();
      r_idle_cycles = 0;
    end else begin
      if (m_rvalid && m_rready) begin
        int       i;
        request_c r;
        i = head_of(m_rid);
        r = rd_open[i].request;
        r.rdata.push_back(m_rdata);
        r.rresp.push_back(axi_resp_e'(m_rresp));
        if (m_rlast) begin
          r.slave_done = 1'b1;
          r.done_cycle = cycle;
          rd_open.delete(i);
        end
      end
      if (!m_rvalid || m_rready) begin
        int choice[$];
        int pick;
        m_rvalid <= 1'b0;
        r_candidates(choice);
        pick = -1;
        if (r_order == ORDER_RANDOM) begin
          if (choice.size() > 0 && $urandom_range(99, 0) >= r_gap_percent) begin
            pick = choice[$urandom_range(choice.size()-1, 0)];
          end
        end else begin
          // Plan one beat of every open ID, then the rest of each, both in random order
          if (rd_open.size() != rd_count_last) r_idle_cycles = 0;
          else r_idle_cycles++;
          rd_count_last = rd_open.size();
          if (plan_q.size() == 0 && choice.size() > 0
              && (choice.size() >= extreme_ids || r_idle_cycles > 24)) begin
            choice.shuffle();
            foreach (choice[c]) plan_q.push_back(rd_open[choice[c]].request.ext_id());
            choice.shuffle();
            foreach (choice[c]) begin
              request_c r;
              r = rd_open[choice[c]].request;
              for (int b = 1; b < r.beats; b++) plan_q.push_back(r.ext_id());
            end
          end
          if (plan_q.size() > 0) pick = head_of(plan_q.pop_front());
        end
        if (pick >= 0) begin
          request_c    r;
          int unsigned b;
          r = rd_open[pick].request;
          b = r.rdata.size();
          m_rvalid <= 1'b1;
          m_rid    <= r.ext_id();
          m_rdata  <= random_data();
          if (r.lock && $urandom_range(1, 0)) m_rresp <= RESP_EXOKAY;
          else if (slave_errors && $urandom_range(9, 0) == 0) m_rresp <= RESP_SLVERR;
          else m_rresp <= RESP_OKAY;
          m_rlast <= b == r.beats - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response mesh injection

  flit_t       rsp_flits       [$];
  int unsigned rsp_offer_cycle;
  bit          rsp_offered;
  int unsigned rsp_pop_cycles  [$];
  int unsigned rsp_pick_floor;
  bit          rsp_floor_known;

  // Count the turns lost by every answer of the winner's class that waited at
  // its pick. Slots take turns by round robin, so a waiting answer loses at
  // most TGT_SLOTS - 1 turns to packets of other slots.
  function automatic void count_passes(request_c winner);
    if (winner.iso || timeouts_on || !rsp_floor_known) return;
    foreach (live[key]) begin
      request_c r;
      r = live[key];
      if (r.iso || r.write != winner.write || !r.slave_done) continue;
      if (r.done_cycle + PICK_MARGIN > rsp_pick_floor) continue;
      r.passed++;
      if (r.passed > most_passed) most_passed = r.passed;
      if (r.passed == TGT_SLOTS) begin
        fail($sformatf(
             "%0s %0d lost %0d turns to other slots after the slave answered",
             r.write ? "write" : "read",
             r.number,
             r.passed
             ));
      end
    end
  endfunction

  function automatic void check_packet();
    head_t       head;
    ni_tag_t     tag;
    request_c    r;
    int          key;
    int unsigned prefix;
    int unsigned tail_errors;
    checked_packets++;
    head = head_t'(rsp_flits[0][HEAD_W-1:0]);
    tag  = head_tag(head);
    key  = key_of(head.dst, tag);
    if (head.src !== HOME) fail($sformatf("response src %h", head.src));
    if (int'(head.len) != rsp_flits.size()) begin
      fail($sformatf("response len %0d, %0d flits", head.len, rsp_flits.size()));
    end
    if (!live.exists(key)) begin
      fail($sformatf("response for no request: dst %h tag %h", head.dst, tag));
      return;
    end
    r = live[key];
    live.delete(key);
    answered++;
    count_passes(r);
    r.answer_cycle    = rsp_offer_cycle;
    last_answer_cycle = cycle;
    if (r.write) begin
      axi_resp_e bresp;
      bresp = axi_resp_e'(rsp_flits[0][HEAD_W+:AXI_RESP_W]);
      if (rsp_flits.size() != 1) fail("B packet longer than one flit");
      if (rsp_flits[0][FLIT_W-1:HEAD_W+AXI_RESP_W] != '0) fail("B packet with unused bits set");
      r.answer_resp = bresp;
      if (r.iso) begin
        r.answer = ANSWER_ISOLATED;
        if (bresp != RESP_SLVERR)
          fail($sformatf("isolated write %0d answered %0d", r.number, bresp));
      end else if (r.w_zero) begin
        // A beat without strobes reached the slave: SLVERR, by its B or its timeout
        if (bresp != RESP_SLVERR) begin
          fail($sformatf(
               "write %0d with a cleared W beat answered %0s, slave %0s, expected SLVERR",
               r.number,
               bresp.name(),
               r.bresp.name()
               ));
        end else if (r.slave_done && r.done_cycle < rsp_offer_cycle
                     && r.done_ticks - r.run_ticks < timeout) begin
          r.answer = ANSWER_CLEARED;
        end else if (timeouts_on) begin
          r.answer = ANSWER_TIMEOUT;
        end else begin
          fail($sformatf("write %0d with a cleared W beat answered before its B", r.number));
        end
      end else if (r.slave_done && r.done_cycle < rsp_offer_cycle && bresp == r.bresp
                   && !(timeouts_on && bresp == RESP_SLVERR)) begin
        r.answer = ANSWER_SLAVE;
      end else if (timeouts_on && bresp == RESP_SLVERR) begin
        r.answer = ANSWER_TIMEOUT;
      end else begin
        fail($sformatf(
             "write %0d answered %0d, slave %0s %0d",
             r.number,
             bresp,
             r.slave_done ? "gave" : "not yet",
             r.bresp
             ));
      end
    end else begin
      if (rsp_flits.size() != r.beats + 1) begin
        fail($sformatf("read %0d answered with %0d flits", r.number, rsp_flits.size()));
        return;
      end
      if (rsp_flits[0][FLIT_W-1:HEAD_W] != '0) fail("read header with unused bits set");
      prefix = 0;
      while (prefix < r.beats && prefix < r.rdata.size()
             && rsp_flits[prefix+1] == FLIT_W'({r.rresp[prefix], r.rdata[prefix]})) begin
        prefix++;
      end
      tail_errors = 0;
      for (int b = prefix; b < r.beats; b++) begin
        if (rsp_flits[b+1] != FLIT_W'({RESP_SLVERR, DATA_W'(0)})) tail_errors++;
      end
      if (tail_errors != 0) begin
        fail($sformatf(
             "read %0d: %0d beats after beat %0d neither the slave's nor SLVERR",
             r.number,
             tail_errors,
             prefix
             ));
      end else if (r.iso) begin
        r.answer = ANSWER_ISOLATED;
        if (prefix != 0) fail($sformatf("isolated read %0d carries slave data", r.number));
      end else if (prefix == r.beats) begin
        r.answer = ANSWER_SLAVE;
        if (!(r.slave_done && r.done_cycle < rsp_offer_cycle)) begin
          fail($sformatf("read %0d offered before its last beat", r.number));
        end
      end else if (timeouts_on) begin
        r.answer = ANSWER_TIMEOUT;
      end else begin
        fail($sformatf("read %0d: beat %0d differs from the slave's", r.number, prefix));
      end
    end
    unique case (r.answer)
      ANSWER_SLAVE:    count_slave++;
      ANSWER_TIMEOUT: begin
        count_timeout++;
        if (!r.running) begin
          fail($sformatf(
               "request %0d timed out outside isolation before the slave took it", r.number));
        end else if (unpaused_ticks - r.run_ticks < timeout) begin
          fail($sformatf(
               "request %0d timed out %0d ticks after its timer started, timeout %0d",
               r.number,
               unpaused_ticks - r.run_ticks,
               timeout
               ));
        end
      end
      ANSWER_ISOLATED: count_isolated++;
      ANSWER_CLEARED:  count_cleared++;
      default:         ;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_inj_tready <= 1'b0;
      rsp_flits.delete();
      rsp_pop_cycles.delete();
      rsp_offered     = 1'b0;
      rsp_floor_known = 1'b0;
    end else begin
      if (rsp_inj_tvalid && rsp_flits.size() == 0 && !rsp_offered) begin
        rsp_offered         = 1'b1;
        rsp_offer_cycle     = cycle;
        last_rsp_head_cycle = cycle;
      end
      if (rsp_inj_tvalid && rsp_inj_tready) begin
        // Bound the pick from below. The output FIFO and the RAM stage hold two
        // flits, so a packet is picked no earlier than the pop of the third flit
        // ahead of its header.
        if (rsp_flits.size() == 0) begin
          rsp_floor_known = rsp_pop_cycles.size() == 3;
          if (rsp_floor_known) rsp_pick_floor = rsp_pop_cycles[0];
        end
        rsp_pop_cycles.push_back(cycle);
        if (rsp_pop_cycles.size() > 3) void'(rsp_pop_cycles.pop_front());

        rsp_flits.push_back(rsp_inj_tdata);
        if (rsp_flits.size() > 1) r_flits_total++;
        if (rsp_inj_tlast) begin
          check_packet();
          rsp_flits.delete();
          rsp_offered = 1'b0;
          if (rsp_credits > 0) rsp_credits--;
        end
      end

      // Grant whole packets by credit, or ready at random
      if (rsp_gated) rsp_inj_tready <= rsp_credits > 0;
      else rsp_inj_tready <= $urandom_range(99, 0) < rsp_ready_percent;
    end
  end

  // ---------------------------------------------------------------------------
  // Ticks, isolation state, echoes and events

  int unsigned tick_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick <= 1'b0;
      tick_count = 0;
      isolated <= 1'b0;
    end else begin
      tick_count = tick_count >= prescale ? 0 : tick_count + 1;
      tick <= tick_count == 0;
      if (isolate) begin
        if (isolate_pulses == 0) first_cause = isolate_cause;
        if (!isolated) isolation_begins();
        isolate_pulses++;
        isolated <= 1'b1;
      end
      if (timeout_event) begin
        if (events_timeout == 0) first_timeout_cycle = cycle;
        events_timeout++;
        last_timeout_cycle = cycle;
      end
      if (late_drop) events_late++;
      if (isolated_request) events_isolated++;
      if (refusal) events_refusal++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_err_valid <= 1'b0;
      rsp_err_data  <= '0;
    end else begin
      if (rsp_err_valid && rsp_err_ready) echoes_sent++;
      if (!rsp_err_valid || rsp_err_ready) begin
        rsp_err_valid <= $urandom_range(999, 0) < err_percent;
        rsp_err_data  <= '{code: ERR_DST_DISABLED, head: head_t'($urandom)};
      end
    end
  end

  // Count cycles and ticks between edges, so every process at an edge sees one value
  always @(negedge clk) begin
    cycle++;
    if (rst_n && tick && !paused) unpaused_ticks++;
    if (cycle == CYCLE_LIMIT) begin
      fail("cycle limit reached");
      $finish;
    end
  end

  // Idle exactly when every request taken has been answered and none is part way in.
  // Checked after the edge, when the testbench has counted the edge's handshakes.
  always @(negedge clk) begin
    if (rst_n && idle !== (taken == answered && !in_packet)) begin
      fail($sformatf(
           "idle %0d with %0d taken, %0d answered, in packet %0d", idle, taken, answered, in_packet
           ));
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps

  task automatic defaults();
    ej_gap_percent    = 0;
    ar_ready_percent  = 100;
    aw_ready_percent  = 100;
    w_ready_percent   = 100;
    rsp_ready_percent = 100;
    r_gap_percent     = 0;
    r_delay_min       = 0;
    r_delay_max       = 0;
    b_delay_min       = 0;
    b_delay_max       = 0;
    ej_last_delay     = 0;
    r_order           = ORDER_RANDOM;
    extreme_ids       = 4;
    mute_reads        = 1'b0;
    mute_from_beat    = 0;
    mute_writes       = 1'b0;
    ar_stuck          = 1'b0;
    aw_stuck          = 1'b0;
    w_stall_after     = -1;
    w_zero_allowed    = 1'b0;
    timeouts_on       = 1'b0;
    slave_errors      = 1'b1;
    prescale          = 0;
    err_percent       = 0;
    paused            = 1'b0;
    timeout           = '0;
    rsp_gated         = 1'b0;
    rsp_credits       = 0;
  endtask

  task automatic start(string name);
    test_name           = name;
    taken               = 0;
    answered            = 0;
    count_slave         = 0;
    count_timeout       = 0;
    count_isolated      = 0;
    count_cleared       = 0;
    events_timeout      = 0;
    events_late         = 0;
    events_isolated     = 0;
    events_refusal      = 0;
    echoes_sent         = 0;
    isolate_pulses      = 0;
    first_cause         = ISO_NONE;
    most_passed         = 0;
    head_wait_cycles    = 0;
    longest_queue_ticks = 0;
    @(negedge clk);
    w_seen    = 0;
    w_stalled = 1'b0;
    if (isolated) fail("isolated at the start of the test");
    $display("tb_ni_tgt: %s", name);
  endtask

  task automatic end_isolation();
    @(posedge clk);
    isolated <= 1'b0;
    isolation_ends();
  endtask

  // Wait until every request has been sent and answered and the slave is quiet
  task automatic drain(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((send_q.size() != 0 || ej_request != null || answered != taken || rd_open.size() != 0
            || wr_open.size() != 0 || b_open.size() != 0 || m_rvalid || m_bvalid
            || w_expect_q.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    if (waited >= limit) begin
      fail($sformatf(
           "not drained after %0d cycles: %0d to send, %0d taken, %0d answered, %0d reads and %0d writes open",
           limit,
           send_q.size(),
           taken,
           answered,
           rd_open.size(),
           wr_open.size() + b_open.size()
           ));
    end
  endtask

  // Wait until every request has been sent and answered, whatever the slave does
  task automatic settle(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((send_q.size() != 0 || ej_request != null || answered != taken) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    if (waited >= limit) begin
      fail($sformatf(
           "not settled after %0d cycles: %0d to send, %0d taken, %0d answered",
           limit,
           send_q.size(),
           taken,
           answered
           ));
    end
  endtask

  // Wait until the slave has answered every request that took a slot
  task automatic wait_slave(ref request_c requests[$], input int unsigned limit);
    int unsigned waited;
    int unsigned open;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      open = 0;
      foreach (requests[i]) if (requests[i].in_table && !requests[i].slave_done) open++;
    end while (open != 0 && waited < limit);
    if (open != 0) fail($sformatf("%0d requests never answered by the slave", open));
  endtask

  task automatic report();
    err_percent = 0;
    repeat (4) @(posedge clk);
    $display(
        "tb_ni_tgt: %s: %0d answered (%0d slave, %0d timeout, %0d isolated, %0d cleared), %0d late, %0d isolation",
        test_name, answered, count_slave, count_timeout, count_isolated, count_cleared,
        events_late, isolate_pulses);
    if (events_timeout != count_timeout) begin
      fail($sformatf("%0d timeout events for %0d timeout answers", events_timeout, count_timeout));
    end
    if (events_isolated != count_isolated) begin
      fail($sformatf(
           "%0d isolated-request events for %0d isolated answers", events_isolated, count_isolated
           ));
    end
    if (events_refusal != echoes_sent) begin
      fail($sformatf("%0d refusal events for %0d echoes", events_refusal, echoes_sent));
    end
  endtask

  function automatic coord_t tile(int unsigned x, int unsigned y);
    return '{y: COORD_W'(y), x: COORD_W'(x)};
  endfunction

  // Random traffic from several tiles, which reuse the same initiator IDs
  task automatic random_traffic(int unsigned count, int unsigned write_percent, int unsigned ids,
                                int unsigned tiles);
    for (int n = 0; n < count; n++) begin
      coord_t src;
      src = tile($urandom_range(tiles - 1, 0), $urandom_range(1, 0));
      send(make_request($urandom_range(99, 0) < write_percent, src, $urandom_range(ids - 1, 0)));
      while (send_q.size() > 4) @(posedge clk);
    end
  endtask

  task automatic test_zero_load();
    request_c    r;
    int unsigned begin_cycle;
    defaults();
    start("zero load latency");
    slave_errors = 1'b0;
    for (int n = 0; n < 4; n++) begin
      r = make_request(n % 2 == 1, tile(1, 0), 1);
      send(r);
      begin_cycle = cycle;
      while (!r.issued && cycle - begin_cycle < 1000) @(posedge clk);
      if (r.write) begin
        if (last_aw_valid_cycle - r.take_cycle > LATENCY_BOUND) begin
          fail($sformatf("AW valid %0d cycles after the head", last_aw_valid_cycle - r.take_cycle));
        end
        $display("tb_ni_tgt: head to AW valid %0d cycles", last_aw_valid_cycle - r.take_cycle);
      end else begin
        if (last_ar_valid_cycle - r.take_cycle > LATENCY_BOUND) begin
          fail($sformatf("AR valid %0d cycles after the head", last_ar_valid_cycle - r.take_cycle));
        end
        $display("tb_ni_tgt: head to AR valid %0d cycles", last_ar_valid_cycle - r.take_cycle);
      end
      while (r.answer == ANSWER_NONE && cycle - begin_cycle < 1000) @(posedge clk);
      if (last_rsp_head_cycle - r.done_cycle > LATENCY_BOUND) begin
        fail($sformatf(
             "response head %0d cycles after the slave's answer", last_rsp_head_cycle - r.done_cycle
             ));
      end
      $display("tb_ni_tgt: %0s answer to response head %0d cycles", r.write ? "B" : "last R",
               last_rsp_head_cycle - r.done_cycle);
      repeat (4) @(posedge clk);
    end
    drain(1000);
    report();
  endtask

  task automatic test_random(int unsigned count);
    defaults();
    start("random traffic");
    ej_gap_percent    = 20;
    ar_ready_percent  = 60;
    aw_ready_percent  = 60;
    w_ready_percent   = 70;
    rsp_ready_percent = 70;
    r_gap_percent     = 30;
    r_delay_max       = 30;
    b_delay_max       = 30;
    err_percent       = 20;
    random_traffic(count, 50, 4, 3);
    drain(50000);
    report();
    if (count_slave != count)
      fail($sformatf("%0d of %0d answered by the slave", count_slave, count));
  endtask

  task automatic test_extreme(int unsigned count);
    defaults();
    start("extreme R interleaving");
    r_order     = ORDER_EXTREME;
    extreme_ids = TGT_READ_BLOCKS;
    for (int n = 0; n < count; n++) begin
      send(make_request(1'b0, tile(n % 3, 0), n % 8));
      while (send_q.size() > 8) @(posedge clk);
    end
    drain(50000);
    report();
    if (count_slave != count)
      fail($sformatf("%0d of %0d answered by the slave", count_slave, count));
  endtask

  // One initiator, 16-beat INCR, 4 IDs
  task automatic test_bandwidth(bit write);
    int unsigned first;
    int unsigned beats_before;
    int unsigned beats;
    real         rate;
    defaults();
    start(write ? "write bandwidth" : "read bandwidth");
    slave_errors = 1'b0;
    fork
      begin
        for (int n = 0; n < 64; n++) begin
          request_c r;
          r       = make_request(write, tile(5, 1), n % 4);
          r.lock  = 1'b0;
          r.burst = BURST_INCR;
          r.beats = 16;
          r.size  = 3'(MAX_SIZE);
          r.addr  = ADDR_W'({next_addr++, 12'h000});
          r.wdata.delete();
          r.wstrb.delete();
          if (write) begin
            for (int b = 0; b < 16; b++) begin
              r.wdata.push_back(random_data());
              r.wstrb.push_back(random_strb());
            end
          end
          send(r);
          while (send_q.size() > 2) @(posedge clk);
        end
      end
      begin
        repeat (200) @(posedge clk);
        first        = cycle;
        beats_before = write ? w_beats_total : r_flits_total;
        repeat (600) @(posedge clk);
        beats = (write ? w_beats_total : r_flits_total) - beats_before;
        rate  = real'(beats) / real'(cycle - first);
      end
    join
    drain(20000);
    report();
    $display("tb_ni_tgt: %0s %0.3f beats per cycle", write ? "write" : "read", rate);
    if (rate < BANDWIDTH_BOUND)
      fail($sformatf("%0.3f beats per cycle, below %0.2f", rate, BANDWIDTH_BOUND));
  endtask


  // Reset the block and the models around it, dropping every request in flight
  task automatic reset_all();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    send_q.delete();
    read_issue_q.delete();
    write_issue_q.delete();
    w_expect_q.delete();
    live.delete();
    rd_open.delete();
    wr_open.delete();
    b_open.delete();
    taken    = 0;
    answered = 0;
    defaults();
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
  endtask

  function automatic request_c read_of(int unsigned beats, coord_t src, int unsigned id);
    request_c r;
    r       = make_request(1'b0, src, id);
    r.beats = beats;
    r.burst = BURST_INCR;
    r.lock  = 1'b0;
    r.addr  = ADDR_W'({next_addr++, 12'h100});
    return r;
  endfunction

  function automatic request_c write_of(int unsigned beats, coord_t src, int unsigned id);
    request_c r;
    r       = make_request(1'b1, src, id);
    r.beats = beats;
    r.burst = BURST_INCR;
    r.lock  = 1'b0;
    r.addr  = ADDR_W'({next_addr++, 12'h100});
    r.wdata.delete();
    r.wstrb.delete();
    for (int b = 0; b < beats; b++) begin
      r.wdata.push_back(random_data());
      r.wstrb.push_back(random_strb());
    end
    return r;
  endfunction

  task automatic timeout_setup(int unsigned ticks);
    timeouts_on  = 1'b1;
    slave_errors = 1'b0;
    prescale     = 3;
    timeout      = 16'(ticks);
  endtask

  // The bound on a timeout answer in cycles after its timer started, with nothing else in the way
  function automatic int unsigned timeout_bound();
    return (int'(timeout) + 1) * (prescale + 1) + 8;
  endfunction

  // A slave that never answers: SLVERR answers at the timeout, late answers dropped
  task automatic test_never_answers();
    request_c    requests     [$];
    int unsigned latest_start;
    defaults();
    start("slave never answers");
    timeout_setup(6);
    mute_reads     = 1'b1;
    mute_writes    = 1'b1;
    mute_from_beat = 3;
    requests.push_back(read_of(8, tile(0, 0), 2));
    requests.push_back(write_of(4, tile(1, 0), 2));
    requests.push_back(read_of(6, tile(1, 0), 2));
    requests.push_back(write_of(16, tile(0, 0), 2));

    // Keep within the table, which would otherwise isolate
    while (requests.size() > TGT_SLOTS) void'(requests.pop_back());
    foreach (requests[i]) send(requests[i]);
    settle(2000);
    latest_start = 0;
    foreach (requests[i]) begin
      if (requests[i].answer != ANSWER_TIMEOUT) begin
        fail($sformatf("request %0d not answered by the timeout", requests[i].number));
      end
      if (!requests[i].started) begin
        fail($sformatf("request %0d never taken by the slave", requests[i].number));
      end
      if (requests[i].start_cycle > latest_start) latest_start = requests[i].start_cycle;
    end
    if (last_timeout_cycle - latest_start > timeout_bound()) begin
      fail($sformatf(
           "last timeout %0d cycles after the last handshake, bound %0d",
           last_timeout_cycle - latest_start,
           timeout_bound()
           ));
    end
    if (isolate_pulses != 0) fail("isolation without a trigger");
    if (events_late != 0) fail("late drop before the slave answered");

    // Let the slave answer now; every answer is late and dropped
    mute_reads  = 1'b0;
    mute_writes = 1'b0;
    drain(2000);
    if (events_late != requests.size()) begin
      fail($sformatf("%0d late drops for %0d late answers", events_late, requests.size()));
    end
    report();
  endtask

  // A full table whose oldest slot has timed out isolates the target
  task automatic test_full_table();
    int unsigned extra;
    defaults();
    start("full table, oldest timed out");
    timeout_setup(8);
    mute_reads = 1'b1;
    extra      = 4;
    for (int n = 0; n < TGT_SLOTS + extra; n++) send(read_of(4, tile(n % 2, 1), n % 3));
    settle(4000);
    if (isolate_pulses != 1 || first_cause != ISO_FULL) begin
      fail($sformatf("%0d isolation pulses, first cause %0d", isolate_pulses, first_cause));
    end
    if (count_timeout != TGT_SLOTS || count_isolated != extra) begin
      fail($sformatf("%0d timeout and %0d isolated answers", count_timeout, count_isolated));
    end

    // Let the slave answer, which frees the table, then end isolation
    mute_reads = 1'b0;
    drain(4000);
    if (events_late != TGT_SLOTS) fail($sformatf("%0d late drops", events_late));
    end_isolation();
    report();

    // Check that the table works again. The timeout stays on, because reads
    // waiting for a staging block do not count toward it. It covers the
    // interleaved beats of every staged read on the R channel.
    timeout = 16'(TGT_READ_BLOCKS * CHUNK_BEATS / (prescale + 1) + 4);
    for (int n = 0; n < 2 * TGT_SLOTS; n++) send(read_of(n % 16 + 1, tile(2, 0), n % 4));
    drain(4000);
    if (count_slave != 2 * TGT_SLOTS || count_timeout != TGT_SLOTS) begin
      fail($sformatf("%0d answered by the slave, %0d timeouts", count_slave, count_timeout));
    end
  endtask

  // WREADY falls in the middle of a burst: isolation, the rest of the packet dropped
  task automatic test_wready_stuck(bit raise_later);
    request_c    stuck;
    request_c    later       [$];
    int unsigned begin_cycle;
    defaults();
    start(raise_later ? "WREADY low, raised later" : "WREADY low for ever");
    timeout_setup(6);
    w_zero_allowed = 1'b1;
    w_stall_after  = 5;
    stuck          = write_of(16, tile(4, 1), 3);
    send(stuck);
    begin_cycle = cycle;
    while (isolate_pulses == 0 && cycle - begin_cycle < 1000) @(posedge clk);
    repeat (20) @(posedge clk);
    if (isolate_pulses != 1 || first_cause != ISO_WREADY) begin
      fail($sformatf("%0d isolation pulses, first cause %0d", isolate_pulses, first_cause));
    end

    // Requests in isolation are answered without reaching the slave
    for (int n = 0; n < 6; n++) begin
      later.push_back(n % 2 ? write_of(n + 1, tile(4, 1), 3) : read_of(n + 1, tile(5, 1), 3));
      send(later[n]);
    end
    while (answered < 7 && cycle - begin_cycle < 3000) @(posedge clk);
    if (stuck.answer != ANSWER_TIMEOUT) fail("stuck write not answered by the timeout");
    foreach (later[i]) begin
      if (later[i].answer != ANSWER_ISOLATED) begin
        fail($sformatf("request %0d in isolation answered %0d", later[i].number, later[i].answer));
      end
    end
    if (stuck.w_count > 5) fail($sformatf("%0d W beats taken while WREADY was low", stuck.w_count));

    if (raise_later) begin
      // The burst is finished with beats without strobes and its B is dropped
      w_stalled     = 1'b0;
      w_stall_after = -1;
      drain(2000);
      if (!stuck.w_done || !stuck.w_zero) fail("stuck burst not finished with empty beats");
      if (events_late != 1) fail($sformatf("%0d late drops", events_late));
      end_isolation();
      report();
      timeout     = '0;
      timeouts_on = 1'b0;
      for (int n = 0; n < 8; n++) send(write_of(n + 1, tile(3, 0), n % 2));
      drain(2000);
      if (count_slave != 8)
        fail($sformatf("%0d answered by the slave after isolation", count_slave));
    end else begin
      report();
      reset_all();
    end
  endtask

  // WREADY held low with one beat of an 8-beat write offered until isolation,
  // with a write of one or two beats behind it. The offered beat keeps its
  // data and every later beat of its burst leaves without strobes. A write
  // with such a beat is answered SLVERR although its slave answers OKAY
  // first. That holds for the stalled write, which is still streaming up to
  // beat 5, and for the write behind it, which is stopped while streaming
  // from beat 6 on unless its single beat is queued whole. Two writes after
  // isolation reuse the slots and take the slave's answer again.
  task automatic test_wready_offered(int unsigned stall_beat, int unsigned next_beats);
    request_c    stuck;
    request_c    next;
    request_c    after       [$];
    answer_e     next_answer;
    int unsigned begin_cycle;
    defaults();
    start($sformatf("WREADY low at beat %0d of 8, %0d-beat write behind", stall_beat, next_beats));

    // Leave room for both B answers before the timeout that isolation starts
    timeout_setup(6);
    w_zero_allowed = 1'b1;
    w_stall_after  = stall_beat;
    stuck          = write_of(8, tile(4, 2), 1);
    foreach (stuck.wstrb[b]) stuck.wstrb[b] = '1;
    next = write_of(next_beats, tile(4, 2), 2);
    foreach (next.wstrb[b]) next.wstrb[b] = '1;
    send(stuck);
    send(next);
    begin_cycle = cycle;
    while (isolate_pulses == 0 && cycle - begin_cycle < 1000) @(posedge clk);
    @(posedge clk);
    if (isolate_pulses != 1 || first_cause != ISO_WREADY) begin
      fail($sformatf("%0d isolation pulses, first cause %0d", isolate_pulses, first_cause));
    end
    if (!m_wvalid || stuck.w_count != stall_beat) begin
      fail($sformatf("W valid %0d with %0d beats taken as isolation began", m_wvalid, stuck.w_count
           ));
    end

    // Take the rest of both bursts
    w_stalled     = 1'b0;
    w_stall_after = -1;
    drain(2000);
    if (!stuck.w_done) fail("stalled burst not finished");
    if (stuck.w_strb_seen[stall_beat] != '1) fail("offered W beat lost its strobes");
    for (int b = stall_beat + 1; b < stuck.w_strb_seen.size(); b++) begin
      if (stuck.w_strb_seen[b] != '0) begin
        fail($sformatf(
             "W beat %0d of request %0d at cycle %0d: WSTRB %h, expected 0",
             b,
             stuck.number,
             stuck.w_cycle_seen[b],
             stuck.w_strb_seen[b]
             ));
      end
    end

    // Check the answers against the beats that were cleared
    if (stall_beat < 7 && stuck.answer != ANSWER_CLEARED) begin
      fail($sformatf(
           "stalled write %0d answered %0s (%0s), expected SLVERR after its B",
           stuck.number,
           stuck.answer.name(),
           stuck.answer_resp.name()
           ));
    end else if (stall_beat == 7 && (stuck.answer != ANSWER_SLAVE || stuck.answer_resp != RESP_OKAY))
    begin
      fail($sformatf(
           "stalled write %0d with its last beat offered answered %0s (%0s), expected OKAY",
           stuck.number,
           stuck.answer.name(),
           stuck.answer_resp.name()
           ));
    end
    if (stall_beat < 6) next_answer = ANSWER_ISOLATED;
    else if (stall_beat == 7 && next_beats == 1) next_answer = ANSWER_SLAVE;
    else next_answer = ANSWER_CLEARED;
    if (next.answer != next_answer) begin
      fail($sformatf(
           "write %0d behind answered %0s (%0s), expected %0s",
           next.number,
           next.answer.name(),
           next.answer_resp.name(),
           next_answer.name()
           ));
    end
    if (next_answer == ANSWER_SLAVE && next.w_zero) fail("queued write behind lost its strobes");
    if (events_timeout != 0) fail($sformatf("%0d timeouts", events_timeout));
    end_isolation();
    report();

    // Reuse the slots, which answer as the slave does again
    for (int n = 0; n < 2; n++) begin
      after.push_back(write_of(n + 1, tile(4, 2), n));
      send(after[n]);
    end
    drain(2000);
    foreach (after[i]) begin
      if (after[i].answer != ANSWER_SLAVE) begin
        fail($sformatf(
             "write %0d after isolation answered %0s (%0s), slave %0s",
             after[i].number,
             after[i].answer.name(),
             after[i].answer_resp.name(),
             after[i].bresp.name()
             ));
      end
    end
    report();
    reset_all();
  endtask

  // ARREADY or AWREADY held low against a valid request
  task automatic test_ready_stuck(bit write);
    request_c    r;
    int unsigned begin_cycle;
    defaults();
    start(write ? "AWREADY low" : "ARREADY low");
    timeout_setup(6);
    ar_stuck = !write;
    aw_stuck = write;
    r        = write ? write_of(2, tile(2, 1), 0) : read_of(2, tile(2, 1), 0);
    send(r);
    begin_cycle = cycle;
    while (r.answer == ANSWER_NONE && cycle - begin_cycle < 1000) @(posedge clk);
    repeat (20) @(posedge clk);
    if (r.answer != ANSWER_TIMEOUT) fail("request not answered by the timeout");
    if (isolate_pulses != 1 || first_cause != (write ? ISO_AWREADY : ISO_ARREADY)) begin
      fail($sformatf("%0d isolation pulses, first cause %0d", isolate_pulses, first_cause));
    end
    send(read_of(3, tile(2, 1), 0));
    send(write_of(3, tile(2, 1), 0));
    settle(1000);
    if (count_isolated != 2) fail($sformatf("%0d isolated answers", count_isolated));
    report();
    reset_all();
  endtask

  // Pause holds every timer
  task automatic test_pause();
    request_c    r;
    int unsigned resumed;
    int unsigned begin_cycle;
    defaults();
    start("pause");
    timeout_setup(4);
    mute_reads = 1'b1;
    r          = read_of(4, tile(6, 0), 1);
    send(r);
    begin_cycle = cycle;
    while (!r.issued && cycle - begin_cycle < 1000) @(posedge clk);
    paused <= 1'b1;
    repeat (40 * (prescale + 1)) @(posedge clk);
    if (r.answer != ANSWER_NONE || events_timeout != 0) fail("timeout while paused");
    paused <= 1'b0;
    resumed = cycle;
    settle(1000);
    if (r.answer != ANSWER_TIMEOUT) begin
      fail("no timeout after the pause");
    end else if (r.answer_cycle - resumed > timeout_bound()) begin
      fail($sformatf("timeout answer %0d cycles after the pause", r.answer_cycle - resumed));
    end

    // READY held low while paused does not isolate
    ar_stuck = 1'b1;
    r        = read_of(4, tile(6, 0), 1);
    send(r);
    begin_cycle = cycle;
    while (!m_arvalid && cycle - begin_cycle < 1000) @(posedge clk);
    paused <= 1'b1;
    repeat (40 * (prescale + 1)) @(posedge clk);
    if (isolate_pulses != 0) fail("isolation while paused");
    paused <= 1'b0;
    settle(1000);
    if (isolate_pulses != 1) fail("no isolation after the pause");
    report();
    reset_all();
  endtask

  // A healthy slave with a fixed latency and a full table queued behind it.
  // Requests wait for staging blocks far longer than the timeout, which only
  // counts from the handshake, so no request is answered SLVERR.
  task automatic test_queued_latency();
    int unsigned latency;
    int unsigned count;
    defaults();
    start("fixed latency behind a full table");
    timeout_setup(1);
    latency     = 60;
    r_delay_min = latency;
    r_delay_max = latency;
    b_delay_min = latency;
    b_delay_max = latency;

    // Allow for the answer register and the prescaler phase, about two ticks
    timeout     = 16'((latency + 8) / (prescale + 1) + 1);
    count       = 8 * TGT_SLOTS;
    for (int n = 0; n < count; n++) begin
      if (n % 4 == 3) send(write_of(1, tile(n % 3, 1), n % 4));
      else send(read_of(1, tile(n % 3, 1), n % 4));
      while (send_q.size() > 2) @(posedge clk);
    end
    drain(20000);
    report();
    $display(
        "tb_ni_tgt: %s: longest wait for the slave %0d ticks, timeout %0d, head waited %0d cycles",
        test_name, longest_queue_ticks, timeout, head_wait_cycles);
    if (count_slave != count || count_timeout != 0) begin
      fail($sformatf(
           "%0d of %0d answered by the slave, %0d timeouts", count_slave, count, count_timeout));
    end
    if (isolate_pulses != 0) fail("isolation of a healthy slave");
    if (head_wait_cycles == 0) fail("the table never filled");

    // Only a table deeper than the staging blocks makes requests wait longer than the timeout
    if (TGT_SLOTS > TGT_READ_BLOCKS && longest_queue_ticks <= timeout) begin
      fail($sformatf("longest wait %0d ticks, not above the timeout", longest_queue_ticks));
    end
  endtask

  // A write whose last W beat arrives long after its AW: the timer starts at that beat
  task automatic test_late_w_beat();
    request_c    r;
    int unsigned period;
    defaults();
    start("last W beat long after AW");
    timeout_setup(6);
    period        = prescale + 1;
    b_delay_min   = 8;
    b_delay_max   = 8;
    ej_last_delay = 10 * timeout * period;
    r             = write_of(4, tile(3, 1), 2);
    send(r);
    settle(2000);
    if (r.answer != ANSWER_SLAVE) fail($sformatf("late-W write answered %0d", r.answer));
    if (r.w_last_cycle - r.issue_cycle <= timeout * period) begin
      fail($sformatf("last W beat only %0d cycles after AW", r.w_last_cycle - r.issue_cycle));
    end

    // Without B the timeout counts from the last W beat
    mute_writes = 1'b1;
    r           = write_of(4, tile(3, 1), 2);
    send(r);
    settle(2000);
    if (r.answer != ANSWER_TIMEOUT) begin
      fail($sformatf("write without B answered %0d", r.answer));
    end else if (r.answer_cycle - r.w_last_cycle < timeout * period
                 || r.answer_cycle - r.w_last_cycle > timeout_bound()) begin
      fail($sformatf(
           "timeout answer %0d cycles after the last W beat, %0d after AW, bounds %0d to %0d",
           r.answer_cycle - r.w_last_cycle,
           r.answer_cycle - r.issue_cycle,
           timeout * period,
           timeout_bound()
           ));
    end
    $display("tb_ni_tgt: %s: AW to last W beat %0d cycles, last W beat to timeout answer %0d",
             test_name, r.w_last_cycle - r.issue_cycle, r.answer_cycle - r.w_last_cycle);
    if (isolate_pulses != 0) fail("isolation without a trigger");
    mute_writes   = 1'b0;
    ej_last_delay = 0;
    drain(2000);
    if (events_late != 1) fail($sformatf("%0d late drops", events_late));
    report();
  endtask

  // ARREADY held low with a full table queued: isolation by the READY trigger,
  // then every slot answered by its own timeout, counted from isolation
  task automatic test_ready_queue();
    request_c    requests[$];
    int unsigned extra;
    int unsigned latest;
    defaults();
    start("ARREADY low, table queued");
    timeout_setup(6);
    ar_stuck = 1'b1;
    extra    = 2;
    for (int n = 0; n < TGT_SLOTS + extra; n++) begin
      requests.push_back(read_of(2, tile(n % 2, 0), n % 3));
      send(requests[n]);
    end
    settle(4000);
    if (isolate_pulses != 1 || first_cause != ISO_ARREADY) begin
      fail($sformatf("%0d isolation pulses, first cause %0d", isolate_pulses, first_cause));
    end
    if (count_timeout != TGT_SLOTS || count_isolated != extra) begin
      fail($sformatf("%0d timeout and %0d isolated answers", count_timeout, count_isolated));
    end
    if (first_timeout_cycle < isolation_cycle) fail("timeout before isolation");

    // Every slot times out one cycle after another once isolation runs its timer
    latest = timeout_bound() + TGT_SLOTS;
    if (last_timeout_cycle - isolation_cycle > latest) begin
      fail($sformatf(
           "last timeout %0d cycles after isolation, bound %0d",
           last_timeout_cycle - isolation_cycle,
           latest
           ));
    end

    // The reads still reach the slave once ARREADY rises, and their answers are dropped
    ar_stuck = 1'b0;
    wait_slave(requests, 4000);
    drain(4000);
    if (events_late != TGT_SLOTS) fail($sformatf("%0d late drops", events_late));
    end_isolation();
    report();
  endtask

  // Isolation ends before the queued slots time out: a slot that the slave
  // takes afterwards counts its timeout from zero again
  task automatic test_isolation_ends();
    request_c    requests    [$];
    int unsigned begin_cycle;
    defaults();
    start("isolation ended before the timeout");
    timeout_setup(6);
    ar_stuck    = 1'b1;
    r_delay_min = 3 * (prescale + 1);
    r_delay_max = r_delay_min;
    for (int n = 0; n < 2; n++) begin
      requests.push_back(read_of(2, tile(3, 0), n));
      send(requests[n]);
    end
    begin_cycle = cycle;
    while (isolate_pulses == 0 && cycle - begin_cycle < 1000) @(posedge clk);
    if (isolate_pulses != 1 || first_cause != ISO_ARREADY) begin
      fail($sformatf("%0d isolation pulses, first cause %0d", isolate_pulses, first_cause));
    end

    // Leave isolation two ticks short of the timeout, as ARREADY rises
    repeat ((timeout - 2) * (prescale + 1)) @(posedge clk);
    @(negedge clk);
    ar_stuck = 1'b0;
    end_isolation();
    drain(2000);
    report();
    if (count_slave != 2 || count_timeout != 0) begin
      fail($sformatf("%0d answered by the slave, %0d timeouts", count_slave, count_timeout));
    end
    if (isolate_pulses != 1) fail($sformatf("%0d isolation pulses", isolate_pulses));
  endtask

  // A slave that takes requests and never answers: timeouts first, then
  // isolation by the full table once it fills behind the timed-out slot
  task automatic test_taken_never_answers();
    request_c    requests    [$];
    request_c    first;
    int unsigned extra;
    int unsigned begin_cycle;
    defaults();
    start("requests taken, never answered");
    timeout_setup(6);
    mute_reads  = 1'b1;
    mute_writes = 1'b1;
    first       = read_of(4, tile(1, 1), 0);
    requests.push_back(first);
    send(first);
    begin_cycle = cycle;
    while (first.answer == ANSWER_NONE && cycle - begin_cycle < 1000) @(posedge clk);
    repeat (20) @(posedge clk);
    if (first.answer != ANSWER_TIMEOUT) fail("read not answered by the timeout");
    if (isolate_pulses != 0) fail("isolation with free slots");

    // Fill the table behind the timed-out slot
    extra = 3;
    for (int n = 0; n < TGT_SLOTS - 1 + extra; n++) begin
      requests.push_back(write_of(n % 4 + 1, tile(2, 1), n % 2));
      send(requests[n+1]);
    end
    settle(4000);
    if (isolate_pulses != 1 || first_cause != ISO_FULL) begin
      fail($sformatf("%0d isolation pulses, first cause %0d", isolate_pulses, first_cause));
    end
    if (first_timeout_cycle >= isolation_cycle) fail("isolation before the first timeout");
    if (count_timeout != TGT_SLOTS || count_isolated != extra) begin
      fail($sformatf("%0d timeout and %0d isolated answers", count_timeout, count_isolated));
    end

    mute_reads  = 1'b0;
    mute_writes = 1'b0;
    wait_slave(requests, 4000);
    drain(4000);
    if (events_late != TGT_SLOTS) fail($sformatf("%0d late drops", events_late));
    end_isolation();
    report();
  endtask

  // Reset in the middle of traffic, then traffic again
  task automatic test_reset();
    defaults();
    start("reset in traffic");
    ar_ready_percent  = 70;
    w_ready_percent   = 70;
    rsp_ready_percent = 60;
    r_delay_max       = 10;
    b_delay_max       = 10;
    fork
      random_traffic(200, 50, 4, 2);
      repeat (300) @(posedge clk);
    join_any
    disable fork;
    reset_all();
    start("traffic after reset");
    ar_ready_percent  = 70;
    w_ready_percent   = 70;
    rsp_ready_percent = 60;
    random_traffic(100, 50, 4, 2);
    drain(20000);
    report();
    if (count_slave != 100) fail($sformatf("%0d of 100 answered by the slave", count_slave));
  endtask

  // Round robin among the slots of one class. Injection tready is held low until
  // several answers wait, then raised for one packet at a time while new
  // requests refill the freed slots. No waiting answer may lose more than
  // TGT_SLOTS - 1 turns to packets of its class from other slots, as checked by
  // count_passes.
  task automatic test_round_robin(bit write);
    int unsigned count;
    int unsigned waited;
    defaults();
    start(write ? "round robin among B packets" : "round robin among read-data packets");
    slave_errors = 1'b0;
    rsp_gated    = 1'b1;
    count        = 64;
    fork
      for (int n = 0; n < count; n++) begin
        if (write) send(write_of(n % 4 + 1, tile(n % 3, 1), n % 4));
        else send(read_of(n % 4 + 1, tile(n % 3, 1), n % 4));
        while (send_q.size() > 2) @(posedge clk);
      end
      begin
        repeat (200) @(posedge clk);

        // Release one packet, then let the freed slot fill again
        while (answered < count) begin
          int unsigned answered_before;
          answered_before = answered;
          rsp_credits     = 1;
          waited          = 0;
          while (answered == answered_before && waited < 1000) begin
            @(posedge clk);
            waited++;
          end
          if (waited >= 1000) begin
            fail("no packet within 1000 cycles of a credit");
            break;
          end
          repeat (16) @(posedge clk);
        end
      end
    join
    rsp_gated = 1'b0;
    drain(4000);
    report();
    $display("tb_ni_tgt: %0s: at most %0d turns lost by a waiting answer, bound %0d", test_name,
             most_passed, TGT_SLOTS - 1);
    if (count_slave != count)
      fail($sformatf("%0d of %0d answered by the slave", count_slave, count));
  endtask

  initial begin
    errors      = 0;
    cycle       = 0;
    next_number = 0;
    next_addr   = 1;
    defaults();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    test_zero_load();
    test_random(600);
    test_extreme(200);
    test_bandwidth(1'b0);
    test_bandwidth(1'b1);

    // +no_timeouts leaves out the timeout and isolation cases
    if (!$test$plusargs("no_timeouts")) begin
      test_never_answers();
      test_full_table();
      test_wready_stuck(1'b1);
      test_wready_stuck(1'b0);
      for (int beat = 0; beat < 8; beat++) begin
        test_wready_offered(beat, 1);
        test_wready_offered(beat, 2);
      end
      test_ready_stuck(1'b0);
      test_ready_stuck(1'b1);
      test_pause();
      test_queued_latency();
      test_late_w_beat();
      test_ready_queue();
      test_isolation_ends();
      test_taken_never_answers();
    end
    test_reset();
    test_round_robin(1'b0);
    test_round_robin(1'b1);

    if (errors == 0 && $test$plusargs("no_timeouts")) begin
      $display("tb_ni_tgt: passed without the timeout cases");
    end else if (errors == 0) begin
      $display("PASS tb_ni_tgt");
    end else begin
      $error("tb_ni_tgt: %0d errors", errors);
    end
    $finish;
  end

endmodule
