// Epoch sequencer and APB slave

module bk_epoch_root
  import bk_pkg::*;
#(
  parameter int unsigned COLS       = 12,
  parameter int unsigned ROWS       = 8,
  parameter int unsigned FLIT_W     = 256,
  parameter int unsigned FIFO_DEPTH = 4
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic [APB_ADDR_W-1:0]   paddr_i,
  input  logic                    psel_i,
  input  logic                    penable_i,
  input  logic                    pwrite_i,
  input  logic [APB_DATA_W-1:0]   pwdata_i,
  input  logic [APB_DATA_W/8-1:0] pstrb_i,
  input  logic [2:0]              pprot_i,
  output logic [APB_DATA_W-1:0]   prdata_o,
  output logic                    pready_o,
  output logic                    pslverr_o,
  output tree_down_t              tree_down_o,
  input  tree_up_t                tree_up_i
);

  // Size the stable window to two passes of the reduction
  localparam int unsigned DEPTH = (ROWS - 1) + (COLS - 1);
  localparam int unsigned STABLE_WAIT = 2 * DEPTH + 4;
  localparam int unsigned WAIT_W = unsigned'($clog2(STABLE_WAIT + 1));
  localparam int unsigned EPOCH_COUNT_W = 16;

  // Address fields
  localparam int unsigned WINDOW_W = 2;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned WORD_W = OFFSET_W - WORD_LSB;
  localparam int unsigned STRB_W = APB_DATA_W / 8;

  localparam logic [WORD_W-1:0] WORD_ID = WORD_W'(12'h000 >> WORD_LSB);
  localparam logic [WORD_W-1:0] WORD_BUILD0 = WORD_W'(12'h004 >> WORD_LSB);
  localparam logic [WORD_W-1:0] WORD_BUILD1 = WORD_W'(12'h008 >> WORD_LSB);
  localparam logic [WORD_W-1:0] WORD_EPOCH = WORD_W'(12'h00C >> WORD_LSB);
  localparam logic [WORD_W-1:0] WORD_SCRATCH = WORD_W'(12'h010 >> WORD_LSB);

  typedef enum logic [2:0] {
    REG_ID      = 3'd0,
    REG_BUILD0  = 3'd1,
    REG_BUILD1  = 3'd2,
    REG_EPOCH   = 3'd3,
    REG_SCRATCH = 3'd4,
    REG_NONE    = 3'd7
  } global_reg_e;

  // Sequencer state
  epoch_phase_e        phase_q;
  epoch_phase_e        phase_d;
  logic [WAIT_W-1:0]   wait_q;
  logic [WAIT_W-1:0]   wait_d;
  tree_down_t          tree_down_q;
  tree_down_t          tree_down_d;

  // APB state
  logic [WINDOW_W-1:0] window;
  logic [WORD_W-1:0]   word;
  global_reg_e         reg_sel;
  logic                decode_error;
  logic [APB_DATA_W-1:0] build0;
  logic [APB_DATA_W-1:0] build1;
  logic [APB_DATA_W-1:0] epoch;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] scratch_q;
  logic                scratch_write;
  logic                pready_q;
  logic                pready_d;
  logic                pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;

  // Resume once the whole tree has been stable for the window
  always_comb begin
    phase_d     = phase_q;
    wait_d      = wait_q;
    tree_down_d = TREE_DOWN_IDLE;
    if (phase_q == PHASE_BOOT) begin
      if (!tree_up_i.stable) begin
        wait_d = '0;
      end else if (32'(wait_q) != STABLE_WAIT) begin
        wait_d = wait_q + WAIT_W'(1'b1);
      end
      if (32'(wait_q) == STABLE_WAIT) begin
        tree_down_d.cmd = TREE_RESUME;
        phase_d         = PHASE_RUN;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= PHASE_BOOT;
      wait_q      <= '0;
      tree_down_q <= TREE_DOWN_IDLE;
    end else begin
      phase_q     <= phase_d;
      wait_q      <= wait_d;
      tree_down_q <= tree_down_d;
    end
  end

  assign tree_down_o = tree_down_q;

  // Decode the global window
  assign window = paddr_i[APB_ADDR_W-1-:WINDOW_W];
  assign word   = paddr_i[OFFSET_W-1:WORD_LSB];

  always_comb begin
    reg_sel = REG_NONE;
    if (window == APB_SEL_GLOBAL && paddr_i[APB_ADDR_W-WINDOW_W-1:OFFSET_W] == '0) begin
      case (word)
        WORD_ID:      reg_sel = REG_ID;
        WORD_BUILD0:  reg_sel = REG_BUILD0;
        WORD_BUILD1:  reg_sel = REG_BUILD1;
        WORD_EPOCH:   reg_sel = REG_EPOCH;
        WORD_SCRATCH: reg_sel = REG_SCRATCH;
        default:      reg_sel = REG_NONE;
      endcase
    end
  end

  assign decode_error = reg_sel == REG_NONE;

  // Assemble the read-only registers
  always_comb begin
    build0        = '0;
    build0[4:0]   = 5'(COLS);
    build0[12:8]  = 5'(ROWS);
    build0[20:16] = 5'(FIFO_DEPTH);

    build1        = '0;
    build1[9:0]   = 10'(FLIT_W);
    build1[20:16] = 5'(MAX_LEN);
    build1[27:24] = 4'(REGION_RECORDS);

    epoch         = '0;
    epoch[3:0]    = phase_q;
    epoch[31:16]  = EPOCH_COUNT_W'(0);
  end

  always_comb begin
    case (reg_sel)
      REG_ID:      read_value = BK_ID;
      REG_BUILD0:  read_value = build0;
      REG_BUILD1:  read_value = build1;
      REG_EPOCH:   read_value = epoch;
      REG_SCRATCH: read_value = scratch_q;
      REG_NONE:    read_value = '0;
      default:     read_value = '0;
    endcase
  end

  // Answer in the access phase from registers. An access whose setup fell in
  // reset finds pready_q low, so it waits until the root leaves reset instead
  // of hanging.
  assign pready_d = psel_i && !(penable_i && pready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= pready_d;
      pslverr_q <= pready_d && decode_error;
      prdata_q  <= (pready_d && !pwrite_i) ? read_value : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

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

  // Ignored inputs and fields for later phases
  logic unused;
  assign unused = ^{
    pprot_i,
    paddr_i[WORD_LSB-1:0],
    tree_up_i.idle,
    tree_up_i.retire,
    tree_up_i.rvalid,
    tree_up_i.rerr,
    tree_up_i.rdata
  };

  // APB protocol
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i |=> psel_i && penable_i)
  else $error("bk_epoch_root: setup phase not followed by an access phase");

  a_enable_selected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("bk_epoch_root: penable without psel");

  a_access_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i |-> $past(psel_i && (!penable_i || !pready_o)))
  else $error("bk_epoch_root: access phase without a setup phase");

  a_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i) && $stable(pstrb_i)
      && $stable(pprot_i) && (!pwrite_i || $stable(pwdata_i)))
  else $error("bk_epoch_root: address or controls changed during the access");

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i)
  else $error("bk_epoch_root: pready outside an access phase");

  a_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && !penable_i && $past(rst_ni) |=> pready_o)
  else $error("bk_epoch_root: wait state on a global window access");

  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o)
  else $error("bk_epoch_root: pslverr without pready");

  a_rdata_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pready_o && !pwrite_i) |-> prdata_o == '0)
  else $error("bk_epoch_root: prdata not zero outside a read completion");

  // Sequencer
  a_resume_from_boot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_o.cmd == TREE_RESUME |-> phase_q == PHASE_RUN && $past(phase_q == PHASE_BOOT))
  else $error("bk_epoch_root: resume sent outside the boot phase");

  a_resume_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tree_up_i.stable |=> (tree_down_o.cmd != TREE_RESUME) [* STABLE_WAIT])
  else $error("bk_epoch_root: resume sent before the stable window elapsed");

endmodule
