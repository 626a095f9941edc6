// AXI4 slave model with memory of one tile

module tb_axi_slave
  import bk_axi_pkg::*;
  import tb_axi_pkg::*;
#(
  parameter int unsigned TILE   = 0,
  parameter int unsigned DATA_W = 64,
  parameter int unsigned ADDR_W = 40,
  parameter int unsigned ID_W   = 14
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                awvalid_i,
  output logic                awready_o,
  input  logic [    ID_W-1:0] awid_i,
  input  logic [  ADDR_W-1:0] awaddr_i,
  input  logic [         7:0] awlen_i,
  input  logic [         2:0] awsize_i,
  input  logic [         1:0] awburst_i,
  input  logic                awlock_i,
  input  logic [         3:0] awcache_i,
  input  logic [         2:0] awprot_i,
  input  logic [         3:0] awqos_i,
  input  logic [         3:0] awregion_i,
  input  logic                wvalid_i,
  output logic                wready_o,
  input  logic [  DATA_W-1:0] wdata_i,
  input  logic [DATA_W/8-1:0] wstrb_i,
  input  logic                wlast_i,
  output logic                bvalid_o,
  input  logic                bready_i,
  output logic [    ID_W-1:0] bid_o,
  output logic [         1:0] bresp_o,
  input  logic                arvalid_i,
  output logic                arready_o,
  input  logic [    ID_W-1:0] arid_i,
  input  logic [  ADDR_W-1:0] araddr_i,
  input  logic [         7:0] arlen_i,
  input  logic [         2:0] arsize_i,
  input  logic [         1:0] arburst_i,
  input  logic                arlock_i,
  input  logic [         3:0] arcache_i,
  input  logic [         2:0] arprot_i,
  input  logic [         3:0] arqos_i,
  input  logic [         3:0] arregion_i,
  output logic                rvalid_o,
  input  logic                rready_i,
  output logic [    ID_W-1:0] rid_o,
  output logic [  DATA_W-1:0] rdata_o,
  output logic [         1:0] rresp_o,
  output logic                rlast_o
);

  localparam int unsigned DATA_BYTES = DATA_W / 8;

  typedef struct {
    data_t data;
    strb_t strb;
    bit    last;
  } w_beat_t;

  typedef struct {
    bit          valid;
    addr_t       addr;
    int unsigned len;
    int unsigned size;
    axi_burst_e  burst;
  } reservation_t;

  logic            [7:0] memory          [addr_t];
  reservation_t          reservation     [logic    [15:0]];
  slave_burst            aw_list         [     $];
  slave_burst            b_list          [     $];
  slave_burst            r_list          [     $];
  w_beat_t               w_buffer        [     $];
  slave_burst            b_current;
  slave_burst            r_current;
  bit                    b_taken;
  bit                    r_taken;
  int unsigned           w_stream_beats;
  bit                    wready_dropped;
  longint unsigned       wready_drop_end;


  // Drive known values from time zero, so that no X reaches the block in reset
  initial begin
    awready_o = 1'b0;
    wready_o  = 1'b0;
    arready_o = 1'b0;
    bvalid_o  = 1'b0;
    rvalid_o  = 1'b0;
    bid_o     = '0;
    bresp_o   = '0;
    rid_o     = '0;
    rdata_o   = '0;
    rresp_o   = '0;
    rlast_o   = 1'b0;
  end

  function automatic logic [7:0] read_byte(addr_t at);
    return memory.exists(at) ? memory[at] : initial_byte(at);
  endfunction

  function automatic int unsigned answer_delay();
    slave_knobs_t knobs = env.slave_knobs[TILE];
    return (knobs.delay_max > knobs.delay_min) ? $urandom_range(
        knobs.delay_max, knobs.delay_min
    ) : knobs.delay_min;
  endfunction

  function automatic slave_burst take_request(
      bit write, logic [15:0] id, addr_t addr, int unsigned len, int unsigned size,
      axi_burst_e burst, bit lock, logic [3:0] cache, logic [2:0] prot, logic [3:0] qos,
      logic [3:0] region);
    slave_burst request = new();
    request.ext_id = id;
    request.addr = addr;
    request.len = len;
    request.size = size;
    request.burst = burst;
    request.lock = lock;
    request.data = new[len + 1];
    request.strb = new[len + 1];
    request.chunk =
        env.slave_request(TILE, write, id, addr, len, size, burst, lock, cache, prot, qos, region);
    if (size > $clog2(DATA_BYTES)) begin
      fail($sformatf("tile %0d slave: AxSIZE %0d wider than the bus", TILE, size));
    end
    return request;
  endfunction

  // Exclusive monitor: any write that lands clears the reservations it overlaps
  function automatic void clear_reservations(slave_burst request);
    addr_t first;
    addr_t last;
    byte_range(request.addr, request.len, request.size, request.burst, first, last);
    foreach (reservation[id]) begin
      addr_t held_first;
      addr_t held_last;
      byte_range(reservation[id].addr, reservation[id].len, reservation[id].size,
                 reservation[id].burst, held_first, held_last);
      if (first <= held_last && held_first <= last) reservation[id].valid = 1'b0;
    end
  endfunction

  // Land a write once its last beat is in
  function automatic void finish_write(slave_burst request);
    bit granted = 1'b1;
    if (request.lock) begin
      granted = reservation.exists(request.ext_id) && reservation[request.ext_id].valid &&
          reservation[request.ext_id].addr == request.addr && reservation[request.ext_id].len ==
          request.len && reservation[request.ext_id].size == request.size &&
          reservation[request.ext_id].burst == request.burst;
      if (reservation.exists(request.ext_id)) reservation[request.ext_id].valid = 1'b0;
    end
    if (granted) begin
      for (int unsigned beat = 0; beat <= request.len; beat++) begin
        addr_t at = beat_address(request.addr, request.len, request.size, request.burst, beat);
        addr_t base = at - (at % DATA_BYTES);
        int unsigned low;
        int unsigned high;
        beat_lanes(at, request.size, DATA_BYTES, low, high);
        for (int unsigned lane = 0; lane < DATA_BYTES; lane++) begin
          if (request.strb[beat][lane]) begin
            if (lane < low || lane > high) begin
              fail($sformatf(
                   "tile %0d slave: WSTRB lane %0d outside the beat's lanes %0d..%0d",
                   TILE,
                   lane,
                   low,
                   high
                   ));
            end else begin
              memory[base+lane] = request.data[beat][8*lane+:8];
            end
          end
        end
      end
      clear_reservations(request);
    end
    request.resp        = request.lock ? (granted ? RESP_EXOKAY : RESP_OKAY) : RESP_OKAY;
    request.taken_cycle = cycle;
    request.ready_cycle = cycle + answer_delay();
    b_list.push_back(request);
  endfunction

  // Pair W beats with AW bursts in AW order and check them against the request
  function automatic void take_w_beats();
    while (w_buffer.size() != 0 && aw_list.size() != 0) begin
      slave_burst  request = aw_list[0];
      w_beat_t     beat = w_buffer.pop_front();
      int unsigned index = request.beats_done;
      request.data[index] = beat.data;
      request.strb[index] = beat.strb;
      if (beat.last != (index == request.len)) begin
        fail($sformatf(
             "tile %0d slave: WLAST %0b on beat %0d of a %0d-beat burst",
             TILE,
             beat.last,
             index,
             request.len + 1
             ));
      end
      if (beat.strb[DATA_BYTES-1:0] == '0) env.slave_zero_strobe_beats[TILE]++;
      if (request.chunk != null) begin
        axi_txn      txn = request.chunk.txn;
        int unsigned source_beat = request.chunk.first_beat + index;
        strb_t       want = txn.strb[source_beat] & strb_t'((1 << DATA_BYTES) - 1);
        bit          emptied;

        // Beats after the one offered when isolation began carry no strobes
        emptied = env.stalled_write[TILE] == txn && source_beat > env.stalled_beat[TILE];

        // Count the beats whose strobes the target cleared
        if (emptied && beat.strb == '0 && want != '0) begin
          if (env.cleared_beats[TILE] == 0) env.first_cleared_cycle[TILE] = cycle;
          env.cleared_beats[TILE]++;
        end
        if (emptied) want = '0;
        if (beat.strb != want && !(beat.strb == '0 && env.zero_strobe_ok[TILE])) begin
          fail($sformatf(
               "tile %0d slave: %s beat %0d WSTRB 0x%0h, expected 0x%0h%s",
               TILE,
               txn.describe(),
               source_beat,
               beat.strb,
               want,
               emptied ? $sformatf(
                   " after beat %0d, which was offered when isolation began", env.stalled_beat[TILE]
               ) : ""
               ));
        end
        for (int unsigned lane = 0; lane < DATA_BYTES; lane++) begin
          if (beat.strb[lane] && beat.data[8*lane+:8] !== txn.data[source_beat][8*lane+:8]) begin
            fail($sformatf(
                 "tile %0d slave: %s beat %0d lane %0d WDATA 0x%02h, expected 0x%02h",
                 TILE,
                 txn.describe(),
                 source_beat,
                 lane,
                 beat.data[8*lane+:8],
                 txn.data[source_beat][8*lane+:8]
                 ));
          end
        end
      end
      request.beats_done++;
      if (beat.last || request.beats_done > request.len) begin
        void'(aw_list.pop_front());
        request.beats_done = 0;
        finish_write(request);
      end
    end
  endfunction

  // Oldest open burst of each ID may answer
  function automatic bit first_of_id(slave_burst list[$], slave_burst request);
    foreach (list[index]) begin
      if (list[index] == request) return 1'b1;
      if (list[index].ext_id == request.ext_id) return 1'b0;
    end
    return 1'b0;
  endfunction

  function automatic bit read_ready(slave_burst request);
    if (cycle < request.ready_cycle || cycle < request.stall_until) return 1'b0;
    return first_of_id(r_list, request);
  endfunction

  // Sample the handshakes
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (awvalid_i && awready_o) begin
        aw_list.push_back(take_request(
                          1'b1,
                          16'(awid_i),
                          addr_t'(awaddr_i),
                          awlen_i,
                          awsize_i,
                          axi_burst_e'(awburst_i),
                          awlock_i,
                          awcache_i,
                          awprot_i,
                          awqos_i,
                          awregion_i
                          ));
      end
      if (wvalid_i && wready_o) begin
        w_buffer.push_back('{data_t'(wdata_i), strb_t'(wstrb_i), wlast_i});
        w_stream_beats = wlast_i ? 0 : w_stream_beats + 1;
        if (wlast_i && env.slave_knobs[TILE].wready_drop_skip != 0) begin
          env.slave_knobs[TILE].wready_drop_skip--;
        end
      end
      take_w_beats();
      if (arvalid_i && arready_o) begin
        automatic
        slave_burst
        request = take_request(
            1'b0,
            16'(arid_i),
            addr_t'(araddr_i),
            arlen_i,
            arsize_i,
            axi_burst_e'(arburst_i),
            arlock_i,
            arcache_i,
            arprot_i,
            arqos_i,
            arregion_i
        );
        request.taken_cycle = cycle;
        request.ready_cycle = cycle + answer_delay();
        if (request.lock) begin
          reservation[request.ext_id] = '{
              1'b1,
              request.addr,
              request.len,
              request.size,
              request.burst
          };
        end
        r_list.push_back(request);
        if (r_list.size() > env.slave_max_open_reads[TILE]) begin
          env.slave_max_open_reads[TILE] = r_list.size();
        end
      end
      if (bvalid_o && bready_i) begin
        if (b_current.chunk != null) b_current.chunk.slave_resp = b_current.resp;
        env.slave_answer(b_current.chunk);
        foreach (b_list[index]) begin
          if (b_list[index] == b_current) begin
            b_list.delete(index);
            break;
          end
        end
        b_taken = 1'b1;
      end
      if (rvalid_o && rready_i) begin
        if (r_current.beats_done == 0 && env.slave_knobs[TILE].read_budget > 0) begin
          env.slave_knobs[TILE].read_budget--;
        end
        r_current.beats_done++;
        r_taken = 1'b1;
        if (r_current.beats_done > r_current.len) begin
          env.slave_answer(r_current.chunk);
          foreach (r_list[index]) begin
            if (r_list[index] == r_current) begin
              r_list.delete(index);
              break;
            end
          end
          r_current = null;
        end else if (env.slave_knobs[TILE].stall_beat >= 0 && !r_current.stalled
                     && r_current.beats_done == env.slave_knobs[TILE].stall_beat) begin
          r_current.stalled     = 1'b1;
          r_current.stall_until = cycle + env.slave_knobs[TILE].stall_cycles;
        end
      end
    end
  end

  // Drive the channels between clock edges
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      awready_o = 1'b0;
      wready_o  = 1'b0;
      arready_o = 1'b0;
      bvalid_o  = 1'b0;
      rvalid_o  = 1'b0;
      aw_list.delete();
      b_list.delete();
      r_list.delete();
      w_buffer.delete();
      reservation.delete();
      b_current      = null;
      r_current      = null;
      w_stream_beats = 0;
      wready_dropped = 1'b0;
    end else begin
      drive_ready();
      drive_b();
      drive_r();
    end
    b_taken = 1'b0;
    r_taken = 1'b0;
  end

  function automatic void drive_ready();
    slave_knobs_t knobs = env.slave_knobs[TILE];
    awready_o = $urandom_range(99) < knobs.awready_pct;
    if (knobs.aw_waits_w && !wvalid_i && w_buffer.size() == 0) awready_o = 1'b0;
    arready_o = $urandom_range(99) < knobs.arready_pct;
    wready_o  = $urandom_range(99) < knobs.wready_pct;

    // Hold WREADY low from one beat of a burst on, once, for a while or until the knob is
    // cleared. Beat 0 holds it low before the next burst starts.
    if (knobs.wready_drop_beat >= 0 && !wready_dropped && knobs.wready_drop_skip == 0
        && w_stream_beats == knobs.wready_drop_beat) begin
      wready_dropped  = 1'b1;
      wready_drop_end = cycle + knobs.wready_drop_cycles;
    end
    if (wready_dropped) begin
      if (knobs.wready_drop_beat < 0) begin
        wready_dropped = 1'b0;
      end else if (knobs.wready_drop_cycles != 0 && cycle >= wready_drop_end) begin
        wready_dropped                         = 1'b0;
        env.slave_knobs[TILE].wready_drop_beat = -1;
      end else begin
        wready_o = 1'b0;
      end
    end
  endfunction

  // Worst time from the request handshake to the offer of the answer's last beat or B
  function automatic void note_answer(slave_burst request);
    if (cycle - request.taken_cycle > env.slave_worst_answer[TILE]) begin
      env.slave_worst_answer[TILE] = cycle - request.taken_cycle;
    end
  endfunction

  function automatic void drive_b();
    slave_burst choice[$];
    if (bvalid_o && !b_taken) return;
    bvalid_o  = 1'b0;
    bid_o     = ID_W'($urandom);
    bresp_o   = 2'($urandom);
    b_current = null;
    if (env.slave_knobs[TILE].never_write) return;
    foreach (b_list[index]) begin
      if (cycle >= b_list[index].ready_cycle && first_of_id(b_list, b_list[index])) begin
        choice.push_back(b_list[index]);
      end
    end
    if (choice.size() == 0) return;
    b_current = choice[$urandom_range(choice.size()-1)];
    bvalid_o  = 1'b1;
    bid_o     = ID_W'(b_current.ext_id);
    bresp_o   = b_current.resp;
    note_answer(b_current);
  endfunction

  // R beats: per ID in order, IDs interleaved at random or at the extremes
  function automatic void drive_r();
    slave_knobs_t knobs = env.slave_knobs[TILE];
    slave_burst   choice                        [$];
    slave_burst   fresh                         [$];
    slave_burst   pick;
    addr_t        at;
    addr_t        base;
    int unsigned  low;
    int unsigned  high;
    if (rvalid_o && !r_taken) return;
    rvalid_o = 1'b0;
    rid_o    = ID_W'($urandom);
    rdata_o  = DATA_W'({8{$urandom}});
    rresp_o  = 2'($urandom);
    rlast_o  = 1'($urandom);
    if (knobs.never_read) return;
    foreach (r_list[index]) begin
      // A read budget of zero lets started bursts finish and starts no new one
      if (knobs.read_budget == 0 && r_list[index].beats_done == 0) continue;
      if (read_ready(r_list[index])) begin
        choice.push_back(r_list[index]);
        if (r_list[index].beats_done == 0) fresh.push_back(r_list[index]);
      end
    end
    if (choice.size() == 0) return;
    if (knobs.extremes) begin
      pick = (fresh.size() != 0) ? fresh[0] : choice[0];
    end else if (knobs.interleave) begin
      pick = choice[$urandom_range(choice.size()-1)];
    end else begin
      pick = choice[0];
      foreach (choice[index]) begin
        if (choice[index] == r_current) pick = r_current;
      end
    end
    r_current = pick;
    at        = beat_address(pick.addr, pick.len, pick.size, pick.burst, pick.beats_done);
    base      = at - (at % DATA_BYTES);
    beat_lanes(at, pick.size, DATA_BYTES, low, high);
    for (int unsigned lane = low; lane <= high; lane++) rdata_o[8*lane+:8] = read_byte(base + lane);
    rvalid_o = 1'b1;
    rid_o    = ID_W'(pick.ext_id);
    rresp_o  = pick.lock ? RESP_EXOKAY : RESP_OKAY;
    rlast_o  = (pick.beats_done == pick.len);
    if (rlast_o) note_answer(pick);
  endfunction

endmodule
