// Per-router epoch node and ingress

module bk_epoch
  import bk_pkg::*;
#(
  parameter int unsigned COLS           = 12,
  parameter int unsigned ROWS           = 8,
  parameter int unsigned FLIT_W         = 256,
  parameter int unsigned FIFO_DEPTH     = 4,
  parameter int unsigned MAX_LEN        = DEFAULT_MAX_LEN,
  parameter bit          RUNTIME_RETIRE = 1'b1
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  coord_t                    coord_i,
  input  tree_down_t                tree_down_i,
  output tree_down_t                tree_down_o,
  input  tree_up_t                  tree_up_east_i,
  input  tree_up_t                  tree_up_north_i,
  output tree_up_t                  tree_up_o,
  input  logic                      inj_tvalid_i,
  output logic                      inj_tready_o,
  input  logic         [FLIT_W-1:0] inj_tdata_i,
  input  logic                      inj_tlast_i,
  output logic                      err_valid_o,
  input  logic                      err_ready_i,
  output err_resp_t                 err_data_o,
  output link_ctl_t                 loc_ctl_o,
  output logic         [FLIT_W-1:0] loc_data_o,
  input  logic                      loc_credit_i,
  input  node_status_t              status_i,
  input  logic                      region_ready_i,
  output epoch_phase_e              phase_o,
  output logic                      poll_o,
  input  logic                      quiet_i,
  input  logic                      idle_i,
  input  logic                      retire_req_i,
  output logic                      retire_ack_o,
  output logic                      retire_o,
  output tile_status_t              tile_status_o,
  input  router_view_t              view_i
);

  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned DEPTH = (ROWS - 1) + (COLS - 1);
  localparam int unsigned POLL_GAP = 2 * DEPTH + 4;
  localparam int unsigned MAP_WORDS = (TILES + TREE_DATA_W - 1) / TREE_DATA_W;
  localparam int unsigned BIT_W = $clog2(TREE_DATA_W);

  tree_down_t                      tree_down_q;
  tree_up_t                        own_up;
  tree_up_t                        tree_up_d;
  tree_up_t                        tree_up_q;
  logic                            resume;
  logic                            pause;
  epoch_phase_e                    phase_q;
  epoch_phase_e                    phase_d;
  logic                            poll;
  logic                            quiet_q;
  logic                            gather;
  logic                            load;
  logic         [TILE_INDEX_W-1:0] tile_index;
  logic                            own_word;
  logic         [ TREE_DATA_W-1:0] own_bit;
  logic         [       TILES-1:0] disabled_q;
  logic                            open_q;
  logic                            open_d;
  logic                            ack_q;
  logic                            ack_d;
  logic                            sampled_q;
  logic                            status_paused_q;
  logic                            status_disabled_q;
  logic                            ingress_idle;
  logic                            ingress_busy;
  logic                            node_idle;
  logic                            report_idle;
  logic                            retire_up;
  logic                            ack_cause;
  logic                            inject;
  logic                            refuse;
  logic                            mismatch;
  logic                            regs_rvalid;
  logic                            regs_rerr;
  logic         [ TREE_DATA_W-1:0] regs_rdata;

  // Relay commands one hop per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_down_q <= TREE_DOWN_IDLE;
    end else begin
      tree_down_q <= tree_down_i;
    end
  end

  assign tree_down_o = tree_down_q;

  // Follow the phase commands
  assign resume      = tree_down_i.cmd == TREE_RESUME;
  assign pause       = tree_down_i.cmd == TREE_PAUSE;

  always_comb begin
    phase_d = phase_q;
    if (tree_down_i.cmd == TREE_PHASE) begin
      phase_d = epoch_phase_e'(tree_down_i.arg[$bits(epoch_phase_e)-1:0]);
    end else if (resume) begin
      phase_d = PHASE_RUN;
    end else if (pause) begin
      phase_d = PHASE_PAUSE;
    end
  end

  // Latch the region's quiet bit as a poll passes
  assign poll = tree_down_i.cmd == TREE_POLL;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_BOOT;
      quiet_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      if (poll) begin
        quiet_q <= quiet_i;
      end
    end
  end

  assign phase_o = phase_q;
  assign poll_o = poll;

  // Offer the disabled bit when the root gathers its word
  assign gather = tree_down_i.cmd == TREE_MAP && tree_down_i.arg == MAP_GATHER;
  assign load = tree_down_i.cmd == TREE_MAP && tree_down_i.arg == MAP_LOAD;
  assign tile_index = TILE_INDEX_W'(coord_i.y) * TILE_INDEX_W'(COLS) + TILE_INDEX_W'(coord_i.x);
  assign own_word = tree_down_i.addr == TREE_ADDR_W'(tile_index[TILE_INDEX_W-1:BIT_W]);
  assign own_bit = TREE_DATA_W'(gather && own_word && !status_i.enabled) << tile_index[BIT_W-1:0];

  // Store the map words as they pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disabled_q <= '0;
    end else if (load) begin
      for (int unsigned tile = 0; tile < TILES; tile++) begin
        if (tree_down_i.addr == TREE_ADDR_W'(tile / TREE_DATA_W)) begin
          disabled_q[tile] <= tree_down_i.wdata[tile%TREE_DATA_W];
        end
      end
    end
  end

  // A disabled router is idle whatever its tile does
  assign node_idle = !status_i.enabled || (idle_i && ingress_idle);

  if (RUNTIME_RETIRE) begin : g_retire
    logic busy_q;
    logic report_q;
    logic joined_q;

    // Collect busy cycles between drain polls, from the pause on
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q   <= 1'b0;
        report_q <= 1'b0;
      end else begin
        busy_q <= !(pause || poll) && (busy_q || !node_idle);
        if (pause) begin
          report_q <= 1'b0;
        end else if (poll && phase_q == PHASE_PAUSE) begin
          report_q <= !busy_q && node_idle;
        end
      end
    end

    assign report_idle = (phase_q == PHASE_PAUSE) ? report_q : node_idle;

    // Join the epoch with the request held as the pause passes
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        joined_q <= 1'b0;
      end else if (pause && retire_req_i && status_i.enabled) begin
        joined_q <= 1'b1;
      end
    end

    assign retire_up = retire_req_i && status_i.enabled && !joined_q;
    assign ack_cause = status_i.retired || (retire_req_i && !status_i.enabled);
    assign retire_o  = joined_q;

    a_joined_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) joined_q |=> joined_q)
    else $error("bk_epoch: retirement withdrawn before reset");

    a_join_at_pause :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(joined_q) |-> $past(pause))
    else $error("bk_epoch: tile joined an epoch outside the pause wave");

  end else begin : g_boot_only
    logic unused_request;
    assign unused_request = retire_req_i;
    assign report_idle    = node_idle;
    assign retire_up      = 1'b0;
    assign ack_cause      = status_i.retired;
    assign retire_o       = 1'b0;

    a_no_pause :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !pause)
    else $error("bk_epoch: pause without run-time retirement");
  end

  // Reduce own state with both children
  assign own_up = '{
          idle: report_idle,
          busy_tile: report_idle ? '1 : BUSY_TILE_W'(tile_index),
          stable: phase_q == PHASE_BOOT ? region_ready_i : quiet_q,
          retire: retire_up,
          rvalid: regs_rvalid,
          rerr: regs_rerr,
          rdata: own_bit | regs_rdata
      };

  always_comb begin
    tree_up_d = own_up;
    tree_up_d.idle = own_up.idle && tree_up_east_i.idle && tree_up_north_i.idle;
    tree_up_d.busy_tile = (tree_up_east_i.busy_tile < tree_up_north_i.busy_tile)
                        ? tree_up_east_i.busy_tile : tree_up_north_i.busy_tile;
    if (own_up.busy_tile < tree_up_d.busy_tile) begin
      tree_up_d.busy_tile = own_up.busy_tile;
    end
    tree_up_d.stable = own_up.stable && tree_up_east_i.stable && tree_up_north_i.stable;
    tree_up_d.retire = own_up.retire || tree_up_east_i.retire || tree_up_north_i.retire;
    tree_up_d.rvalid = own_up.rvalid || tree_up_east_i.rvalid || tree_up_north_i.rvalid;
    tree_up_d.rerr   = own_up.rerr || tree_up_east_i.rerr || tree_up_north_i.rerr;
    tree_up_d.rdata  = own_up.rdata | tree_up_east_i.rdata | tree_up_north_i.rdata;
  end

  // Report nothing settled until the first reduction is registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_up_q <= '0;
    end else begin
      tree_up_q <= tree_up_d;
    end
  end

  assign tree_up_o = tree_up_q;

  // Open the ingress when a resume passes, close it when a pause passes
  assign open_d    = (open_q || resume) && !pause;
  assign ack_d     = ack_q || (ack_cause && open_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      ack_q  <= 1'b0;
    end else begin
      open_q <= open_d;
      ack_q  <= ack_d;
    end
  end

  assign retire_ack_o = ack_q;

  // Register the tile status. The region unit shows a node not enabled until
  // it samples the fault set at the first edge after reset, so sampled_q keeps
  // that first cycle out of disabled. The busy bit is the ingress's own
  // register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q         <= 1'b0;
      status_paused_q   <= 1'b1;
      status_disabled_q <= 1'b0;
    end else begin
      sampled_q         <= 1'b1;
      status_paused_q   <= !open_q;
      status_disabled_q <= sampled_q && !status_i.enabled;
    end
  end

  assign tile_status_o = '{
          busy: ingress_busy,
          paused: status_paused_q,
          disabled: status_disabled_q
      };

  bk_ingress #(
    .COLS      (COLS),
    .ROWS      (ROWS),
    .FLIT_W    (FLIT_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .MAX_LEN   (MAX_LEN)
  ) u_ingress (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .coord_i       (coord_i),
    .open_i        (open_q),
    .enabled_i     (status_i.enabled),
    .disabled_map_i(disabled_q),
    .inj_tvalid_i  (inj_tvalid_i),
    .inj_tready_o  (inj_tready_o),
    .inj_tdata_i   (inj_tdata_i),
    .inj_tlast_i   (inj_tlast_i),
    .err_valid_o   (err_valid_o),
    .err_ready_i   (err_ready_i),
    .err_data_o    (err_data_o),
    .loc_ctl_o     (loc_ctl_o),
    .loc_data_o    (loc_data_o),
    .loc_credit_i  (loc_credit_i),
    .idle_o        (ingress_idle),
    .busy_o        (ingress_busy),
    .inject_o      (inject),
    .refuse_o      (refuse),
    .mismatch_o    (mismatch)
  );

  bk_regs u_regs (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .coord_i    (coord_i),
    .tree_down_i(tree_down_i),
    .view_i     (view_i),
    .inject_i   (inject),
    .refuse_i   (refuse),
    .mismatch_i (mismatch),
    .rvalid_o   (regs_rvalid),
    .rerr_o     (regs_rerr),
    .rdata_o    (regs_rdata)
  );

  // Status fields shown only in the router window
  logic unused;
  assign unused = ^{status_i.harvested, status_i.sacrificed};

  // Keep last cycle's command for the relay check. The copy has no reset, so
  // it equals $past of the command in every cycle.
  tree_down_t past_tree_down_q;

  always_ff @(posedge clk_i) begin
    past_tree_down_q <= tree_down_i;
  end

  // Assertions
  a_open_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> phase_q == PHASE_RUN)
  else $error("bk_epoch: ingress open in phase %0d", phase_q);

  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ack_o |=> retire_ack_o)
  else $error("bk_epoch: retire_ack_o fell before reset");

  a_ack_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ack_o |-> !status_i.enabled)
  else $error("bk_epoch: retire_ack_o high for an enabled tile");

  a_ack_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q && status_i.retired |=> retire_ack_o)
  else $error("bk_epoch: retired tile not acknowledged after resume");

  a_cmd_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tree_down_i.cmd))
  else $error("bk_epoch: unknown tree command");

  a_relay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> tree_down_o == past_tree_down_q)
  else $error("bk_epoch: tree command not relayed in one cycle");

  // Formation starts from boot or a pause, the other region phases follow it
  a_phase_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_i.cmd == TREE_PHASE |->
      (phase_q inside {PHASE_BOOT, PHASE_PAUSE} && phase_d == PHASE_FORM)
      || (phase_q == PHASE_FORM && phase_d == PHASE_CUT)
      || (phase_q == PHASE_CUT && phase_d inside {PHASE_FORM, PHASE_CLASS, PHASE_EXTEND})
      || (phase_q == PHASE_CLASS && phase_d == PHASE_JOIN)
      || (phase_q == PHASE_JOIN && phase_d == PHASE_CUT)
      || (phase_q == PHASE_EXTEND && phase_d == PHASE_MAP))
  else $error("bk_epoch: phase %0d follows phase %0d", tree_down_i.arg, phase_q);

  a_resume_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume |-> phase_q == PHASE_MAP)
  else $error("bk_epoch: resume in phase %0d", phase_q);

  a_pause_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pause |-> phase_q == PHASE_RUN)
  else $error("bk_epoch: pause in phase %0d", phase_q);

  a_poll_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    poll |-> phase_q inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND,
                             PHASE_PAUSE})
  else $error("bk_epoch: poll in phase %0d", phase_q);

  a_poll_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) poll |=> !poll [* POLL_GAP - 1])
  else $error("bk_epoch: polls closer than %0d cycles", POLL_GAP);

  // A drained network stays empty, with every credit home, until the resume
  a_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    phase_q inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND, PHASE_MAP} |-> node_idle)
  else $error("bk_epoch: router (%0d,%0d) busy after the drain", coord_i.x, coord_i.y);

  // Map words only in the map phase, each loaded before resume
  a_map_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_i.cmd == TREE_MAP |-> phase_q == PHASE_MAP && (gather || load)
      && 32'(tree_down_i.addr) < MAP_WORDS)
  else
    $error(
        "bk_epoch: map command arg %0d word %0d in phase %0d",
        tree_down_i.arg,
        tree_down_i.addr,
        phase_q
    );

  a_map_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gather |-> !regs_rvalid)
  else $error("bk_epoch: window answer during a map gather");

  // Track loaded words of this epoch and pad the map for the checks below
  logic [        MAP_WORDS-1:0] map_loaded_q;
  logic [MAX_COLS*MAX_ROWS-1:0] disabled_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_loaded_q <= '0;
    end else if (pause) begin
      map_loaded_q <= '0;
    end else if (load) begin
      for (int unsigned word = 0; word < MAP_WORDS; word++) begin
        if (tree_down_i.addr == TREE_ADDR_W'(word)) begin
          map_loaded_q[word] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    disabled_full            = '0;
    disabled_full[TILES-1:0] = disabled_q;
  end

  a_map_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume |-> &map_loaded_q)
  else $error("bk_epoch: resume with map words %b loaded", map_loaded_q);

  a_own_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resume |-> disabled_full[tile_index] == !status_i.enabled)
  else
    $error(
        "bk_epoch: map holds %b for this tile, enabled %b",
        disabled_full[tile_index],
        status_i.enabled
    );

  // Follow the stream's packets and keep last cycle's status for the checks
  // below. The status copy has no reset, so it equals $past of the status.
  logic         stream_packet_q;
  tile_status_t past_tile_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_packet_q <= 1'b0;
    end else if (inj_tvalid_i && inj_tready_o) begin
      stream_packet_q <= !inj_tlast_i;
    end
  end

  always_ff @(posedge clk_i) begin
    past_tile_status_q <= tile_status_o;
  end

  a_paused_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_status_o.paused && !stream_packet_q |-> !inj_tready_o)
  else $error("bk_epoch: ready for a new packet while paused");

  a_disabled_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    past_tile_status_q.disabled |-> tile_status_o.disabled)
  else $error("bk_epoch: disabled status fell before reset");

  a_disabled_paused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tile_status_o.disabled != past_tile_status_q.disabled |-> tile_status_o.paused)
  else $error("bk_epoch: disabled status changed while the ingress was open");

  a_disabled_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tile_status_o.paused |-> tile_status_o.disabled == !status_i.enabled)
  else $error("bk_epoch: disabled status differs from the ingress's source check");

  a_ack_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ack_o |-> tile_status_o.disabled)
  else $error("bk_epoch: retire_ack_o high for a tile whose status is not disabled");

  // Cover both edges of paused and the rise of disabled, which falls only in reset
  c_paused_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tile_status_o.paused && !past_tile_status_q.paused);

  c_paused_fall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    !tile_status_o.paused && past_tile_status_q.paused);

  c_disabled_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tile_status_o.disabled && !past_tile_status_q.disabled);

  c_busy_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tile_status_o.busy && !past_tile_status_q.busy);

endmodule
