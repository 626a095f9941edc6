// AXI4 network interface definitions

package bk_axi_pkg;

  import bk_pkg::*;

  // AXI4 encodings
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_CACHE_W = 4;
  localparam int unsigned AXI_PROT_W = 3;
  localparam int unsigned AXI_QOS_W = 4;
  localparam int unsigned AXI_REGION_W = 4;
  localparam int unsigned AXI_RESP_W = 2;

  typedef enum logic [AXI_BURST_W-1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2,
    BURST_RSVD  = 2'd3
  } axi_burst_e;

  typedef enum logic [AXI_RESP_W-1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // Parameter limits of the interface
  localparam int unsigned MAX_ADDR_W = 64;
  localparam int unsigned MAX_ID_W = 8;
  localparam int unsigned MAX_NI_SLOTS = 32;
  localparam int unsigned SLOT_W = 5;

  // Chunks: at most 16 beats each, at most 16 per burst
  localparam int unsigned CHUNK_BEATS = 16;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned CHUNK_W = 4;
  localparam int unsigned MAX_CHUNKS = 16;

  // Extended ID toward a target's slave: source tile and initiator ID
  localparam int unsigned EXT_ID_PREFIX_W = 2 * COORD_W;

  // Dead-destination list
  localparam int unsigned DEAD_ENTRIES = 4;

  // Transaction tag in the mesh header's cls and reserved bits, so that the
  // 32-bit header alone names the chunk in a refusal echo
  typedef enum logic {
    KIND_READ  = 1'b0,
    KIND_WRITE = 1'b1
  } ni_kind_e;

  typedef struct packed {
    logic               gen;
    logic [CHUNK_W-1:0] chunk;
    logic [SLOT_W-1:0]  slot;
    ni_kind_e           kind;
  } ni_tag_t;

  localparam int unsigned TAG_W = $bits(ni_tag_t);
  localparam int unsigned TAG_RESERVED_W = TAG_W - CLASS_W;

  // Request attributes after the mesh header. The address and ID are
  // zero-extended to their largest widths, so one layout serves every build.
  typedef struct packed {
    logic [AXI_REGION_W-1:0] region;
    logic [AXI_QOS_W-1:0]    qos;
    logic [AXI_PROT_W-1:0]   prot;
    logic [AXI_CACHE_W-1:0]  cache;
    logic                    lock;
    axi_burst_e              burst;
    logic [AXI_SIZE_W-1:0]   size;
    logic [BEAT_W-1:0]       beats;
    logic [MAX_ID_W-1:0]     id;
    logic [MAX_ADDR_W-1:0]   addr;
  } req_attr_t;

  localparam int unsigned REQ_HEADER_BITS = HEAD_W + $bits(req_attr_t);

  // Header flits of a request packet at a flit width
  function automatic int unsigned req_header_flits(input int unsigned flit_w);
    return (REQ_HEADER_BITS + flit_w - 1) / flit_w;
  endfunction

  // Longest packet on either mesh: request header and 16 write beats
  function automatic int unsigned ni_max_len(input int unsigned flit_w);
    return req_header_flits(flit_w) + CHUNK_BEATS;
  endfunction

  // Mesh header with the tag in cls and reserved
  function automatic head_t tag_head(input coord_t dst, input coord_t src, input ni_tag_t tag,
                                     input logic [LEN_W-1:0] len);
    head_t head;
    head.dst      = dst;
    head.src      = src;
    head.cls      = tag[CLASS_W-1:0];
    head.reserved = HEAD_RESERVED_W'(tag[TAG_W-1:CLASS_W]);
    head.len      = len;
    return head;
  endfunction

  function automatic ni_tag_t head_tag(input head_t head);
    return ni_tag_t'({head.reserved[TAG_RESERVED_W-1:0], head.cls});
  endfunction

  // Worst of two write responses: DECERR over SLVERR over OKAY over EXOKAY
  function automatic axi_resp_e resp_merge(input axi_resp_e a, input axi_resp_e b);
    if (a == RESP_DECERR || b == RESP_DECERR) return RESP_DECERR;
    if (a == RESP_SLVERR || b == RESP_SLVERR) return RESP_SLVERR;
    if (a == RESP_OKAY || b == RESP_OKAY) return RESP_OKAY;
    return RESP_EXOKAY;
  endfunction

  // Write response packet: one flit, BRESP above the header
  localparam int unsigned BRESP_LSB = HEAD_W;

  // Per-tile interface status. drained: no chunk sent while the tile was
  // enabled in the request mesh is still owed, which the retirement
  // sequencer waits for.
  typedef struct packed {
    logic drained;
    logic init_idle;
    logic tgt_idle;
  } ni_idle_t;

  // APB windows of the AXI top, selected by paddr[21:20]
  localparam int unsigned AXI_APB_ADDR_W = 22;
  localparam logic [1:0] AXI_SEL_REQ_MESH = 2'd0;
  localparam logic [1:0] AXI_SEL_RSP_MESH = 2'd1;
  localparam logic [1:0] AXI_SEL_NI = 2'd2;
  localparam int unsigned NI_OFFSET_W = 10;

  // NI register offsets
  localparam logic [NI_OFFSET_W-1:0] NI_REG_BUILD = 10'h000;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_INIT_TIMEOUT = 10'h004;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_TGT_TIMEOUT = 10'h008;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_PRESCALE = 10'h00C;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_DEAD = 10'h010;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_DEAD_CLEAR = 10'h014;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_RELEASE = 10'h018;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_ISOLATION = 10'h01C;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_IRQ_STATUS = 10'h020;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_IRQ_ENABLE = 10'h024;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_STATE = 10'h028;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_REQUESTS = 10'h040;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_RESPONSES = 10'h044;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_REFUSALS = 10'h048;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_INIT_TIMEOUTS = 10'h04C;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_TGT_TIMEOUTS = 10'h050;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_LATE_DROPS = 10'h054;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_ISOLATED_REQS = 10'h058;
  localparam logic [NI_OFFSET_W-1:0] NI_REG_RELEASE_REFUSALS = 10'h05C;

  // Isolation causes
  typedef enum logic [2:0] {
    ISO_NONE    = 3'd0,
    ISO_AWREADY = 3'd1,
    ISO_WREADY  = 3'd2,
    ISO_ARREADY = 3'd3,
    ISO_FULL    = 3'd4
  } iso_cause_e;

  // Interrupt status bits
  localparam int unsigned IRQ_INIT_TIMEOUT = 0;
  localparam int unsigned IRQ_TGT_TIMEOUT = 1;
  localparam int unsigned IRQ_ISOLATION = 2;
  localparam int unsigned IRQ_DEAD_OVERFLOW = 3;
  localparam int unsigned IRQ_LATE_DROP = 4;
  localparam int unsigned IRQ_BITS = 5;

  // Event pulses counted by the NI window
  typedef struct packed {
    logic request;
    logic response;
    logic refusal;
    logic init_timeout;
    logic tgt_timeout;
    logic late_drop;
    logic isolated_request;
    logic dead_overflow;
  } ni_events_t;

endpackage
