// Epoch sequencer and APB slave

module bk_epoch_root
  import bk_pkg::*;
#(
  parameter int unsigned COLS           = 12,
  parameter int unsigned ROWS           = 8,
  parameter int unsigned FLIT_W         = 256,
  parameter int unsigned FIFO_DEPTH     = 4,
  parameter int unsigned MAX_LEN        = DEFAULT_MAX_LEN,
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

  // The pause phase lasts while the pause command crosses the tree
  localparam int unsigned PAUSE_WAIT = DEPTH + 1;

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

  // DRAIN register fields
  localparam int unsigned DRAIN_BUSY_BIT = 8;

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
  logic         [ EPOCH_COUNT_W-1:0] epoch_count_q;
  logic         [   BUSY_TILE_W-1:0] drain_q;
  logic         [   BUSY_TILE_W-1:0] drain_d;
  logic         [               1:0] idle_polls;
  tree_down_t                        tree_cmd_d;

  // Global window
  logic         [    APB_DATA_W-1:0] epoch_word;
  logic         [    APB_DATA_W-1:0] drain_word;
  logic                              tree_free;
  logic                              issue;
  tree_down_t                        access_cmd;
  logic                              access_busy;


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
      PHASE_RUN:    return PHASE_PAUSE;
      PHASE_PAUSE:  return PHASE_DRAIN;
      PHASE_DRAIN:  return PHASE_FORM;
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
  assign idle_polls = (pending_q && tree_up_i.idle) ? quiet_polls_q + 2'd1 : 2'd0;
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
    drain_d       = drain_q;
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

      // Gather one map word per round and broadcast it, once no router
      // window answer can mix into the gathered words
      PHASE_MAP: begin
        step_d   = (32'(step_q) == MAP_ROUND - 1) ? '0 : step_q + STEP_W'(1'b1);
        gather_d = gather_q | tree_up_i.rdata;
        if (step_q == '0 && access_busy) begin
          step_d = step_q;
        end else if (step_q == '0) begin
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

      // Start an epoch on a retire request
      PHASE_RUN: begin
        if (RUNTIME_RETIRE && tree_up_i.retire) begin
          phase_d = PHASE_PAUSE;
        end
      end

      // Let the pause command cross the tree
      PHASE_PAUSE: begin
        if (gap_q == '0) begin
          phase_d = PHASE_DRAIN;
        end else begin
          gap_d = gap_q - GAP_W'(1'b1);
        end
      end

      // Poll until two polls in a row find every router idle, and show the
      // lowest busy tile of each poll
      PHASE_DRAIN: begin
        if (gap_q == '0) begin
          if (pending_q) begin
            drain_d                 = '0;
            drain_d[DRAIN_BUSY_BIT] = !tree_up_i.idle;
            if (!tree_up_i.idle) begin
              drain_d[TILE_INDEX_W-1:0] = tree_up_i.busy_tile[TILE_INDEX_W-1:0];
            end
          end
          if (idle_polls == 2'd2) begin
            phase_d = next_phase(phase_q, 1'b0, 1'b0);
          end else begin
            tree_down_d.cmd = TREE_POLL;
            gap_d           = GAP_W'(POLL_GAP - 1);
            pending_d       = 1'b1;
            quiet_polls_d   = idle_polls;
          end
        end else begin
          gap_d = gap_q - GAP_W'(1'b1);
        end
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
      if (phase_d == PHASE_PAUSE) begin
        tree_down_d.cmd = TREE_PAUSE;
        gap_d           = GAP_W'(PAUSE_WAIT);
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
      drain_q        <= '0;
      epoch_count_q  <= '0;
    end else begin
      phase_q        <= phase_d;
      wait_q         <= wait_d;
      tree_down_q    <= tree_cmd_d;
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
      drain_q        <= drain_d;
      if (phase_d == PHASE_PAUSE && phase_q != PHASE_PAUSE && epoch_count_q != '1) begin
        epoch_count_q <= epoch_count_q + EPOCH_COUNT_W'(1'b1);
      end
    end
  end

  assign tree_down_o = tree_down_q;

  // Assemble the status registers
  always_comb begin
    epoch_word                    = '0;
    epoch_word[3:0]               = phase_q;
    epoch_word[EPOCH_TIMEOUT_BIT] = timeout_q;
    epoch_word[31:16]             = epoch_count_q;
  end

  assign drain_word = APB_DATA_W'(drain_q);

  // Leave the tree to a router window access in a cycle the sequencer does
  // not use. The map phase shares rdata, so no access starts in it.
  assign tree_free  = tree_down_d.cmd == TREE_NOP && phase_q != PHASE_MAP && phase_d != PHASE_MAP;
  assign tree_cmd_d = issue ? access_cmd : tree_down_d;

  bk_epoch_apb #(
    .COLS      (COLS),
    .ROWS      (ROWS),
    .FLIT_W    (FLIT_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .MAX_LEN   (MAX_LEN)
  ) u_apb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .paddr_i      (paddr_i),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .pprot_i      (pprot_i),
    .prdata_o     (prdata_o),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .epoch_i      (epoch_word),
    .drain_i      (drain_word),
    .tree_free_i  (tree_free),
    .rvalid_i     (tree_up_i.rvalid),
    .rerr_i       (tree_up_i.rerr),
    .rdata_i      (tree_up_i.rdata),
    .issue_o      (issue),
    .access_cmd_o (access_cmd),
    .access_busy_o(access_busy)
  );

  // Ignored inputs and fields for later phases
  logic unused;
  assign unused = ^{BEAD_MIGRATION, RUNTIME_RETIRE, tree_up_i.busy_tile[BUSY_TILE_W-1]};

  a_no_access_in_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == PHASE_MAP && step_q != '0 |-> !access_busy)
  else $error("bk_epoch_root: router window access during a map gather");

  // Keep last cycle's sequencer state for the assertions. These copies have
  // no reset, so each one equals $past of its signal in every cycle.
  epoch_phase_e past_phase_q;
  logic         past_pass_changed_q;
  logic         past_joined_q;
  logic         past_quiet_poll_q;
  logic         past_idle_poll_q;
  logic         phase_entered;
  epoch_phase_e phase_expected;

  always_ff @(posedge clk_i) begin
    past_phase_q        <= phase_q;
    past_pass_changed_q <= pass_changed_q;
    past_joined_q       <= joined_q;
    past_quiet_poll_q   <= pending_q && tree_up_i.stable && quiet_polls_q == 2'd1;
    past_idle_poll_q    <= pending_q && tree_up_i.idle && quiet_polls_q == 2'd1;
  end

  assign phase_entered  = phase_q != past_phase_q;
  assign phase_expected = next_phase(past_phase_q, past_pass_changed_q, past_joined_q);

  // Sequencer
  a_phase_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_entered |-> phase_q == phase_expected)
  else $error("bk_epoch_root: phase %0d follows phase %0d", phase_q, $past(phase_q));

  a_phase_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_entered && phase_q inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND,
                                     PHASE_MAP}
    |-> tree_down_o.cmd == TREE_PHASE && tree_down_o.arg == 8'(phase_q))
  else $error("bk_epoch_root: phase %0d entered without its command", phase_q);

  a_phase_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_entered && past_phase_q inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN,
                                          PHASE_EXTEND}
    |-> past_quiet_poll_q)
  else $error("bk_epoch_root: phase %0d left without two quiet polls", $past(phase_q));

  a_boot_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == PHASE_BOOT && !tree_up_i.stable |=> (phase_q == PHASE_BOOT) [* STABLE_WAIT])
  else $error("bk_epoch_root: boot left before the stable window elapsed");

  a_poll_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_o.cmd == TREE_POLL |->
      phase_q inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND, PHASE_DRAIN})
  else $error("bk_epoch_root: poll sent in phase %0d", phase_q);

  a_poll_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_o.cmd == TREE_POLL |=> (tree_down_o.cmd != TREE_POLL) [* POLL_GAP - 1])
  else $error("bk_epoch_root: polls closer than %0d cycles", POLL_GAP);

  a_drain_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_entered && past_phase_q == PHASE_DRAIN |-> past_idle_poll_q)
  else $error("bk_epoch_root: drain left without two idle polls");

  a_pause_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q == PHASE_PAUSE && past_phase_q == PHASE_RUN |-> tree_down_o.cmd == TREE_PAUSE)
  else $error("bk_epoch_root: pause phase entered without its command");

  if (!RUNTIME_RETIRE) begin : g_no_epoch
    a_retire_built :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(phase_q inside {PHASE_PAUSE, PHASE_DRAIN}))
    else $error("bk_epoch_root: epoch without run-time retirement");
  end

  a_resume_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_o.cmd == TREE_RESUME |-> phase_q == PHASE_RUN && past_phase_q == PHASE_RESUME)
  else $error("bk_epoch_root: resume sent outside the resume phase");

  a_timeout_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_q |=> timeout_q)
  else $error("bk_epoch_root: timeout flag cleared before reset");

  // Every map word goes out before the resume
  logic [WORD_INDEX_W-1:0] loads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_q <= '0;
    end else if (tree_down_o.cmd == TREE_PAUSE) begin
      loads_q <= '0;
    end else if (tree_down_o.cmd == TREE_MAP && tree_down_o.arg == MAP_LOAD) begin
      loads_q <= loads_q + WORD_INDEX_W'(1);
    end
  end

  a_map_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_o.cmd == TREE_RESUME |-> 32'(loads_q) == MAP_WORDS)
  else $error("bk_epoch_root: resume after %0d of %0d map words", loads_q, MAP_WORDS);

  // Cover every phase as the sequencer enters it, and the three ways into formation
  c_boot_form :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    phase_entered && phase_q == PHASE_FORM && past_phase_q == PHASE_BOOT);

  c_reform :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    phase_entered && phase_q == PHASE_FORM && past_phase_q == PHASE_CUT);

  c_recompute :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    phase_entered && phase_q == PHASE_FORM && past_phase_q == PHASE_DRAIN);

  c_cut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_entered && phase_q == PHASE_CUT);

  c_class :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_entered && phase_q == PHASE_CLASS);

  c_join :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_entered && phase_q == PHASE_JOIN);

  c_extend :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_entered && phase_q == PHASE_EXTEND);

  c_map :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_entered && phase_q == PHASE_MAP);

  c_resume :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_entered && phase_q == PHASE_RESUME);

  c_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_entered && phase_q == PHASE_RUN);

  c_pause :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_entered && phase_q == PHASE_PAUSE);

  c_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase_entered && phase_q == PHASE_DRAIN);

endmodule
