// Tile models of one mesh position

module tb_tile
  import bk_pkg::*;
  import tb_noc_pkg::*;
#(
  parameter int unsigned TILE   = 0,
  parameter int unsigned FLIT_W = 64
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  output logic                   inj_tvalid_o,
  input  logic                   inj_tready_i,
  output logic      [FLIT_W-1:0] inj_tdata_o,
  output logic                   inj_tlast_o,
  input  logic                   ej_tvalid_i,
  output logic                   ej_tready_o,
  input  logic      [FLIT_W-1:0] ej_tdata_i,
  input  logic                   ej_tlast_i,
  input  logic                   err_valid_i,
  output logic                   err_ready_o,
  input  err_resp_t              err_data_i,
  input  logic                   retire_req_i,
  input  logic                   retire_ack_i,
  output logic                   busy_o
);

  tb_packet_t               packet_q;
  logic                     sending_q;
  logic                     stuck_q;
  int unsigned              beat_q;
  int unsigned              stall_beats;
  int unsigned              gap_q;

  logic                     ej_stall_q;
  logic        [FLIT_W-1:0] ej_data_q;
  logic                     ej_last_q;
  logic                     err_stall_q;
  err_resp_t                err_data_q;

  assign busy_o = (sending_q || inj_tvalid_o) && !stuck_q;

  // Trace one tile's ports with +TILE_TRACE=N
  int unsigned trace_tile;
  bit          trace;

  initial begin
    trace = $value$plusargs("TILE_TRACE=%d", trace_tile) && trace_tile == TILE;
  end

  always @(posedge clk_i) begin
    if (trace && rst_ni) begin
      $display("cycle %0d tile %0d: inj %0b%0b last %0b head 0x%08h | %s", env.cycle, TILE,
               inj_tvalid_o, inj_tready_i, inj_tlast_o, inj_tdata_o[31:0],
               $sformatf("ej %0b%0b last %0b | err %0b%0b code %0d", ej_tvalid_i, ej_tready_o,
                         ej_tlast_i, err_valid_i, err_ready_o, err_data_i.code));
    end
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Drive the injection stream
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_tvalid_o <= 1'b0;
      inj_tdata_o  <= '0;
      inj_tlast_o  <= 1'b0;
      sending_q    <= 1'b0;
      stuck_q      <= 1'b0;
      beat_q       <= 0;
      gap_q        <= 0;
    end else begin
      tb_packet_t  packet;
      logic        sending;
      int unsigned beat;
      int unsigned gap;
      logic        offer;
      packet  = packet_q;
      sending = sending_q;
      beat    = beat_q;
      gap     = gap_q;
      offer   = inj_tvalid_o;

      // Offer one packet without tlast forever, unseen by the scoreboard
      stuck_q <= env.stuck_open[TILE];
      if (env.stuck_open[TILE]) begin
        tb_packet_t stuck;
        stuck.id         = 0;
        stuck.head       = env.stuck_head[TILE];
        stuck.beats      = 0;
        stuck.inner_gaps = 0;
        if (inj_tvalid_o && inj_tready_i) beat++;
        inj_tvalid_o <= 1'b1;
        inj_tlast_o  <= 1'b0;
        inj_tdata_o  <= FLIT_W'(beat_data(stuck, beat));
        beat_q       <= beat;
        sending_q    <= 1'b0;
      end else begin

        // Count beats only within one stall of the error channel
        if (!(err_valid_i && !err_ready_o)) begin
          stall_beats = 0;
        end

        // Retire the beat just taken
        if (inj_tvalid_o && inj_tready_i) begin
          // One further beat may enter after a response falls due behind a full channel
          if (env.check_err_stall && err_valid_i && !err_ready_o &&
            env.expected_err[TILE].size() >= 2) begin
            stall_beats++;
            if (stall_beats > 1) begin
              env.fail($sformatf(
                       "tile %0d: %0d beats taken while the error channel is full and %s",
                       TILE,
                       stall_beats,
                       "another response is due"
                       ));
            end
          end
          if (beat == 0) env.packet_started(TILE, packet);
          beat++;
          offer = 1'b0;
          if (inj_tlast_o) begin
            sending = 1'b0;
            gap     = chance(env.gap_pct[TILE]) ? $urandom_range(env.gap_max[TILE], 1) : 0;
          end
        end

        // Pick the next packet
        if (!offer && !sending) begin
          if (gap != 0) begin
            gap--;
          end else if (env.source_queue[TILE].size() != 0) begin
            packet  = env.source_queue[TILE].pop_front();
            sending = 1'b1;
            beat    = 0;
          end
        end

        // Offer the next beat unless a gap is drawn
        if (!offer && sending) begin
          offer = (beat == 0) || !packet.inner_gaps || !chance(env.inner_gap_pct[TILE]);
        end

        if (offer) begin
          inj_tdata_o <= FLIT_W'(beat_data(packet, beat));
          inj_tlast_o <= (beat + 1 == packet.beats);
        end
        inj_tvalid_o <= offer;
        packet_q     <= packet;
        sending_q    <= sending;
        beat_q       <= beat;
        gap_q        <= gap;
      end
    end
  end

  // Take and check ejected beats
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ej_tready_o <= 1'b0;
      ej_stall_q  <= 1'b0;
      ej_data_q   <= '0;
      ej_last_q   <= 1'b0;
    end else begin
      if (ej_stall_q &&
          !(ej_tvalid_i && ej_data_q === ej_tdata_i && ej_last_q === ej_tlast_i)) begin
        env.fail($sformatf("tile %0d: ejection beat changed or withdrawn while stalled", TILE));
      end
      if (ej_tvalid_i && ej_tready_o) begin
        env.eject_beat(TILE, flit_t'(ej_tdata_i), ej_tlast_i);
      end
      ej_stall_q  <= ej_tvalid_i && !ej_tready_o;
      ej_data_q   <= ej_tdata_i;
      ej_last_q   <= ej_tlast_i;
      ej_tready_o <= chance(env.ej_ready_pct[TILE]);
    end
  end

  // Take and check error responses
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_ready_o <= 1'b0;
      err_stall_q <= 1'b0;
      err_data_q  <= '0;
    end else begin
      if (err_stall_q && !(err_valid_i && err_data_q === err_data_i)) begin
        env.fail($sformatf("tile %0d: error response changed or withdrawn while stalled", TILE));
      end
      if (err_valid_i && err_ready_o) begin
        env.error_response(TILE, err_data_i);
      end
      err_stall_q <= err_valid_i && !err_ready_o;
      err_data_q  <= err_data_i;
      err_ready_o <= chance(env.err_ready_pct[TILE]);
    end
  end

  // Check the retirement handshake: the request is held until its acknowledge, and the
  // acknowledge answers a request and stays high until reset
  property request_held;
    @(posedge clk_i) disable iff (!rst_ni) retire_req_i && !retire_ack_i |=> retire_req_i;
  endproperty

  property ack_answers_request;
    @(posedge clk_i) disable iff (!rst_ni) $rose(
        retire_ack_i
    ) |-> retire_req_i;
  endproperty

  property ack_held;
    @(posedge clk_i) disable iff (!rst_ni) retire_ack_i |=> retire_ack_i;
  endproperty

  a_request_held :
  assert property (request_held)
  else env.fail($sformatf("tile %0d: retire_req dropped before its acknowledge", TILE));

  a_ack_answers_request :
  assert property (ack_answers_request)
  else env.fail($sformatf("tile %0d: retire_ack rose without a request", TILE));

  a_ack_held :
  assert property (ack_held)
  else env.fail($sformatf("tile %0d: retire_ack fell before reset", TILE));

endmodule
