// Bukavu-NoC shared definitions

package bk_pkg;

  // Mesh geometry
  localparam int unsigned COORD_W = 4;
  localparam int unsigned MAX_COLS = 16;
  localparam int unsigned MAX_ROWS = 16;

  typedef struct packed {
    logic [COORD_W-1:0] y;
    logic [COORD_W-1:0] x;
  } coord_t;

  // Router ports, mesh directions first
  localparam int unsigned NUM_DIRS = 4;
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned PORT_W = 3;

  typedef enum logic [PORT_W-1:0] {
    PORT_NORTH = 3'd0,
    PORT_EAST  = 3'd1,
    PORT_SOUTH = 3'd2,
    PORT_WEST  = 3'd3,
    PORT_LOCAL = 3'd4
  } port_e;

  // Direction indices of per-direction vectors
  localparam int unsigned NORTH = int'(PORT_NORTH);
  localparam int unsigned EAST = int'(PORT_EAST);
  localparam int unsigned SOUTH = int'(PORT_SOUTH);
  localparam int unsigned WEST = int'(PORT_WEST);

  // Packet header in the low bits of the head flit
  localparam int unsigned HEAD_W = 32;
  localparam int unsigned LEN_W = 5;
  localparam int unsigned CLASS_W = 4;
  localparam int unsigned HEAD_RESERVED_W = HEAD_W - LEN_W - CLASS_W - 4 * COORD_W;
  localparam int unsigned DEFAULT_MAX_LEN = 16;

  typedef struct packed {
    logic [HEAD_RESERVED_W-1:0] reserved;
    logic [LEN_W-1:0]           len;
    logic [CLASS_W-1:0]         cls;
    coord_t                     src;
    coord_t                     dst;
  } head_t;

  // Flit framing on a link or FIFO entry
  typedef struct packed {
    logic valid;
    logic head;
    logic tail;
  } link_ctl_t;

  // Restricted turns, named by travel before and after
  localparam int unsigned NUM_TURNS = 4;

  typedef enum logic [1:0] {
    TURN_ES = 2'd0,
    TURN_SW = 2'd1,
    TURN_EN = 2'd2,
    TURN_NW = 2'd3
  } turn_e;

  // Stored static route of a head. next_turn holds the restricted turns the
  // head could take at the neighbor behind each candidate: ES and EN behind
  // east, SW behind south, NW behind north.
  typedef struct packed {
    logic [NUM_TURNS-1:0] next_turn;
    logic [NUM_PORTS-1:0] cand;
    logic [NUM_PORTS-1:0] forced;
    logic [NUM_DIRS-1:0]  need_left;
    logic [NUM_DIRS-1:0]  need_right;
  } route_t;

  // Region exchange toward one neighbor. low and high carry the sender's
  // component box while it is disabled, else its side region toward east and
  // west and the probed region toward north and south. mask_run and mask_stop
  // carry the turn-mask runs that continue into the receiver, each up to and
  // including its stop row. The join bits carry the shadow join of a west-edge
  // region: a turn back toward the region at or beyond the sender along the
  // column, the turn back found so far along a side row, a corner's finding
  // along the east column, the decision back along the side row, and the
  // disabling of a joined column.
  typedef struct packed {
    logic                              join_return;
    logic                              join_row;
    logic                              join_total;
    logic                              join_side;
    logic                              join_flood;
    logic                              relay;
    logic                              sacrifice;
    logic                              ring;
    logic                              probe;
    logic                              reply;
    logic [COORD_W-1:0]                ref_row;
    coord_t                            low;
    coord_t                            high;
    logic [NUM_TURNS-1:0]              mask_run;
    logic [NUM_TURNS-1:0][COORD_W-1:0] mask_stop;
  } region_side_t;

  // Bead position relative to a node
  typedef enum logic [1:0] {
    BEAD_BELOW = 2'd0,
    BEAD_HERE  = 2'd1,
    BEAD_ABOVE = 2'd2
  } bead_pos_e;

  // Beads of a column segment, as indices of per-bead vectors
  localparam int unsigned NUM_BEADS = 2;
  localparam int unsigned BEAD_CW = 0;
  localparam int unsigned BEAD_CCW = 1;

  // Default pacing of bead moves, in cycles: how long a request must stand, how
  // long a bead rests after a move or an abort, and how long a fence may wait to
  // drain (0 waits for ever)
  localparam int unsigned DEFAULT_BEAD_REQUEST_HOLD = 256;
  localparam int unsigned DEFAULT_BEAD_REST = 256;
  localparam int unsigned DEFAULT_BEAD_FENCE_LIMIT = 1024;

  // Bead migration exchange toward one neighbor. demand names the restricted
  // turns that waiting heads of the sender would like to take at the receiver. ack
  // names those for which the sender holds no granted head that has not left.
  // req runs along a column segment toward a bead, and pass hands a bead to
  // the receiver. pos is the sender's bead state, sent north and south only.
  typedef struct packed {
    bead_pos_e [NUM_BEADS-1:0] pos;
    logic [NUM_TURNS-1:0]      demand;
    logic [NUM_TURNS-1:0]      ack;
    logic [NUM_BEADS-1:0]      req;
    logic [NUM_BEADS-1:0]      pass;
  } bead_side_t;

  // Sideband toward one neighbor, registered at the sender
  typedef struct packed {
    logic         alive;
    logic         perm_left;
    logic         perm_right;
    bead_side_t   bead;
    region_side_t region;
  } side_t;

  // Node status
  typedef struct packed {
    logic enabled;
    logic harvested;
    logic retired;
    logic sacrificed;
  } node_status_t;

  // Tile status at the mesh boundary
  typedef struct packed {
    logic busy;
    logic paused;
    logic disabled;
  } tile_status_t;

  // Moves a bead may not make from this node: a pin stops both directions,
  // a bound one of them
  typedef struct packed {
    logic cw_stop_up;
    logic cw_stop_down;
    logic ccw_stop_up;
    logic ccw_stop_down;
  } bead_limit_t;

  // Fault regions
  localparam int unsigned REGION_RECORDS = 2;

  typedef enum logic [3:0] {
    FB_NONE = 4'd0,
    FB_1    = 4'd1,
    FB_2    = 4'd2,
    FB_3    = 4'd3,
    FB_4    = 4'd4,
    FB_5    = 4'd5,
    FB_6    = 4'd6,
    FB_7    = 4'd7,
    FB_8    = 4'd8,
    FB_9    = 4'd9
  } region_type_e;

  typedef enum logic [3:0] {
    RING_NONE  = 4'd0,
    RING_NORTH = 4'd1,
    RING_EAST  = 4'd2,
    RING_SOUTH = 4'd3,
    RING_WEST  = 4'd4,
    RING_NE    = 4'd5,
    RING_NW    = 4'd6,
    RING_SE    = 4'd7,
    RING_SW    = 4'd8
  } ring_pos_e;

  typedef struct packed {
    logic               valid;
    region_type_e       rtype;
    coord_t             low;
    coord_t             high;
    ring_pos_e          pos;
    logic               ext_south;
    logic               ext_north;
    logic [COORD_W-1:0] ref_row;
  } region_rec_t;

  // Router state shown in its register window
  typedef struct packed {
    node_status_t                     status;
    logic [NUM_DIRS-1:0]              conn;
    logic [NUM_TURNS-1:0]             mask;
    bead_pos_e                        cw;
    bead_pos_e                        ccw;
    bead_limit_t                      limit;
    logic [NUM_TURNS-1:0]             perm;
    logic [NUM_DIRS-1:0]              lbdr_left;
    logic [NUM_DIRS-1:0]              lbdr_right;
    region_rec_t [REGION_RECORDS-1:0] rec;
    logic [NUM_PORTS-1:0]             flit;
    logic                             eject;
    logic                             bead_move;
  } router_view_t;

  // Error responses
  typedef enum logic [2:0] {
    ERR_NONE         = 3'd0,
    ERR_DST_OUTSIDE  = 3'd1,
    ERR_DST_DISABLED = 3'd2,
    ERR_SRC_DISABLED = 3'd3,
    ERR_LEN_INVALID  = 3'd4,
    ERR_LEN_MISMATCH = 3'd5
  } err_code_e;

  typedef struct packed {
    err_code_e code;
    head_t     head;
  } err_resp_t;

  // Control tree. A busy tile index has one bit above the tile range, so
  // all ones means no busy tile and the minimum reduction finds the lowest.
  localparam int unsigned TREE_ADDR_W = 10;
  localparam int unsigned TREE_DATA_W = 32;
  localparam int unsigned TILE_INDEX_W = 2 * COORD_W;
  localparam int unsigned BUSY_TILE_W = TILE_INDEX_W + 1;

  typedef enum logic [2:0] {
    TREE_NOP    = 3'd0,
    TREE_RESUME = 3'd1,
    TREE_PAUSE  = 3'd2,
    TREE_POLL   = 3'd3,
    TREE_PHASE  = 3'd4,
    TREE_MAP    = 3'd5,
    TREE_READ   = 3'd6,
    TREE_WRITE  = 3'd7
  } tree_cmd_e;

  typedef struct packed {
    tree_cmd_e              cmd;
    logic [7:0]             arg;
    coord_t                 target;
    logic [TREE_ADDR_W-1:0] addr;
    logic [TREE_DATA_W-1:0] wdata;
  } tree_down_t;

  typedef struct packed {
    logic                   idle;
    logic [BUSY_TILE_W-1:0] busy_tile;
    logic                   stable;
    logic                   retire;
    logic                   rvalid;
    logic                   rerr;
    logic [TREE_DATA_W-1:0] rdata;
  } tree_up_t;

  // Map command operation in arg
  localparam logic [7:0] MAP_GATHER = 8'd0;
  localparam logic [7:0] MAP_LOAD = 8'd1;

  localparam tree_down_t TREE_DOWN_IDLE = '{
      cmd: TREE_NOP,
      arg: '0,
      target: '0,
      addr: '0,
      wdata: '0
  };

  localparam tree_up_t TREE_UP_NEUTRAL = '{
      idle: 1'b1,
      busy_tile: '1,
      stable: 1'b1,
      retire: 1'b0,
      rvalid: 1'b0,
      rerr: 1'b0,
      rdata: '0
  };

  // Epoch phases as seen in the global window
  typedef enum logic [3:0] {
    PHASE_BOOT   = 4'd0,
    PHASE_FORM   = 4'd1,
    PHASE_CLASS  = 4'd2,
    PHASE_EXTEND = 4'd3,
    PHASE_MAP    = 4'd4,
    PHASE_RESUME = 4'd5,
    PHASE_RUN    = 4'd6,
    PHASE_PAUSE  = 4'd7,
    PHASE_DRAIN  = 4'd8,
    PHASE_CUT    = 4'd9,
    PHASE_JOIN   = 4'd10
  } epoch_phase_e;

  // APB map
  localparam int unsigned APB_ADDR_W = 20;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [1:0] APB_SEL_GLOBAL = 2'b00;
  localparam logic [1:0] APB_SEL_ROUTER = 2'b01;
  localparam logic [31:0] BK_ID = 32'h424B_0100;

  // One-hot mask of a port
  function automatic logic [NUM_PORTS-1:0] port_bit(input port_e port);
    logic [NUM_PORTS-1:0] mask;
    mask       = '0;
    mask[port] = 1'b1;
    return mask;
  endfunction

endpackage
