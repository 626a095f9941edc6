// NI target response packetizer

module bk_ni_tgt_pack
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned DATA_W          = 256,
  parameter  int unsigned FLIT_W          = 288,
  parameter  int unsigned TGT_SLOTS       = 16,
  parameter  int unsigned TGT_READ_BLOCKS = 4,
  localparam int unsigned BLOCK_IDX_W     = $clog2(TGT_READ_BLOCKS),
  localparam int unsigned RAM_W           = DATA_W + AXI_RESP_W,
  localparam int unsigned RAM_ADDR_W      = BLOCK_IDX_W + BEAT_W
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  input  coord_t                                       coord_i,
  // Answers due per slot
  input  logic      [  TGT_SLOTS-1:0]                  read_due_i,
  input  logic      [  TGT_SLOTS-1:0]                  write_due_i,
  input  ni_tag_t   [  TGT_SLOTS-1:0]                  tag_i,
  input  coord_t    [  TGT_SLOTS-1:0]                  src_i,
  input  logic      [  TGT_SLOTS-1:0][     BEAT_W-1:0] beats_i,
  input  logic      [  TGT_SLOTS-1:0][       BEAT_W:0] keep_i,
  input  logic      [  TGT_SLOTS-1:0]                  has_block_i,
  input  logic      [  TGT_SLOTS-1:0][BLOCK_IDX_W-1:0] block_i,
  input  axi_resp_e [  TGT_SLOTS-1:0]                  bresp_i,
  output logic      [  TGT_SLOTS-1:0]                  pick_o,
  // Staging block handed back once its last beat has been read
  output logic                                         release_o,
  output logic      [BLOCK_IDX_W-1:0]                  release_block_o,
  output logic                                         block_held_o,
  // Answers in isolation, without a slot
  input  logic                                         iso_valid_i,
  input  ni_tag_t                                      iso_tag_i,
  input  coord_t                                       iso_src_i,
  input  logic      [     BEAT_W-1:0]                  iso_beats_i,
  output logic                                         iso_pop_o,
  // Staging RAM read port
  output logic                                         ram_re_o,
  output logic      [ RAM_ADDR_W-1:0]                  ram_raddr_o,
  input  logic      [      RAM_W-1:0]                  ram_rdata_i,
  // Response injection
  output logic                                         rsp_inj_tvalid_o,
  input  logic                                         rsp_inj_tready_i,
  output logic      [     FLIT_W-1:0]                  rsp_inj_tdata_o,
  output logic                                         rsp_inj_tlast_o,
  output logic                                         busy_o
);

  localparam int unsigned COUNT_W = BEAT_W + 1;
  localparam int unsigned REQUESTERS = TGT_SLOTS + 1;
  localparam int unsigned ISO = TGT_SLOTS;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SHORT_W = HEAD_W + AXI_RESP_W;

  // What an output flit is made of
  typedef enum logic [1:0] {
    FLIT_SHORT = 2'd0,
    FLIT_RAM   = 2'd1,
    FLIT_ERROR = 2'd2
  } flit_src_e;

  typedef logic [REQUESTERS-1:0] request_t;

  // Round robin: first requester above the last grant, else the lowest one
  function automatic request_t rr_grant(input request_t request, input request_t last);
    request_t above;
    request_t result;
    logic     seen;
    logic     found;
    seen  = 1'b0;
    above = '0;
    for (int i = 0; i < REQUESTERS; i++) begin
      above[i] = seen;
      seen     = seen | last[i];
    end
    result = '0;
    found  = 1'b0;
    for (int i = 0; i < REQUESTERS; i++) begin
      if (!found && request[i] && above[i]) begin
        result[i] = 1'b1;
        found     = 1'b1;
      end
    end
    for (int i = 0; i < REQUESTERS; i++) begin
      if (!found && request[i]) begin
        result[i] = 1'b1;
        found     = 1'b1;
      end
    end
    return result;
  endfunction

  // Requesters of each class, the isolation answer on top
  request_t read_request;
  request_t write_request;
  request_t read_grant;
  request_t write_grant;
  request_t grant;
  request_t last_read_q;
  request_t last_write_q;
  logic     last_was_write_q;
  logic     pick_write;
  logic     pick_any;

  assign read_request  = {iso_valid_i && iso_tag_i.kind == KIND_READ, read_due_i};
  assign write_request = {iso_valid_i && iso_tag_i.kind == KIND_WRITE, write_due_i};
  assign read_grant    = rr_grant(read_request, last_read_q);
  assign write_grant   = rr_grant(write_request, last_write_q);

  // Alternate the classes at packet boundaries
  always_comb begin
    if (|read_request && |write_request) begin
      pick_write = !last_was_write_q;
    end else begin
      pick_write = |write_request;
    end
  end

  assign grant = pick_write ? write_grant : read_grant;

  // Select the picked answer
  ni_tag_t                     pick_tag;
  coord_t                      pick_src;
  logic      [     BEAT_W-1:0] pick_beats;
  logic      [    COUNT_W-1:0] pick_keep;
  logic                        pick_has_block;
  logic      [BLOCK_IDX_W-1:0] pick_block;
  axi_resp_e                   pick_bresp;

  always_comb begin
    pick_tag       = '0;
    pick_src       = '0;
    pick_beats     = '0;
    pick_keep      = '0;
    pick_has_block = 1'b0;
    pick_block     = '0;
    pick_bresp     = RESP_OKAY;
    for (int s = 0; s < TGT_SLOTS; s++) begin
      if (grant[s]) begin
        pick_tag       = tag_i[s];
        pick_src       = src_i[s];
        pick_beats     = beats_i[s];
        pick_keep      = keep_i[s];
        pick_has_block = has_block_i[s];
        pick_block     = block_i[s];
        pick_bresp     = bresp_i[s];
      end
    end
    if (grant[ISO]) begin
      pick_tag   = iso_tag_i;
      pick_src   = iso_src_i;
      pick_beats = iso_beats_i;
      pick_bresp = RESP_SLVERR;
    end
  end

  // Generator state of the packet being emitted
  logic                                     gen_active_q;
  logic      [     COUNT_W-1:0]             gen_index_q;
  logic      [     COUNT_W-1:0]             gen_last_q;
  logic      [     COUNT_W-1:0]             gen_keep_q;
  logic                                     gen_has_block_q;
  logic      [ BLOCK_IDX_W-1:0]             gen_block_q;
  logic      [     SHORT_W-1:0]             gen_short_q;

  // Output FIFO and the stage in front of it, which waits out the RAM read
  logic                                     p1_valid_q;
  flit_src_e                                p1_src_q;
  logic      [     SHORT_W-1:0]             p1_short_q;
  logic                                     p1_last_q;

  logic      [FIFO_COUNT_W-1:0]             fifo_count_q;
  logic      [  FIFO_DEPTH-1:0][FLIT_W-1:0] fifo_data_q;
  logic      [  FIFO_DEPTH-1:0]             fifo_last_q;

  logic                                     pop;
  logic                                     room;
  logic                                     gen_emit;
  logic                                     gen_at_last;
  logic                                     gen_free;
  logic                                     load;
  logic                                     head_now;
  logic      [     SHORT_W-1:0]             pick_short;
  logic      [     COUNT_W-1:0]             pick_last;
  logic                                     emit;
  logic                                     emit_last;
  flit_src_e                                emit_src;
  logic      [     SHORT_W-1:0]             emit_short;
  logic                                     p1_load;
  logic                                     direct_push;
  logic                                     fifo_push;
  logic      [      FLIT_W-1:0]             push_data;
  logic                                     push_last;

  assign pop  = rsp_inj_tvalid_o && rsp_inj_tready_i;
  assign room = 32'(fifo_count_q) + 32'(p1_valid_q) - 32'(pop) <= 1;

  // Form the header of the picked answer
  always_comb begin
    if (pick_write) begin
      pick_short = {pick_bresp, tag_head(pick_src, coord_i, pick_tag, LEN_W'(1))};
      pick_last  = '0;
    end else begin
      pick_short = {
        AXI_RESP_W'(0), tag_head(pick_src, coord_i, pick_tag, LEN_W'(pick_beats) + LEN_W'(2))
      };
      pick_last = COUNT_W'(pick_beats) + COUNT_W'(1);
    end
  end

  // Pick the next answer as the current packet emits its last flit
  assign gen_emit    = gen_active_q && room;
  assign gen_at_last = gen_index_q == gen_last_q;
  assign gen_free    = !gen_active_q || (gen_emit && gen_at_last);
  assign pick_any    = |read_request || |write_request;
  assign load        = gen_free && pick_any;

  assign pick_o      = load ? grant[TGT_SLOTS-1:0] : '0;
  assign iso_pop_o   = load && grant[ISO];

  // Send the header in the pick cycle when the generator is idle, to save a cycle of latency
  assign head_now    = load && !gen_active_q && room;

  // Select the flit emitted this cycle
  always_comb begin
    emit       = gen_emit || head_now;
    emit_short = gen_short_q;
    emit_last  = gen_at_last;
    if (!gen_active_q) begin
      emit_src   = FLIT_SHORT;
      emit_short = pick_short;
      emit_last  = pick_last == '0;
    end else if (gen_index_q == '0) begin
      emit_src = FLIT_SHORT;
    end else if (gen_index_q <= gen_keep_q) begin
      emit_src = FLIT_RAM;
    end else begin
      emit_src = FLIT_ERROR;
    end
  end

  // Read the staging RAM one cycle ahead of the FIFO
  assign ram_re_o        = gen_emit && emit_src == FLIT_RAM;
  assign ram_raddr_o     = {gen_block_q, BEAT_W'(gen_index_q - COUNT_W'(1))};

  // Free the block with the packet's last flit, whose RAM read is under way
  assign release_o       = gen_emit && gen_at_last && gen_has_block_q;
  assign release_block_o = gen_block_q;
  assign block_held_o    = gen_active_q && gen_has_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q     <= 1'b0;
      gen_index_q      <= '0;
      gen_last_q       <= '0;
      gen_keep_q       <= '0;
      gen_has_block_q  <= 1'b0;
      gen_block_q      <= '0;
      gen_short_q      <= '0;
      last_read_q      <= '0;
      last_write_q     <= '0;
      last_was_write_q <= 1'b0;
    end else begin
      if (load) begin
        gen_active_q     <= !(head_now && pick_last == '0);
        gen_index_q      <= head_now ? COUNT_W'(1) : '0;
        gen_last_q       <= pick_last;
        gen_keep_q       <= grant[ISO] ? '0 : pick_keep;
        gen_has_block_q  <= pick_has_block && !pick_write;
        gen_block_q      <= pick_block;
        gen_short_q      <= pick_short;
        last_was_write_q <= pick_write;
        if (pick_write) begin
          last_write_q <= grant;
        end else begin
          last_read_q <= grant;
        end
      end else if (gen_emit && gen_at_last) begin
        gen_active_q <= 1'b0;
      end else if (gen_emit) begin
        gen_index_q <= gen_index_q + COUNT_W'(1);
      end
    end
  end

  // Hold a RAM flit, or a flit queued behind one, for a cycle
  assign p1_load     = emit && (emit_src == FLIT_RAM || p1_valid_q);
  assign direct_push = emit && emit_src != FLIT_RAM && !p1_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_src_q   <= FLIT_SHORT;
      p1_short_q <= '0;
      p1_last_q  <= 1'b0;
    end else begin
      p1_valid_q <= p1_load;
      if (p1_load) begin
        p1_src_q   <= emit_src;
        p1_short_q <= emit_short;
        p1_last_q  <= emit_last;
      end
    end
  end

  // Form the flit entering the FIFO
  function automatic logic [FLIT_W-1:0] form_flit(
      input flit_src_e src, input logic [SHORT_W-1:0] short, input logic [RAM_W-1:0] word);
    unique case (src)
      FLIT_RAM:   return FLIT_W'(word);
      FLIT_ERROR: return FLIT_W'({RESP_SLVERR, DATA_W'(0)});
      default:    return FLIT_W'(short);
    endcase
  endfunction

  always_comb begin
    if (p1_valid_q) begin
      push_data = form_flit(p1_src_q, p1_short_q, ram_rdata_i);
      push_last = p1_last_q;
    end else begin
      push_data = form_flit(emit_src, emit_short, ram_rdata_i);
      push_last = emit_last;
    end
  end

  assign fifo_push = p1_valid_q || direct_push;

  // Output FIFO, entry 0 at the port
  logic [FIFO_COUNT_W-1:0] fifo_count_d;
  logic [FIFO_COUNT_W-1:0] fifo_write_at;

  assign fifo_count_d  = fifo_count_q - FIFO_COUNT_W'(pop) + FIFO_COUNT_W'(fifo_push);
  assign fifo_write_at = fifo_count_q - FIFO_COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q <= '0;
      fifo_last_q  <= '0;
    end else begin
      fifo_count_q <= fifo_count_d;
      for (int i = 0; i < FIFO_DEPTH; i++) begin
        if (fifo_push && 32'(fifo_write_at) == i) begin
          fifo_last_q[i] <= push_last;
        end else if (pop && i < FIFO_DEPTH - 1) begin
          fifo_last_q[i] <= fifo_last_q[i+1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (fifo_push && 32'(fifo_write_at) == i) begin
        fifo_data_q[i] <= push_data;
      end else if (pop && i < FIFO_DEPTH - 1) begin
        fifo_data_q[i] <= fifo_data_q[i+1];
      end
    end
  end

  assign rsp_inj_tvalid_o = fifo_count_q != '0;
  assign rsp_inj_tdata_o  = fifo_data_q[0];
  assign rsp_inj_tlast_o  = fifo_last_q[0];

  assign busy_o           = gen_active_q || p1_valid_q || fifo_count_q != '0;

  // Keep last cycle's values for the assertions. These copies have no reset,
  // so each one equals $past of its signal in every cycle.
  logic [FLIT_W-1:0] past_tdata_q;
  logic              past_tlast_q;

  always_ff @(posedge clk_i) begin
    past_tdata_q <= rsp_inj_tdata_o;
    past_tlast_q <= rsp_inj_tlast_o;
  end

  // Assertions
  a_inj_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_inj_tvalid_o && !rsp_inj_tready_i |=> rsp_inj_tvalid_o && rsp_inj_tdata_o === past_tdata_q
                                          && rsp_inj_tlast_o === past_tlast_q)
  else $error("bk_ni_tgt_pack: response flit withdrawn or changed before it was taken");

  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(fifo_count_q) + 32'(p1_valid_q) <= FIFO_DEPTH)
  else $error("bk_ni_tgt_pack: output FIFO and RAM stage hold more than the FIFO depth");

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> $onehot(grant))
  else $error("bk_ni_tgt_pack: pick without exactly one grant");

  a_keep_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load && !pick_write && !grant[ISO] |-> pick_keep <= COUNT_W'(pick_beats) + COUNT_W'(1))
  else $error("bk_ni_tgt_pack: more staged beats than the chunk has");

endmodule
