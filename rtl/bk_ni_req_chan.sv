// NI request channel stages

module bk_ni_req_chan
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned COLS       = 12,
  parameter  int unsigned ROWS       = 8,
  parameter  int unsigned ADDR_W     = 40,
  parameter  int unsigned ID_W       = 6,
  parameter  int unsigned TILE_SHIFT = 28,
  parameter  int unsigned NI_SLOTS   = 16,
  parameter  ni_kind_e    KIND       = KIND_READ,
  localparam int unsigned PAGE_SHIFT = 12,
  localparam int unsigned PAGE_W     = (TILE_SHIFT > PAGE_SHIFT) ? TILE_SHIFT - PAGE_SHIFT : 1,
  localparam int unsigned SLOT_IDX_W = (NI_SLOTS > 1) ? $clog2(NI_SLOTS) : 1
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  // AXI4 address channel
  input  logic                                          valid_i,
  output logic                                          ready_o,
  input  logic       [        ID_W-1:0]                 id_i,
  input  logic       [      ADDR_W-1:0]                 addr_i,
  input  logic       [   AXI_LEN_W-1:0]                 len_i,
  input  logic       [  AXI_SIZE_W-1:0]                 size_i,
  input  logic       [ AXI_BURST_W-1:0]                 burst_i,
  input  logic                                          lock_i,
  input  logic       [ AXI_CACHE_W-1:0]                 cache_i,
  input  logic       [  AXI_PROT_W-1:0]                 prot_i,
  input  logic       [   AXI_QOS_W-1:0]                 qos_i,
  input  logic       [AXI_REGION_W-1:0]                 region_i,
  // Copies of the busy slots
  input  logic       [    NI_SLOTS-1:0]                 slot_busy_i,
  input  ni_kind_e   [    NI_SLOTS-1:0]                 slot_kind_i,
  input  logic       [    NI_SLOTS-1:0][      ID_W-1:0] slot_id_i,
  input  coord_t     [    NI_SLOTS-1:0]                 slot_dst_i,
  input  logic       [    NI_SLOTS-1:0]                 slot_mesh_i,
  input  logic       [    NI_SLOTS-1:0]                 slot_mod_i,
  input  logic       [    NI_SLOTS-1:0][    PAGE_W-1:0] slot_page_i,
  input  logic       [    NI_SLOTS-1:0][PAGE_SHIFT-1:0] slot_first_i,
  input  logic       [    NI_SLOTS-1:0][PAGE_SHIFT-1:0] slot_last_i,
  // Allocation of the checked request
  input  logic                                          take_i,
  input  logic       [  SLOT_IDX_W-1:0]                 take_slot_i,
  input  logic                                          take_local_i,
  // Checked request
  output logic                                          req_valid_o,
  output logic                                          req_blocked_o,
  output logic       [        ID_W-1:0]                 req_id_o,
  output logic       [      ADDR_W-1:0]                 req_addr_o,
  output logic       [   AXI_LEN_W-1:0]                 req_len_o,
  output logic       [  AXI_SIZE_W-1:0]                 req_size_o,
  output axi_burst_e                                    req_burst_o,
  output logic                                          req_lock_o,
  output logic       [ AXI_CACHE_W-1:0]                 req_cache_o,
  output logic       [  AXI_PROT_W-1:0]                 req_prot_o,
  output logic       [   AXI_QOS_W-1:0]                 req_qos_o,
  output logic       [AXI_REGION_W-1:0]                 req_region_o,
  output coord_t                                        req_dst_o,
  output logic                                          req_decerr_o,
  output logic                                          req_mod_o,
  output logic       [      PAGE_W-1:0]                 req_page_o,
  output logic       [  PAGE_SHIFT-1:0]                 req_first_o,
  output logic       [  PAGE_SHIFT-1:0]                 req_last_o,
  output logic       [       CHUNK_W:0]                 req_chunks_o,
  output logic                                          req_rule3_o,
  output logic                                          idle_o
);

  localparam int unsigned SPAN_W = PAGE_SHIFT + 4;
  localparam int unsigned SKID_DEPTH = 2;
  localparam logic [PAGE_SHIFT-1:0] PAGE_LAST = '1;

  typedef struct packed {
    coord_t                dst;
    logic                  decerr;
    logic [PAGE_W-1:0]     page;
    logic [PAGE_SHIFT-1:0] first;
    logic [PAGE_SHIFT-1:0] last;
    logic [CHUNK_W:0]      chunks;
  } decoded_t;

  typedef struct packed {
    logic [ID_W-1:0]         id;
    logic [ADDR_W-1:0]       addr;
    logic [AXI_LEN_W-1:0]    len;
    logic [AXI_SIZE_W-1:0]   size;
    axi_burst_e              burst;
    logic                    lock;
    logic [AXI_CACHE_W-1:0]  cache;
    logic [AXI_PROT_W-1:0]   prot;
    logic [AXI_QOS_W-1:0]    qos;
    logic [AXI_REGION_W-1:0] region;
  } axi_req_t;

  // Input registers, two deep so that READY comes from a flop at full rate.
  // The decode and the byte range are found on the way in, which keeps their
  // adder out of the ordering check.
  axi_req_t [SKID_DEPTH-1:0] skid_q;
  decoded_t [SKID_DEPTH-1:0] skid_decoded_q;
  decoded_t                  decoded;
  decoded_t                  front_decoded;
  logic     [           1:0] count_q;
  logic     [           1:0] count_d;
  logic                      ready_q;
  logic                      push;
  logic                      move;
  axi_req_t                  incoming;
  axi_req_t                  front;

  assign incoming = '{
          id: id_i,
          addr: addr_i,
          len: len_i,
          size: size_i,
          burst: axi_burst_e'(burst_i),
          lock: lock_i,
          cache: cache_i,
          prot: prot_i,
          qos: qos_i,
          region: region_i
      };

  assign push = valid_i && ready_q;
  assign front = skid_q[0];
  assign front_decoded = skid_decoded_q[0];

  always_comb begin
    count_d = count_q;
    if (push && !move) begin
      count_d = count_q + 2'd1;
    end else if (move && !push) begin
      count_d = count_q - 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      count_q <= count_d;
      ready_q <= count_d < 2'(SKID_DEPTH);
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      skid_q[0]         <= (count_q == 2'd2) ? skid_q[1] : incoming;
      skid_decoded_q[0] <= (count_q == 2'd2) ? skid_decoded_q[1] : decoded;
      if (push) begin
        skid_q[1]         <= incoming;
        skid_decoded_q[1] <= decoded;
      end
    end else if (push) begin
      if (count_q == 2'd0) begin
        skid_q[0]         <= incoming;
        skid_decoded_q[0] <= decoded;
      end else begin
        skid_q[1]         <= incoming;
        skid_decoded_q[1] <= decoded;
      end
    end
  end

  assign ready_o = ready_q;

  // Decode the destination tile
  logic high_bits;

  assign decoded.dst.x = incoming.addr[TILE_SHIFT+:COORD_W];
  assign decoded.dst.y = incoming.addr[TILE_SHIFT+COORD_W+:COORD_W];

  if (ADDR_W > TILE_SHIFT + 2 * COORD_W) begin : g_high
    assign high_bits = |incoming.addr[ADDR_W-1:TILE_SHIFT+2*COORD_W];
  end else begin : g_no_high
    assign high_bits = 1'b0;
  end

  assign decoded.decerr = high_bits || 32'(decoded.dst.x) >= COLS || 32'(decoded.dst.y) >= ROWS;

  // Find the byte range within the 4 KB page
  logic [PAGE_SHIFT-1:0] offset;
  logic [PAGE_SHIFT-1:0] size_mask;
  logic [PAGE_SHIFT-1:0] aligned;
  logic [    SPAN_W-1:0] span;
  logic [    SPAN_W-1:0] incr_last;
  logic [    SPAN_W-1:0] wrap_mask;

  assign offset    = incoming.addr[PAGE_SHIFT-1:0];
  assign size_mask = (PAGE_SHIFT'(1) << incoming.size) - PAGE_SHIFT'(1);
  assign aligned   = offset & ~size_mask;
  assign span      = SPAN_W'(incoming.len) << incoming.size;
  assign incr_last = (SPAN_W'(aligned) + span) | SPAN_W'(size_mask);
  assign wrap_mask = span | SPAN_W'(size_mask);

  // A range that runs past the page belongs to an illegal burst, so the check
  // clamps it to the page end and keeps the request ordered.
  always_comb begin
    unique case (incoming.burst)
      BURST_FIXED: begin
        decoded.first = aligned;
        decoded.last  = offset | size_mask;
      end
      BURST_WRAP: begin
        if (wrap_mask > SPAN_W'(PAGE_LAST)) begin
          decoded.first = '0;
          decoded.last  = PAGE_LAST;
        end else begin
          decoded.first = offset & ~wrap_mask[PAGE_SHIFT-1:0];
          decoded.last  = offset | wrap_mask[PAGE_SHIFT-1:0];
        end
      end
      default: begin
        decoded.first = aligned;
        decoded.last  = (incr_last > SPAN_W'(PAGE_LAST)) ? PAGE_LAST : incr_last[PAGE_SHIFT-1:0];
      end
    endcase
  end

  if (TILE_SHIFT > PAGE_SHIFT) begin : g_page
    assign decoded.page = incoming.addr[TILE_SHIFT-1:PAGE_SHIFT];
  end else begin : g_one_page
    assign decoded.page = '0;
  end

  // Split into chunks
  logic whole;

  assign whole          = (incoming.burst == BURST_FIXED || incoming.burst == BURST_WRAP ||
                           incoming.lock) && incoming.len < AXI_LEN_W'(CHUNK_BEATS);
  assign decoded.chunks = whole ? (CHUNK_W + 1)'(1) :
      (CHUNK_W + 1)'(incoming.len[AXI_LEN_W-1:BEAT_W]) + (CHUNK_W + 1)'(1);

  // Check stage inputs
  coord_t                  front_dst;
  logic                    front_decerr;
  logic   [    PAGE_W-1:0] front_page;
  logic   [PAGE_SHIFT-1:0] front_first;
  logic   [PAGE_SHIFT-1:0] front_last;
  logic                    front_mod;

  assign front_dst    = front_decoded.dst;
  assign front_decerr = front_decoded.decerr;
  assign front_page   = front_decoded.page;
  assign front_first  = front_decoded.first;
  assign front_last   = front_decoded.last;
  assign front_mod    = front.cache[1];

  // Stage B, the request under check
  axi_req_t                  req_q;
  logic                      valid_q;
  coord_t                    dst_q;
  logic                      decerr_q;
  logic                      mod_q;
  logic     [    PAGE_W-1:0] page_q;
  logic     [PAGE_SHIFT-1:0] first_q;
  logic     [PAGE_SHIFT-1:0] last_q;
  logic     [     CHUNK_W:0] chunks_q;
  logic     [  NI_SLOTS-1:0] conflict_q;
  logic     [  NI_SLOTS-1:0] conflict_d;

  assign move = count_q != '0 && (!valid_q || take_i);

  // Compare with every busy slot of this channel, and with the request that
  // leaves stage B in this cycle, whose slot is not busy yet
  logic [NI_SLOTS-1:0] conflict_new;
  logic                order_b;

  assign order_b = take_i && !take_local_i && !decerr_q && req_q.id == front.id &&
      dst_q == front_dst && (!front_mod || !mod_q ||
      (page_q == front_page && first_q <= front_last && front_first <= last_q));

  always_comb begin
    for (int unsigned slot = 0; slot < NI_SLOTS; slot++) begin
      conflict_new[slot] = slot_busy_i[slot] && slot_kind_i[slot] == KIND && slot_mesh_i[slot] &&
          slot_id_i[slot] == front.id && slot_dst_i[slot] == front_dst &&
          (!front_mod || !slot_mod_i[slot] || (slot_page_i[slot] == front_page &&
          slot_first_i[slot] <= front_last && front_first <= slot_last_i[slot]));
    end
    if (order_b) begin
      conflict_new[take_slot_i] = 1'b1;
    end
    if (front_decerr) begin
      conflict_new = '0;
    end
  end

  // Drop a slot from the conflicts once it is freed
  assign conflict_d = move ? conflict_new : conflict_q & slot_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      conflict_q <= '0;
    end else begin
      valid_q    <= move || (valid_q && !take_i);
      conflict_q <= conflict_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      req_q    <= front;
      dst_q    <= front_dst;
      decerr_q <= front_decerr;
      mod_q    <= front_mod;
      page_q   <= front_page;
      first_q  <= front_first;
      last_q   <= front_last;
      chunks_q <= front_decoded.chunks;
    end
  end

  assign req_valid_o   = valid_q;
  assign req_blocked_o = |(conflict_q & slot_busy_i);
  assign req_id_o      = req_q.id;
  assign req_addr_o    = req_q.addr;
  assign req_len_o     = req_q.len;
  assign req_size_o    = req_q.size;
  assign req_burst_o   = req_q.burst;
  assign req_lock_o    = req_q.lock;
  assign req_cache_o   = req_q.cache;
  assign req_prot_o    = req_q.prot;
  assign req_qos_o     = req_q.qos;
  assign req_region_o  = req_q.region;
  assign req_dst_o     = dst_q;
  assign req_decerr_o  = decerr_q;
  assign req_mod_o     = mod_q;
  assign req_page_o    = page_q;
  assign req_first_o   = first_q;
  assign req_last_o    = last_q;
  assign req_chunks_o  = chunks_q;
  assign req_rule3_o   = !mod_q && chunks_q > (CHUNK_W + 1)'(1);
  assign idle_o        = count_q == '0 && !valid_q;

  // Assertions
  a_input_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && !ready_o |=> valid_i &&
      $stable(
      incoming
  ))
  else $error("bk_ni_req_chan %0d: request changed or withdrawn before READY", KIND);

  a_skid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 2'(SKID_DEPTH))
  else $error("bk_ni_req_chan %0d: input register overflow", KIND);

  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_q && !req_blocked_o)
  else $error("bk_ni_req_chan %0d: allocation of a missing or blocked request", KIND);

  a_burst_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> incoming.burst != BURST_RSVD)
  else $error("bk_ni_req_chan %0d: reserved burst type", KIND);

  a_whole_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && (incoming.burst != BURST_INCR || incoming.lock) |->
      incoming.len < AXI_LEN_W'(CHUNK_BEATS))
  else $error("bk_ni_req_chan %0d: FIXED, WRAP or exclusive burst over 16 beats", KIND);

  a_incr_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && incoming.burst == BURST_INCR |->
      (32'(incoming.addr[PAGE_SHIFT-1:0]) & ~((32'd1 << incoming.size) - 1)) +
      ((32'(incoming.len) + 1) << incoming.size) <= 32'd1 << PAGE_SHIFT)
  else $error("bk_ni_req_chan %0d: INCR burst crosses a 4 KB boundary", KIND);

  a_wrap_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && incoming.burst == BURST_WRAP |->
      incoming.len inside {8'd1, 8'd3, 8'd7, 8'd15})
  else $error("bk_ni_req_chan %0d: WRAP burst of %0d beats", KIND, incoming.len + 1);

endmodule
