// Per-router epoch node and ingress

module bk_epoch
  import bk_pkg::*;
#(
  parameter int unsigned COLS           = 12,
  parameter int unsigned ROWS           = 8,
  parameter int unsigned FLIT_W         = 256,
  parameter int unsigned FIFO_DEPTH     = 4,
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
  input  router_view_t              view_i
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned TILES = COLS * ROWS;
  localparam int unsigned DEPTH = (ROWS - 1) + (COLS - 1);
  localparam int unsigned POLL_GAP = 2 * DEPTH + 4;
  localparam int unsigned MAP_WORDS = (TILES + TREE_DATA_W - 1) / TREE_DATA_W;
  localparam int unsigned INDEX_W = 2 * COORD_W;
  localparam int unsigned BIT_W = $clog2(TREE_DATA_W);

  tree_down_t                     tree_down_q;
  tree_up_t                       own_up;
  tree_up_t                       tree_up_d;
  tree_up_t                       tree_up_q;
  logic                           resume;
  epoch_phase_e                   phase_q;
  epoch_phase_e                   phase_d;
  logic                           poll;
  logic                           quiet_q;
  logic                           gather;
  logic                           load;
  logic         [    INDEX_W-1:0] tile_index;
  logic                           own_word;
  logic         [TREE_DATA_W-1:0] own_bit;
  logic         [      TILES-1:0] disabled_q;
  logic                           open_q;
  logic                           open_d;
  logic                           ack_q;
  logic                           ack_d;
  logic         [    COUNT_W-1:0] mismatch_count;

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
  always_comb begin
    phase_d = phase_q;
    if (tree_down_i.cmd == TREE_PHASE) begin
      phase_d = epoch_phase_e'(tree_down_i.arg[$bits(epoch_phase_e)-1:0]);
    end else if (resume) begin
      phase_d = PHASE_RUN;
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
  assign tile_index = INDEX_W'(coord_i.y) * INDEX_W'(COLS) + INDEX_W'(coord_i.x);
  assign own_word = tree_down_i.addr == TREE_ADDR_W'(tile_index[INDEX_W-1:BIT_W]);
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

  // Reduce own state with both children
  assign own_up = '{
          idle: idle_i,
          stable: phase_q == PHASE_BOOT ? region_ready_i : quiet_q,
          retire: 1'b0,
          rvalid: 1'b0,
          rerr: 1'b0,
          rdata: own_bit
      };

  assign tree_up_d = '{
          idle: own_up.idle && tree_up_east_i.idle && tree_up_north_i.idle,
          stable: own_up.stable && tree_up_east_i.stable && tree_up_north_i.stable,
          retire: own_up.retire || tree_up_east_i.retire || tree_up_north_i.retire,
          rvalid: own_up.rvalid || tree_up_east_i.rvalid || tree_up_north_i.rvalid,
          rerr: own_up.rerr || tree_up_east_i.rerr || tree_up_north_i.rerr,
          rdata: own_up.rdata | tree_up_east_i.rdata | tree_up_north_i.rdata
      };

  // Report nothing settled until the first reduction is registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_up_q <= '0;
    end else begin
      tree_up_q <= tree_up_d;
    end
  end

  assign tree_up_o = tree_up_q;

  // Open the ingress when the resume command passes
  assign resume    = tree_down_i.cmd == TREE_RESUME;
  assign open_d    = open_q || resume;
  assign ack_d     = ack_q || (status_i.retired && open_d);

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

  bk_ingress #(
    .COLS      (COLS),
    .ROWS      (ROWS),
    .FLIT_W    (FLIT_W),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_ingress (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .coord_i         (coord_i),
    .open_i          (open_q),
    .enabled_i       (status_i.enabled),
    .disabled_map_i  (disabled_q),
    .inj_tvalid_i    (inj_tvalid_i),
    .inj_tready_o    (inj_tready_o),
    .inj_tdata_i     (inj_tdata_i),
    .inj_tlast_i     (inj_tlast_i),
    .err_valid_o     (err_valid_o),
    .err_ready_i     (err_ready_i),
    .err_data_o      (err_data_o),
    .loc_ctl_o       (loc_ctl_o),
    .loc_data_o      (loc_data_o),
    .loc_credit_i    (loc_credit_i),
    .mismatch_count_o(mismatch_count)
  );

  // Inputs kept for the router window and run-time retirement
  logic unused;
  assign unused = ^{
    mismatch_count, retire_req_i, status_i.harvested, status_i.sacrificed, RUNTIME_RETIRE, view_i
  };

  // Run-time retirement is not built yet
  assign retire_o = 1'b0;

  // Assertions
  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ack_o |=> retire_ack_o)
  else $error("bk_epoch: retire_ack_o fell before reset");

  a_ack_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_ack_o |-> open_q)
  else $error("bk_epoch: retire_ack_o raised before the ingress opened");

  a_ack_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_q && status_i.retired |=> retire_ack_o)
  else $error("bk_epoch: retired tile not acknowledged after resume");

  a_cmd_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tree_down_i.cmd))
  else $error("bk_epoch: unknown tree command");

  a_relay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> tree_down_o == $past(
      tree_down_i
  ))
  else $error("bk_epoch: tree command not relayed in one cycle");

  // Phases in boot order
  a_phase_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tree_down_i.cmd == TREE_PHASE |->
      (phase_q == PHASE_BOOT && phase_d == PHASE_FORM)
      || (phase_q == PHASE_FORM && phase_d == PHASE_CUT)
      || (phase_q == PHASE_CUT && phase_d inside {PHASE_FORM, PHASE_CLASS, PHASE_EXTEND})
      || (phase_q == PHASE_CLASS && phase_d == PHASE_JOIN)
      || (phase_q == PHASE_JOIN && phase_d == PHASE_CUT)
      || (phase_q == PHASE_EXTEND && phase_d == PHASE_MAP))
  else $error("bk_epoch: phase %0d follows phase %0d", tree_down_i.arg, phase_q);

  a_resume_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resume |-> phase_q == PHASE_MAP)
  else $error("bk_epoch: resume in phase %0d", phase_q);

  a_poll_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    poll |-> phase_q inside {PHASE_FORM, PHASE_CUT, PHASE_CLASS, PHASE_JOIN, PHASE_EXTEND})
  else $error("bk_epoch: poll in phase %0d", phase_q);

  a_poll_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) poll |=> !poll [* POLL_GAP - 1])
  else $error("bk_epoch: polls closer than %0d cycles", POLL_GAP);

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

  // Track loaded words and pad the map for the checks below
  logic [        MAP_WORDS-1:0] map_loaded_q;
  logic [MAX_COLS*MAX_ROWS-1:0] disabled_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

endmodule
