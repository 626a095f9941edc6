// Epoch sequencer and APB slave

module bk_epoch_root
  import bk_pkg::*;
#(
  parameter int unsigned COLS           = 12,
  parameter int unsigned ROWS           = 8,
  parameter int unsigned FLIT_W         = 256,
  parameter int unsigned FIFO_DEPTH     = 4,
  parameter bit          BEAD_MIGRATION = 1'b1,
  parameter bit          RUNTIME_RETIRE = 1'b1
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
  output tree_down_t                    tree_down_o,
  input  tree_up_t                      tree_up_i
);

  // Size the stable window and the poll spacing to two passes of the reduction
  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned DEPTH = (ROWS - 1) + (COLS - 1);
  localparam int unsigned STABLE_WAIT = 2 * DEPTH + 4;
  localparam int unsigned WAIT_W = unsigned'($clog2(STABLE_WAIT + 1));
  localparam int unsigned POLL_GAP = 2 * DEPTH + 4;
  localparam int unsigned GAP_W = unsigned'($clog2(POLL_GAP));
  localparam int unsigned EPOCH_COUNT_W = 16;

  // A map word is gathered from the far corner in 2 * DEPTH + 1 cycles
  localparam int unsigned MAP_WORDS = (TILES + TREE_DATA_W - 1) / TREE_DATA_W;
  localparam int unsigned MAP_ROUND = 2 * DEPTH + 3;
  localparam int unsigned STEP_W = unsigned'($clog2(MAP_ROUND));
  localparam int unsigned WORD_INDEX_W = unsigned'($clog2(MAP_WORDS + 1));

  // Bound every boot phase far above a few changes per tile
  localparam int unsigned PHASE_LIMIT = (4 * TILES + 8) * POLL_GAP;
  localparam int unsigned PHASE_CYCLES_W = unsigned'($clog2(PHASE_LIMIT + 1));

  // EPOCH register fields
  localparam int unsigned EPOCH_TIMEOUT_BIT = 8;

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
  epoch_phase_e                      phase_q;
  epoch_phase_e                      phase_d;
  logic         [        WAIT_W-1:0] wait_q;
  logic         [        WAIT_W-1:0] wait_d;
  tree_down_t                        tree_down_q;
  tree_down_t                        tree_down_d;
  logic         [         GAP_W-1:0] gap_q;
  logic         [         GAP_W-1:0] gap_d;
  logic                              pending_q;
  logic                              pending_d;
  logic         [               1:0] quiet_polls_q;
  logic         [               1:0] quiet_polls_d;
  logic         [               1:0] quiet_polls;
  logic                              poll_read;
  logic                              pass_changed_q;
  logic                              pass_changed_d;
  logic                              joined_q;
  logic                              joined_d;
  logic         [        STEP_W-1:0] step_q;
  logic         [        STEP_W-1:0] step_d;
  logic         [  WORD_INDEX_W-1:0] word_q;
  logic         [  WORD_INDEX_W-1:0] word_d;
  logic         [   TREE_DATA_W-1:0] gather_q;
  logic         [   TREE_DATA_W-1:0] gather_d;
  logic         [PHASE_CYCLES_W-1:0] phase_cycles_q;
  logic         [PHASE_CYCLES_W-1:0] phase_cycles_d;
  logic                              timeout_q;
  logic                              timeout_d;

  // APB state
  logic         [      WINDOW_W-1:0] window;
  logic         [        WORD_W-1:0] word;
  global_reg_e                       reg_sel;
  logic                              decode_error;
  logic         [    APB_DATA_W-1:0] build0;
  logic         [    APB_DATA_W-1:0] build1;
  logic         [    APB_DATA_W-1:0] epoch;
  logic         [    APB_DATA_W-1:0] read_value;
  logic         [    APB_DATA_W-1:0] scratch_q;
  logic                              scratch_write;
  logic                              pready_q;
  logic                              pready_d;
  logic                              pslverr_q;
  logic         [    APB_DATA_W-1:0] prdata_q;

  // Next boot phase. A cut pass that changed anything is followed by another
  // formation pass, because the sacrificed or joined tiles grow the regions
  // again. The cut pass after a join pass disables the joined columns.
  function automatic epoch_phase_e next_phase(input epoch_phase_e phase, input logic cut_made,
                                              input logic after_join);
    case (phase)
      PHASE_BOOT:   return PHASE_FORM;
      PHASE_FORM:   return PHASE_CUT;
      PHASE_CUT:    return cut_made ? PHASE_FORM : after_join ? PHASE_EXTEND : PHASE_CLASS;
      PHASE_CLASS:  return PHASE_JOIN;
      PHASE_JOIN:   return PHASE_CUT;
      PHASE_EXTEND: return PHASE_MAP;
      PHASE_MAP:    return PHASE_RESUME;
      default:      return PHASE_RUN;
    endcase
  endfunction

  // Announce a phase to every router
  function automatic tree_down_t phase_command(input epoch_phase_e phase);
    tree_down_t command;
    command     = TREE_DOWN_IDLE;
    command.cmd = TREE_PHASE;
    command.arg = 8'(phase);
    return command;
  endfunction

  // Count quiet polls, reading each reduction just before the next poll leaves,
  // and note any poll of the pass that found a change
  assign poll_read = pending_q && gap_q == '0;
  assign quiet_polls = (pending_q && tree_up_i.stable) ? quiet_polls_q + 2'd1 : 2'd0;
  assign pass_changed_d = (phase_d != phase_q) ? 1'b0
                        : pass_changed_q || (poll_read && !tree_up_i.stable);
  assign joined_d = (phase_d != phase_q && phase_q inside {PHASE_JOIN, PHASE_CUT})
                  ? phase_q == PHASE_JOIN : joined_q;

  always_comb begin
    phase_d       = phase_q;
    wait_d        = wait_q;
    gap_d         = gap_q;
    pending_d     = pending_q;
    quiet_polls_d = quiet_polls_q;
    step_d        = step_q;
    word_d        = word_q;
    gather_d      = gather_q;
    tree_down_d   = TREE_DOWN_IDLE;
    case (phase_q)

      // Wait until the whole tree has been stable for the window
      PHASE_BOOT: begin
        if (!tree_up_i.stable) begin
          wait_d = '0;
        end else if (32'(wait_q) != STABLE_WAIT) begin
          wait_d = wait_q + WAIT_W'(1'b1);
        end
        if (32'(wait_q) == STABLE_WAIT) begin
          phase_d = PHASE_FORM;
        end
      end

      // Poll until two polls in a row find every router quiet
      PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND: begin
        if (gap_q == '0) begin
          if (quiet_polls == 2'd2) begin
            phase_d = next_phase(phase_q, pass_changed_q, joined_q);
          end else begin
            tree_down_d.cmd = TREE_POLL;
            gap_d           = GAP_W'(POLL_GAP - 1);
            pending_d       = 1'b1;
            quiet_polls_d   = quiet_polls;
          end
        end else begin
          gap_d = gap_q - GAP_W'(1'b1);
        end
      end

      // Gather one map word per round and broadcast it
      PHASE_MAP: begin
        step_d   = (32'(step_q) == MAP_ROUND - 1) ? '0 : step_q + STEP_W'(1'b1);
        gather_d = gather_q | tree_up_i.rdata;
        if (step_q == '0) begin
          tree_down_d.cmd  = TREE_MAP;
          tree_down_d.arg  = MAP_GATHER;
          tree_down_d.addr = TREE_ADDR_W'(word_q);
          gather_d         = '0;
        end else if (32'(step_q) == MAP_ROUND - 1) begin
          tree_down_d.cmd   = TREE_MAP;
          tree_down_d.arg   = MAP_LOAD;
          tree_down_d.addr  = TREE_ADDR_W'(word_q);
          tree_down_d.wdata = gather_q | tree_up_i.rdata;
          word_d            = word_q + WORD_INDEX_W'(1);
          if (32'(word_q) == MAP_WORDS - 1) begin
            phase_d = PHASE_RESUME;
          end
        end
      end

      // Open every ingress
      PHASE_RESUME: begin
        tree_down_d.cmd = TREE_RESUME;
        phase_d         = PHASE_RUN;
      end

      default: begin
      end
    endcase

    // Start each phase with its command and fresh counters
    if (phase_d != phase_q) begin
      gap_d         = '0;
      pending_d     = 1'b0;
      quiet_polls_d = '0;
      step_d        = '0;
      word_d        = '0;
      if (phase_d inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND, PHASE_MAP})
      begin
        tree_down_d = phase_command(phase_d);
      end
    end
  end

  // Flag a phase that runs past its bound, without leaving it
  assign phase_cycles_d = (phase_d != phase_q) ? '0
                        : (32'(phase_cycles_q) == PHASE_LIMIT) ? phase_cycles_q
                        : phase_cycles_q + PHASE_CYCLES_W'(1'b1);
  assign timeout_d = timeout_q || (phase_q != PHASE_RUN && 32'(phase_cycles_q) == PHASE_LIMIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q        <= PHASE_BOOT;
      wait_q         <= '0;
      tree_down_q    <= TREE_DOWN_IDLE;
      gap_q          <= '0;
      pending_q      <= 1'b0;
      quiet_polls_q  <= '0;
      pass_changed_q <= 1'b0;
      joined_q       <= 1'b0;
      step_q         <= '0;
      word_q         <= '0;
      gather_q       <= '0;
      phase_cycles_q <= '0;
      timeout_q      <= 1'b0;
    end else begin
      phase_q        <= phase_d;
      wait_q         <= wait_d;
      tree_down_q    <= tree_down_d;
      gap_q          <= gap_d;
      pending_q      <= pending_d;
      quiet_polls_q  <= quiet_polls_d;
      pass_changed_q <= pass_changed_d;
      joined_q       <= joined_d;
      step_q         <= step_d;
      word_q         <= word_d;
      gather_q       <= gather_d;
      phase_cycles_q <= phase_cycles_d;
      timeout_q      <= timeout_d;
    end
  end

  assign tree_down_o = tree_down_q;

  // Decode the global window
  assign window      = paddr_i[APB_ADDR_W-1-:WINDOW_W];
  assign word        = paddr_i[OFFSET_W-1:WORD_LSB];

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
    build0                   = '0;
    build0[4:0]              = 5'(COLS);
    build0[12:8]             = 5'(ROWS);
    build0[20:16]            = 5'(FIFO_DEPTH);

    build1                   = '0;
    build1[9:0]              = 10'(FLIT_W);
    build1[20:16]            = 5'(MAX_LEN);
    build1[27:24]            = 4'(REGION_RECORDS);

    epoch                    = '0;
    epoch[3:0]               = phase_q;
    epoch[EPOCH_TIMEOUT_BIT] = timeout_q;
    epoch[31:16]             = EPOCH_COUNT_W'(0);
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

  // Ignored inputs and fields for later phases
  logic unused;
  assign unused = ^{
    pprot_i,
    BEAD_MIGRATION,
    RUNTIME_RETIRE,
    paddr_i[WORD_LSB-1:0],
    tree_up_i.idle,
    tree_up_i.retire,
    tree_up_i.rvalid,
    tree_up_i.rerr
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $past(
      psel_i && (!penable_i || !pready_o)
  ))
  else $error("bk_epoch_root: access phase without a setup phase");

  a_access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i |-> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pstrb_i
  ) && $stable(
      pprot_i
  ) && (!pwrite_i || $stable(
      pwdata_i
  )))
  else $error("bk_epoch_root: address or controls changed during the access");

  a_ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i)
  else $error("bk_epoch_root: pready outside an access phase");

  a_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i && $past(
      rst_ni
  ) |=> pready_o)
  else $error("bk_epoch_root: wait state on a global window access");

  a_error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o)
  else $error("bk_epoch_root: pslverr without pready");

  a_rdata_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(pready_o && !pwrite_i) |-> prdata_o == '0)
  else $error("bk_epoch_root: prdata not zero outside a read completion");

  // Sequencer
  a_phase_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q != $past(
      phase_q
  ) |-> phase_q == next_phase(
      $past(phase_q), $past(pass_changed_q), $past(joined_q)
  ))
  else $error("bk_epoch_root: phase %0d follows phase %0d", phase_q, $past(phase_q));

  a_phase_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q != $past(
      phase_q
  ) && phase_q inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND, PHASE_MAP} |->
      tree_down_o.cmd == TREE_PHASE && tree_down_o.arg == 8'(phase_q))
  else $error("bk_epoch_root: phase %0d entered without its command", phase_q);

  a_phase_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q != $past(
      phase_q
  ) && $past(
      phase_q
  ) inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND} |-> $past(
      pending_q && tree_up_i.stable && quiet_polls_q == 2'd1
  ))
  else $error("bk_epoch_root: phase %0d left without two quiet polls", $past(phase_q));

  a_boot_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == PHASE_BOOT && !tree_up_i.stable |=> (phase_q == PHASE_BOOT) [* STABLE_WAIT])
  else $error("bk_epoch_root: boot left before the stable window elapsed");

  a_poll_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_o.cmd == TREE_POLL |->
      phase_q inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND})
  else $error("bk_epoch_root: poll sent in phase %0d", phase_q);

  a_poll_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_o.cmd == TREE_POLL |=> (tree_down_o.cmd != TREE_POLL) [* POLL_GAP - 1])
  else $error("bk_epoch_root: polls closer than %0d cycles", POLL_GAP);

  a_resume_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_o.cmd == TREE_RESUME |-> phase_q == PHASE_RUN && $past(
      phase_q == PHASE_RESUME
  ))
  else $error("bk_epoch_root: resume sent outside the resume phase");

  a_timeout_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_q |=> timeout_q)
  else $error("bk_epoch_root: timeout flag cleared before reset");

  // Every map word goes out before the resume
  logic [WORD_INDEX_W-1:0] loads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_q <= '0;
    end else if (tree_down_o.cmd == TREE_MAP && tree_down_o.arg == MAP_LOAD) begin
      loads_q <= loads_q + WORD_INDEX_W'(1);
    end
  end

  a_map_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_o.cmd == TREE_RESUME |-> 32'(loads_q) == MAP_WORDS)
  else $error("bk_epoch_root: resume after %0d of %0d map words", loads_q, MAP_WORDS);

endmodule
