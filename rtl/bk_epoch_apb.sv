// APB slave of the root

module bk_epoch_apb
  import bk_pkg::*;
#(
  parameter int unsigned COLS       = 12,
  parameter int unsigned ROWS       = 8,
  parameter int unsigned FLIT_W     = 256,
  parameter int unsigned FIFO_DEPTH = 4,
  parameter int unsigned MAX_LEN    = DEFAULT_MAX_LEN
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic       [  APB_ADDR_W-1:0] paddr_i,
  input  logic                          psel_i,
  input  logic                          penable_i,
  input  logic                          pwrite_i,
  input  logic       [  APB_DATA_W-1:0] pwdata_i,
  input  logic       [APB_DATA_W/8-1:0] pstrb_i,
  input  logic       [             2:0] pprot_i,
  output logic       [  APB_DATA_W-1:0] prdata_o,
  output logic                          pready_o,
  output logic                          pslverr_o,
  input  logic       [  APB_DATA_W-1:0] epoch_i,
  input  logic       [  APB_DATA_W-1:0] drain_i,
  input  logic                          tree_free_i,
  input  logic                          rvalid_i,
  input  logic                          rerr_i,
  input  logic       [ TREE_DATA_W-1:0] rdata_i,
  output logic                          issue_o,
  output tree_down_t                    access_cmd_o,
  output logic                          access_busy_o
);

  // A router window answer comes back within two tree passes
  localparam int unsigned DEPTH = (ROWS - 1) + (COLS - 1);
  localparam int unsigned ANSWER_LIMIT = 2 * DEPTH + 3;

  // Address fields
  localparam int unsigned WINDOW_W = 2;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_W = OFFSET_W - WORD_LSB;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned ROUTER_Y_LSB = 14;
  localparam int unsigned ROUTER_X_LSB = 10;

  localparam logic [WORD_W-1:0] WORD_ID = WORD_W'(12'h000 >> WORD_LSB);
  localparam logic [WORD_W-1:0] WORD_BUILD0 = WORD_W'(12'h004 >> WORD_LSB);
  localparam logic [WORD_W-1:0] WORD_BUILD1 = WORD_W'(12'h008 >> WORD_LSB);
  localparam logic [WORD_W-1:0] WORD_EPOCH = WORD_W'(12'h00C >> WORD_LSB);
  localparam logic [WORD_W-1:0] WORD_SCRATCH = WORD_W'(12'h010 >> WORD_LSB);
  localparam logic [WORD_W-1:0] WORD_DRAIN = WORD_W'(12'h014 >> WORD_LSB);

  typedef enum logic [2:0] {
    REG_ID      = 3'd0,
    REG_BUILD0  = 3'd1,
    REG_BUILD1  = 3'd2,
    REG_EPOCH   = 3'd3,
    REG_SCRATCH = 3'd4,
    REG_DRAIN   = 3'd5,
    REG_NONE    = 3'd7
  } global_reg_e;

  logic        [  WINDOW_W-1:0] window;
  logic        [    WORD_W-1:0] word;
  global_reg_e                  reg_sel;
  logic                         decode_error;
  logic        [APB_DATA_W-1:0] build0;
  logic        [APB_DATA_W-1:0] build1;
  logic        [APB_DATA_W-1:0] read_value;
  logic        [APB_DATA_W-1:0] scratch_q;
  logic                         scratch_write;
  logic                         pready_q;
  logic                         pready_d;
  logic                         pslverr_q;
  logic                         pslverr_d;
  logic        [APB_DATA_W-1:0] prdata_q;
  logic        [APB_DATA_W-1:0] prdata_d;
  coord_t                       router;
  logic                         router_access;
  logic                         issue;
  logic                         answer;
  logic                         access_q;

  // Decode the windows
  assign window = paddr_i[APB_ADDR_W-1-:WINDOW_W];
  assign word = paddr_i[OFFSET_W-1:WORD_LSB];
  assign router.x = paddr_i[ROUTER_X_LSB+:COORD_W];
  assign router.y = paddr_i[ROUTER_Y_LSB+:COORD_W];
  assign router_access = psel_i && window == APB_SEL_ROUTER
                      && 32'(router.x) < COLS && 32'(router.y) < ROWS;

  always_comb begin
    reg_sel = REG_NONE;
    if (window == APB_SEL_GLOBAL && paddr_i[APB_ADDR_W-WINDOW_W-1:OFFSET_W] == '0) begin
      case (word)
        WORD_ID:      reg_sel = REG_ID;
        WORD_BUILD0:  reg_sel = REG_BUILD0;
        WORD_BUILD1:  reg_sel = REG_BUILD1;
        WORD_EPOCH:   reg_sel = REG_EPOCH;
        WORD_SCRATCH: reg_sel = REG_SCRATCH;
        WORD_DRAIN:   reg_sel = REG_DRAIN;
        default:      reg_sel = REG_NONE;
      endcase
    end
  end

  assign decode_error = reg_sel == REG_NONE;

  // Assemble the build registers
  always_comb begin
    build0        = '0;
    build0[4:0]   = 5'(COLS);
    build0[12:8]  = 5'(ROWS);
    build0[20:16] = 5'(FIFO_DEPTH);

    build1        = '0;
    build1[9:0]   = 10'(FLIT_W);
    build1[20:16] = 5'(MAX_LEN);
    build1[27:24] = 4'(REGION_RECORDS);
  end

  always_comb begin
    case (reg_sel)
      REG_ID:      read_value = BK_ID;
      REG_BUILD0:  read_value = build0;
      REG_BUILD1:  read_value = build1;
      REG_EPOCH:   read_value = epoch_i;
      REG_SCRATCH: read_value = scratch_q;
      REG_DRAIN:   read_value = drain_i;
      REG_NONE:    read_value = '0;
      default:     read_value = '0;
    endcase
  end

  // Send a router window access down the tree when the sequencer leaves it free
  assign issue  = router_access && !access_q && !(penable_i && pready_q) && tree_free_i;
  assign answer = access_q && rvalid_i;

  always_comb begin
    access_cmd_o        = TREE_DOWN_IDLE;
    access_cmd_o.cmd    = pwrite_i ? TREE_WRITE : TREE_READ;
    access_cmd_o.target = router;
    access_cmd_o.addr   = paddr_i[TREE_ADDR_W-1:0];
    access_cmd_o.wdata  = pwdata_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
    end else if (issue) begin
      access_q <= 1'b1;
    end else if (answer) begin
      access_q <= 1'b0;
    end
  end

  // Answer the global window in the access phase from registers, and a
  // router window when its answer is back. An access whose setup fell in
  // reset finds pready_q low, so it waits until the root leaves reset
  // instead of hanging.
  always_comb begin
    if (router_access) begin
      pready_d  = answer;
      pslverr_d = answer && rerr_i;
      prdata_d  = (answer && !pwrite_i) ? rdata_i : '0;
    end else begin
      pready_d  = psel_i && !(penable_i && pready_q);
      pslverr_d = pready_d && decode_error;
      prdata_d  = (pready_d && !pwrite_i) ? read_value : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q  <= prdata_d;
    end
  end

  assign pready_o      = pready_q;
  assign pslverr_o     = pslverr_q;
  assign prdata_o      = prdata_q;

  // Write the scratch register per byte
  assign scratch_write = psel_i && penable_i && pready_q && pwrite_i && reg_sel == REG_SCRATCH;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q <= '0;
    end else if (scratch_write) begin
      for (int unsigned lane = 0; lane < STRB_W; lane++) begin
        if (pstrb_i[lane]) begin
          scratch_q[lane*8+:8] <= pwdata_i[lane*8+:8];
        end
      end
    end
  end

  assign issue_o       = issue;
  assign access_busy_o = access_q;

  // Ignored inputs and fields
  logic unused;
  assign unused = ^{pprot_i, paddr_i[WORD_LSB-1:0]};

  // Keep last cycle's bus for the assertions. These copies have no reset, so
  // each one equals $past of its signal in every cycle, and a compare with ===
  // gives $stable.
  logic                    past_rst_n_q;
  logic                    past_setup_q;
  logic [  APB_ADDR_W-1:0] past_paddr_q;
  logic                    past_pwrite_q;
  logic [APB_DATA_W/8-1:0] past_pstrb_q;
  logic [             2:0] past_pprot_q;
  logic [  APB_DATA_W-1:0] past_pwdata_q;
  logic                    bus_held;

  always_ff @(posedge clk_i) begin
    past_rst_n_q  <= rst_ni;
    past_setup_q  <= psel_i && (!penable_i || !pready_o);
    past_paddr_q  <= paddr_i;
    past_pwrite_q <= pwrite_i;
    past_pstrb_q  <= pstrb_i;
    past_pprot_q  <= pprot_i;
    past_pwdata_q <= pwdata_i;
  end

  assign bus_held = paddr_i === past_paddr_q && pwrite_i === past_pwrite_q
                 && pstrb_i === past_pstrb_q && pprot_i === past_pprot_q
                 && (!pwrite_i || pwdata_i === past_pwdata_q);

  // APB protocol
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i)
  else $error("bk_epoch_apb: setup phase not followed by an access phase");

  a_enable_selected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("bk_epoch_apb: penable without psel");

  a_access_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> past_setup_q)
  else $error("bk_epoch_apb: access phase without a setup phase");

  a_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> bus_held)
  else $error("bk_epoch_apb: address or controls changed during the access");

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i)
  else $error("bk_epoch_apb: pready outside an access phase");

  a_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i && !router_access && past_rst_n_q |=> pready_o)
  else $error("bk_epoch_apb: wait state on a global window access");

  a_answer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |=> ##[0:ANSWER_LIMIT] rvalid_i)
  else $error("bk_epoch_apb: router window access not answered in %0d cycles", ANSWER_LIMIT);

  a_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> access_q)
  else $error("bk_epoch_apb: router window answer without an access");

  a_answer_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer |-> psel_i && penable_i)
  else $error("bk_epoch_apb: router window answer outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o)
  else $error("bk_epoch_apb: pslverr without pready");

  a_rdata_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pready_o && !pwrite_i) |-> prdata_o == '0)
  else $error("bk_epoch_apb: prdata not zero outside a read completion");

  // Cover the error responses and both kinds of router window access
  c_apb_error_global :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pslverr_o && !router_access);

  c_apb_error_router :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pslverr_o && router_access);

  c_router_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answer && !pwrite_i);

  c_router_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) answer && pwrite_i);

endmodule
