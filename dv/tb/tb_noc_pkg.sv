// Mesh testbench environment

package tb_noc_pkg;
  import bk_pkg::*;

  localparam int unsigned MAX_TILES = MAX_COLS * MAX_ROWS;
  localparam int unsigned MAX_FLIT_W = 512;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned PACKET_MIN_LEN = 1;
  localparam int unsigned LEN_LIMIT = (1 << LEN_W) - 1;
  localparam int unsigned ERR_CODES = 8;
  localparam logic [CLASS_W-1:0] RESPONSE_CLASS = '1;

  typedef logic [MAX_FLIT_W-1:0] flit_t;

  // Describe a packet as a tile offers it
  typedef struct {
    int unsigned id;
    head_t       head;
    int unsigned beats;
    bit          inner_gaps;
  } tb_packet_t;

  // Describe what must come out for an accepted packet
  typedef struct {
    int unsigned src_tile;
    int unsigned dst_tile;
    int unsigned flits;
    head_t       head;
    head_t       sent_head;
    bit          may_refuse;
  } tb_expect_t;

  // Describe an error response that may fall due. An entry that an epoch leaves open names
  // its packet, every code it may carry, and whether the packet may be delivered without it.
  typedef struct {
    int unsigned          id;
    logic [ERR_CODES-1:0] codes;
    bit                   open;
    bit                   optional;
  } tb_err_meta_t;

  // Track each ejection port
  typedef struct {
    bit          open;
    bit          known;
    int unsigned id;
    int unsigned beat;
    int unsigned flits;
  } tb_eject_state_t;

  // Compute the payload of one 32-bit word
  function automatic logic [WORD_W-1:0] pattern_word(int unsigned id, int unsigned beat,
                                                     int unsigned word);
    logic [WORD_W-1:0] value;
    value = id * 32'h9E37_79B1 + beat * 32'h85EB_CA6B + word * 32'hC2B2_AE35 + 32'h1234_5678;
    value = value ^ (value >> 15);
    value = value * 32'h2C1B_3C6D;
    value = value ^ (value >> 12);
    return value;
  endfunction

  // Build a stream beat, the head carrying header and packet id
  function automatic flit_t beat_data(tb_packet_t packet, int unsigned beat);
    flit_t data;
    for (int unsigned word = 0; word < MAX_FLIT_W / WORD_W; word++) begin
      data[word*WORD_W+:WORD_W] = pattern_word(packet.id, beat, word);
    end
    if (beat == 0) begin
      data[31:0]  = packet.head;
      data[63:32] = packet.id;
    end
    return data;
  endfunction

  function automatic string head_string(head_t head);
    return $sformatf(
        "dst (%0d,%0d) src (%0d,%0d) cls %0d len %0d rsvd 0x%02h",
        head.dst.x,
        head.dst.y,
        head.src.x,
        head.src.y,
        head.cls,
        head.len,
        head.reserved
    );
  endfunction

  function automatic string code_name(logic [2:0] code);
    case (code)
      ERR_DST_OUTSIDE:  return "ERR_DST_OUTSIDE";
      ERR_DST_DISABLED: return "ERR_DST_DISABLED";
      ERR_SRC_DISABLED: return "ERR_SRC_DISABLED";
      ERR_LEN_INVALID:  return "ERR_LEN_INVALID";
      ERR_LEN_MISMATCH: return "ERR_LEN_MISMATCH";
      default:          return $sformatf("code %0d", code);
    endcase
  endfunction

  class tb_env;
    int unsigned     cols;
    int unsigned     rows;
    int unsigned     tiles;
    int unsigned     flit_w;
    int unsigned     max_len;

    longint unsigned cycle;
    int unsigned     errors;
    int unsigned     next_id;

    // Hold stimulus and knobs per tile
    tb_packet_t      source_queue               [MAX_TILES] [$];
    int unsigned     gap_pct                    [MAX_TILES];
    int unsigned     gap_max                    [MAX_TILES];
    int unsigned     inner_gap_pct              [MAX_TILES];
    int unsigned     ej_ready_pct               [MAX_TILES];
    int unsigned     err_ready_pct              [MAX_TILES];
    bit              tile_disabled              [MAX_TILES];
    bit              route_around;
    bit              check_grants;
    bit              check_err_stall;

    // Follow retirement epochs: tiles that an epoch under way may disable, tiles that
    // offer one packet without tlast forever, and the last packet each tile started
    bit              tile_changing              [MAX_TILES];
    bit              stuck_open                 [MAX_TILES];
    head_t           stuck_head                 [MAX_TILES];
    int unsigned     last_started               [MAX_TILES];

    // Answer each delivered request with a response packet from the tile that took it
    bit              answer_requests;

    // Hold the scoreboard
    tb_expect_t      expected[int unsigned];
    bit              delivered[int unsigned];
    err_resp_t       expected_err               [MAX_TILES] [$];
    tb_err_meta_t    err_meta                   [MAX_TILES] [$];
    bit              refused_late[int unsigned];
    bit              held_open[int unsigned];
    tb_eject_state_t eject_state                [MAX_TILES];
    int unsigned     accepted_count;
    int unsigned     delivered_count;
    int unsigned     refused_count;
    int unsigned     err_count;
    int unsigned     injected_at                [MAX_TILES];
    int unsigned     refused_at                 [MAX_TILES];
    int unsigned     mismatch_at                [MAX_TILES];
    int unsigned     open_count;
    int unsigned     open_refused;
    int unsigned     open_delivered;
    int unsigned     held_refused;

    function new(int unsigned mesh_cols, int unsigned mesh_rows, int unsigned width,
                 int unsigned length_limit);
      cols         = mesh_cols;
      rows         = mesh_rows;
      tiles        = mesh_cols * mesh_rows;
      flit_w       = width;
      max_len      = length_limit;
      next_id      = 1;
      check_grants = 1;
      for (int unsigned tile = 0; tile < MAX_TILES; tile++) begin
        ej_ready_pct[tile]  = 100;
        err_ready_pct[tile] = 100;
      end
    endfunction

    function void fail(string message);
      errors++;
      $error("cycle %0d: %s", cycle, message);
    endfunction

    function int unsigned tile_of(coord_t coord);
      return int'(coord.y) * cols + int'(coord.x);
    endfunction

    function coord_t coord_of(int unsigned tile);
      coord_t coord;
      coord.x = COORD_W'(tile % cols);
      coord.y = COORD_W'(tile / cols);
      return coord;
    endfunction

    // Build a packet and queue it at a tile
    function int unsigned send(int unsigned src_tile, int unsigned dst_x, int unsigned dst_y,
                               int unsigned len, int unsigned beats = 0, bit inner_gaps = 0);
      tb_packet_t packet;
      packet.id            = next_id++;
      packet.head.dst.x    = COORD_W'(dst_x);
      packet.head.dst.y    = COORD_W'(dst_y);
      packet.head.src      = coord_t'($urandom);
      packet.head.cls      = CLASS_W'($urandom);
      packet.head.len      = LEN_W'(len);
      packet.head.reserved = HEAD_RESERVED_W'($urandom);
      packet.beats         = (beats == 0) ? len : beats;
      packet.inner_gaps    = inner_gaps;
      source_queue[src_tile].push_back(packet);
      return packet.id;
    endfunction

    function int unsigned send_to(int unsigned src_tile, int unsigned dst_tile, int unsigned len,
                                  bit inner_gaps = 0);
      return send(src_tile, dst_tile % cols, dst_tile / cols, len, 0, inner_gaps);
    endfunction

    function bit chance(int unsigned percent);
      return $urandom_range(99, 0) < percent;
    endfunction

    // Keep disabled tiles out of a pair's bounding box, unless the mesh routes around them
    function bit pair_usable(int unsigned src, int unsigned dst);
      int unsigned low_x = (src % cols < dst % cols) ? src % cols : dst % cols;
      int unsigned high_x = (src % cols < dst % cols) ? dst % cols : src % cols;
      int unsigned low_y = (src / cols < dst / cols) ? src / cols : dst / cols;
      int unsigned high_y = (src / cols < dst / cols) ? dst / cols : src / cols;
      if (route_around) return !tile_disabled[src] && !tile_disabled[dst];
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        if (tile_disabled[tile] && tile % cols >= low_x && tile % cols <= high_x &&
            tile / cols >= low_y && tile / cols <= high_y) begin
          return 0;
        end
      end
      return 1;
    endfunction

    function int unsigned pick_source();
      int unsigned tile;
      do tile = $urandom_range(tiles - 1, 0); while (tile_disabled[tile]);
      return tile;
    endfunction

    function int unsigned pick_destination(int unsigned src);
      int unsigned tile;
      do tile = $urandom_range(tiles - 1, 0); while (!pair_usable(src, tile));
      return tile;
    endfunction

    // Queue one refused or mismatched packet
    function void send_bad(int unsigned src);
      int unsigned dst = pick_destination(src);
      int unsigned kind = $urandom_range(5, 0);
      int unsigned len = $urandom_range(max_len, 2);

      // Keep to lengths when the mesh fills the coordinate range
      if (kind == 0 && cols == MAX_COLS) kind = 2;
      if (kind == 1 && rows == MAX_ROWS) kind = 3;
      case (kind)
        0: void'(send(src, $urandom_range(15, cols), $urandom_range(15, 0), len));
        1:
        void'(send(
            src, $urandom_range(cols - 1, 0), $urandom_range(15, rows), len, $urandom_range(4, 1)
        ));
        2: void'(send(src, dst % cols, dst / cols, 0, $urandom_range(3, 1)));
        3: begin
          // Fall back to length 0 when the field holds no length above the limit
          int unsigned too_long = (max_len < LEN_LIMIT) ? $urandom_range(
              LEN_LIMIT, max_len + 1
          ) : 0;
          void'(send(src, dst % cols, dst / cols, too_long, $urandom_range(20, 1)));
        end
        4: void'(send(src, dst % cols, dst / cols, len, $urandom_range(len - 1, 1)));
        default: begin
          len = $urandom_range(max_len, 1);
          void'(send(src, dst % cols, dst / cols, len, $urandom_range(len + 24, len + 1)));
        end
      endcase
    endfunction

    function void queue_uniform(int unsigned count, int unsigned bad_pct, bit inner_gaps);
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned src = pick_source();
        if (chance(bad_pct)) begin
          send_bad(src);
        end else begin
          void'(send_to(src, pick_destination(src), $urandom_range(max_len, 1), inner_gaps));
        end
      end
    endfunction

    // Draw backpressure and gaps per tile
    function void random_knobs(bit gaps, bit backpressure);
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        gap_pct[tile]       = gaps ? $urandom_range(60, 0) : 0;
        gap_max[tile]       = $urandom_range(12, 1);
        inner_gap_pct[tile] = gaps ? $urandom_range(30, 0) : 0;
        ej_ready_pct[tile]  = backpressure ? $urandom_range(100, 30) : 100;
        err_ready_pct[tile] = backpressure ? $urandom_range(100, 20) : 100;
      end
    endfunction

    function void shuffle_sources();
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        for (int index = source_queue[tile].size() - 1; index > 0; index--) begin
          int         other = $urandom_range(index, 0);
          tb_packet_t packet = source_queue[tile][index];
          source_queue[tile][index] = source_queue[tile][other];
          source_queue[tile][other] = packet;
        end
      end
    endfunction

    function int unsigned enabled_tiles();
      int unsigned count = 0;
      for (int unsigned tile = 0; tile < tiles; tile++) count += !tile_disabled[tile];
      return count;
    endfunction

    function int unsigned queued_packets();
      int unsigned count = 0;
      for (int unsigned tile = 0; tile < tiles; tile++) count += source_queue[tile].size();
      return count;
    endfunction

    function bit sources_empty();
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        if (source_queue[tile].size() != 0) return 0;
      end
      return 1;
    endfunction

    function int unsigned pending_errors();
      int unsigned count = 0;
      for (int unsigned tile = 0; tile < tiles; tile++) count += expected_err[tile].size();
      return count;
    endfunction

    function int unsigned outstanding();
      return expected.num() + pending_errors();
    endfunction

    // Predict the outcome of a packet whose first beat was just taken
    function void packet_started(int unsigned tile, tb_packet_t packet);
      err_resp_t    response;
      tb_expect_t   expect_rec;
      tb_err_meta_t meta;
      bit           refused;
      bit           open;
      response.head = packet.head;
      response.code = ERR_NONE;
      if (tile_disabled[tile]) begin
        response.code = ERR_SRC_DISABLED;
      end else if (int'(packet.head.len) < PACKET_MIN_LEN || int'(packet.head.len) > max_len) begin
        response.code = ERR_LEN_INVALID;
      end else if (int'(packet.head.dst.x) >= cols || int'(packet.head.dst.y) >= rows) begin
        response.code = ERR_DST_OUTSIDE;
      end else if (tile_disabled[tile_of(packet.head.dst)]) begin
        response.code = ERR_DST_DISABLED;
      end
      refused = (response.code != ERR_NONE);
      last_started[tile] = packet.id;

      // Leave the outcome open when an epoch under way may disable the source or destination
      open = tile_changing[tile] || (!refused && tile_changing[tile_of(packet.head.dst)]);
      meta = '{id: packet.id, codes: '0, open: open, optional: 0};
      if (refused) meta.codes[response.code] = 1'b1;
      if (open) begin
        meta.codes[tile_changing[tile]?ERR_SRC_DISABLED : ERR_DST_DISABLED] = 1'b1;
        if (!refused && tile_changing[tile_of(packet.head.dst)]) begin
          meta.codes[ERR_DST_DISABLED] = 1'b1;
        end
        open_count++;
      end

      if (refused) begin
        if (!open) refused_count++;
        if (!open) refused_at[tile]++;
      end else begin
        if (!open) accepted_count++;
        if (!open) injected_at[tile]++;
        if (!open && packet.beats != int'(packet.head.len)) mismatch_at[tile]++;
        expect_rec.src_tile = tile;
        expect_rec.dst_tile = tile_of(packet.head.dst);
        expect_rec.flits = (packet.beats < packet.head.len) ? packet.beats : int'(packet.head.len);
        expect_rec.head = packet.head;
        expect_rec.head.src = coord_of(tile);
        expect_rec.sent_head = packet.head;
        expect_rec.may_refuse = open;
        expected[packet.id] = expect_rec;
        if (packet.beats != int'(packet.head.len)) begin
          response.code                = ERR_LEN_MISMATCH;
          meta.codes[ERR_LEN_MISMATCH] = 1'b1;
        end
        meta.optional = open && response.code == ERR_NONE;
      end

      if (response.code != ERR_NONE || open) begin
        if (response.code == ERR_NONE) begin
          response.code = tile_changing[tile] ? ERR_SRC_DISABLED : ERR_DST_DISABLED;
        end
        expected_err[tile].push_back(response);
        err_meta[tile].push_back(meta);
      end
    endfunction

    // Leave open the packet that each source may hold unchecked when an epoch begins, because
    // a held head is checked against the disabled map in force when its ingress reopens
    function void open_held_heads();
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        int unsigned  id = last_started[tile];
        tb_expect_t   expect_rec;
        tb_err_meta_t meta;
        err_resp_t    response;
        if (id == 0 || !expected.exists(id) || expected[id].may_refuse) continue;
        expect_rec = expected[id];
        if (!tile_changing[tile] && !tile_changing[expect_rec.dst_tile]) continue;
        if (eject_state[expect_rec.dst_tile].open && eject_state[expect_rec.dst_tile].id == id) begin
          continue;
        end
        expected[id].may_refuse = 1'b1;
        held_open[id]           = 1'b1;
        accepted_count--;
        open_count++;
        meta = '{id: id, codes: '0, open: 1, optional: 1};
        meta.codes[tile_changing[tile]?ERR_SRC_DISABLED : ERR_DST_DISABLED] = 1'b1;
        if (tile_changing[expect_rec.dst_tile]) meta.codes[ERR_DST_DISABLED] = 1'b1;

        // Widen a length mismatch that is already due, else add an optional response
        if (err_meta[tile].size() != 0 && err_meta[tile][$].id == id) begin
          err_meta[tile][$].codes |= meta.codes;
          err_meta[tile][$].open = 1'b1;
        end else begin
          response.code = tile_changing[tile] ? ERR_SRC_DISABLED : ERR_DST_DISABLED;
          response.head = expect_rec.sent_head;
          expected_err[tile].push_back(response);
          err_meta[tile].push_back(meta);
        end
      end
    endfunction

    // Check one beat taken from an ejection port
    function void eject_beat(int unsigned tile, flit_t data, bit last);
      tb_eject_state_t state;
      tb_expect_t      expect_rec;
      head_t           head;
      state = eject_state[tile];

      if (!state.open) begin
        head  = data[31:0];
        state = '{open: 1, known: 0, id: data[63:32], beat: 0, flits: 0};
        if (delivered.exists(state.id)) begin
          fail($sformatf("tile %0d: packet %0d delivered twice", tile, state.id));
        end else if (refused_late.exists(state.id)) begin
          fail($sformatf("tile %0d: packet %0d delivered after its refusal", tile, state.id));
        end else if (!expected.exists(state.id)) begin
          fail($sformatf(
               "tile %0d: unknown packet %0d ejected, header %s", tile, state.id, head_string(head)
               ));
        end else begin
          expect_rec  = expected[state.id];
          state.known = 1;
          if (expect_rec.may_refuse) settle_delivered(expect_rec.src_tile, state.id);
          state.flits = expect_rec.flits;
          if (expect_rec.dst_tile != tile) begin
            fail($sformatf(
                 "packet %0d for tile %0d ejected at tile %0d", state.id, expect_rec.dst_tile, tile
                 ));
          end
          if (head !== expect_rec.head) begin
            fail($sformatf(
                 "tile %0d: packet %0d header %s, expected %s",
                 tile,
                 state.id,
                 head_string(
                     head
                 ),
                 head_string(
                     expect_rec.head
                 )
                 ));
          end
        end
      end

      if (state.known) begin
        for (int unsigned word = (state.beat == 0) ? 2 : 0; word < flit_w / WORD_W; word++) begin
          if (data[word*WORD_W+:WORD_W] !== pattern_word(state.id, state.beat, word)) begin
            fail($sformatf(
                 "tile %0d: packet %0d beat %0d word %0d is 0x%08h, expected 0x%08h",
                 tile,
                 state.id,
                 state.beat,
                 word,
                 data[word*WORD_W+:WORD_W],
                 pattern_word(
                     state.id, state.beat, word
                 )
                 ));
            break;
          end
        end
        if (last != (state.beat + 1 == state.flits)) begin
          fail($sformatf(
               "tile %0d: packet %0d tlast %0b on beat %0d of %0d",
               tile,
               state.id,
               last,
               state.beat + 1,
               state.flits
               ));
        end
      end

      state.beat++;
      if (last || (state.known && state.beat >= state.flits)) begin
        if (state.known) begin
          expect_rec = expected[state.id];
          expected.delete(state.id);
          delivered[state.id] = 1;
          delivered_count++;
          if (answer_requests && expect_rec.head.cls != RESPONSE_CLASS) begin
            void'(send_to(tile, expect_rec.src_tile, $urandom_range(8, 1)));
            source_queue[tile][$].head.cls = RESPONSE_CLASS;
          end
        end
        state.open = 0;
      end
      eject_state[tile] = state;
    endfunction

    // Settle a packet that an epoch left open as delivered
    function void settle_delivered(int unsigned src_tile, int unsigned id);
      expected[id].may_refuse = 1'b0;
      accepted_count++;
      open_delivered++;
      injected_at[src_tile]++;
      for (int index = 0; index < err_meta[src_tile].size(); index++) begin
        if (err_meta[src_tile][index].id != id) continue;
        if (err_meta[src_tile][index].optional) begin
          err_meta[src_tile].delete(index);
          expected_err[src_tile].delete(index);
        end else begin
          mismatch_at[src_tile]++;
          err_meta[src_tile][index].codes                   = '0;
          err_meta[src_tile][index].codes[ERR_LEN_MISMATCH] = 1'b1;
          err_meta[src_tile][index].open                    = 1'b0;
          expected_err[src_tile][index].code                = ERR_LEN_MISMATCH;
        end
        return;
      end
    endfunction

    function bit response_matches(int unsigned tile, int unsigned index, err_resp_t response);
      return response.head === expected_err[tile][index].head &&
          err_meta[tile][index].codes[response.code] === 1'b1;
    endfunction

    // Check an error response against the oldest one due. Open entries before the match
    // belong to packets that were not refused, so those packets must be delivered.
    function void error_response(int unsigned tile, err_resp_t response);
      err_resp_t    due;
      tb_err_meta_t meta;
      int           match = -1;
      err_count++;
      if (stuck_open[tile] && response.code == ERR_SRC_DISABLED && response.head === stuck_head[tile])
      begin
        return;
      end
      for (int index = 0; index < expected_err[tile].size(); index++) begin
        if (response_matches(tile, index, response)) begin
          match = index;
          break;
        end
        if (!err_meta[tile][index].optional) break;
      end
      if (match < 0) begin
        if (expected_err[tile].size() == 0) begin
          fail($sformatf(
               "tile %0d: unexpected error response %s, header %s",
               tile,
               code_name(
                   response.code
               ),
               head_string(
                   response.head
               )
               ));
          return;
        end
        due  = expected_err[tile].pop_front();
        meta = err_meta[tile].pop_front();
        fail($sformatf(
             "tile %0d: error response %s header %s, expected %s header %s",
             tile,
             code_name(
                 response.code
             ),
             head_string(
                 response.head
             ),
             code_name(
                 due.code
             ),
             head_string(
                 due.head
             )
             ));
        return;
      end

      // Settle the open entries passed over, then the matched one
      for (int index = 0; index < match; index++) begin
        meta = err_meta[tile].pop_front();
        void'(expected_err[tile].pop_front());
        if (meta.open && expected.exists(meta.id) && expected[meta.id].may_refuse) begin
          expected[meta.id].may_refuse = 1'b0;
          accepted_count++;
          open_delivered++;
          injected_at[tile]++;
        end
      end
      meta = err_meta[tile].pop_front();
      void'(expected_err[tile].pop_front());
      if (!meta.open) return;
      if (!expected.exists(meta.id)) begin
        refused_count++;
        refused_at[tile]++;
      end else if (response.code == ERR_LEN_MISMATCH) begin
        expected[meta.id].may_refuse = 1'b0;
        accepted_count++;
        open_delivered++;
        injected_at[tile]++;
        mismatch_at[tile]++;
      end else begin
        expected.delete(meta.id);
        refused_late[meta.id] = 1'b1;
        refused_count++;
        refused_at[tile]++;
        open_refused++;
        if (held_open.exists(meta.id)) held_refused++;
      end
    endfunction

    // Report whether an open packet ended refused
    function bit was_refused(int unsigned id);
      return refused_late.exists(id);
    endfunction

    // Drop everything in flight, as a reset of the block does
    function void forget();
      for (int unsigned tile = 0; tile < MAX_TILES; tile++) begin
        source_queue[tile].delete();
        expected_err[tile].delete();
        err_meta[tile].delete();
        last_started[tile] = 0;
        stuck_open[tile]   = 0;
        eject_state[tile]  = '{open: 0, known: 0, id: 0, beat: 0, flits: 0};
      end
      expected.delete();
      refused_late.delete();
      held_open.delete();
    endfunction

    function void report_outstanding();
      int unsigned shown = 0;
      foreach (expected[id]) begin
        if (shown++ < 10) begin
          $display("  outstanding packet %0d from tile %0d to tile %0d, %0d flits", id,
                   expected[id].src_tile, expected[id].dst_tile, expected[id].flits);
        end
      end
      for (int unsigned tile = 0; tile < tiles; tile++) begin
        for (int index = 0; index < expected_err[tile].size(); index++) begin
          if (shown++ < 20) begin
            $display("  outstanding error response at tile %0d: %s header %s", tile, code_name(
                     expected_err[tile][index].code), head_string(expected_err[tile][index].head));
          end
        end
        if (source_queue[tile].size() != 0) begin
          $display("  tile %0d still has %0d packets to send", tile, source_queue[tile].size());
        end
      end
    endfunction
  endclass

  tb_env env;

endpackage
