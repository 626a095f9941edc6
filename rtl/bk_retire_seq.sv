// Retirement sequencer of the two meshes

module bk_retire_seq
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned COLS           = 12,
  parameter  int unsigned ROWS           = 8,
  parameter  bit          RUNTIME_RETIRE = 1'b1,
  localparam int unsigned TILES          = COLS * ROWS
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic         [TILES-1:0] retire_req_i,
  output logic         [TILES-1:0] retire_ack_o,
  output logic         [TILES-1:0] req_retire_req_o,
  input  logic         [TILES-1:0] req_retire_ack_i,
  input  tile_status_t [TILES-1:0] req_status_i,
  output logic         [TILES-1:0] rsp_retire_req_o,
  input  logic         [TILES-1:0] rsp_retire_ack_i,
  input  tile_status_t [TILES-1:0] rsp_status_i,
  input  ni_idle_t     [TILES-1:0] idle_i
);

  typedef enum logic [2:0] {
    SEQ_BOOT     = 3'd0,
    SEQ_IDLE     = 3'd1,
    SEQ_REQ_MESH = 3'd2,
    SEQ_DRAIN    = 3'd3,
    SEQ_RSP_MESH = 3'd4,
    SEQ_ACK      = 3'd5
  } seq_state_e;

  seq_state_e             state_q;
  seq_state_e             state_d;
  logic                   sampled_q;
  logic       [TILES-1:0] boot_set_q;
  logic       [TILES-1:0] served_q;
  logic       [TILES-1:0] served_d;
  logic       [TILES-1:0] req_raise_q;
  logic       [TILES-1:0] req_raise_d;
  logic       [TILES-1:0] rsp_raise_q;
  logic       [TILES-1:0] rsp_raise_d;
  logic       [TILES-1:0] ack_q;
  logic       [TILES-1:0] ack_d;
  logic       [TILES-1:0] before_q;
  logic       [TILES-1:0] before_d;
  logic       [TILES-1:0] drained_q;
  logic       [TILES-1:0] drained_d;
  logic       [TILES-1:0] tile_q;
  logic       [TILES-1:0] tile_d;
  logic                   req_opened_q;
  logic                   rsp_opened_q;

  logic       [TILES-1:0] req_disabled;
  logic       [TILES-1:0] rsp_disabled;
  logic       [TILES-1:0] req_paused;
  logic       [TILES-1:0] rsp_paused;
  logic       [TILES-1:0] ni_idle;
  logic       [TILES-1:0] pending;
  logic       [TILES-1:0] newly_disabled;
  logic       [TILES-1:0] below;
  logic       [TILES-1:0] lowest;

  for (genvar t = 0; t < TILES; t++) begin : g_tile
    assign req_disabled[t] = req_status_i[t].disabled;
    assign rsp_disabled[t] = rsp_status_i[t].disabled;
    assign req_paused[t]   = req_status_i[t].paused;
    assign rsp_paused[t]   = rsp_status_i[t].paused;
    assign ni_idle[t]      = idle_i[t].drained && idle_i[t].tgt_idle;
  end

  // Sample the boot fault set in the first cycle after reset. The meshes take
  // the same reset through a further synchronizer of their own, so they
  // sample this register two cycles later, both in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q  <= 1'b0;
      boot_set_q <= '0;
    end else if (!sampled_q) begin
      sampled_q  <= 1'b1;
      boot_set_q <= retire_req_i;
    end
  end

  // Note the end of boot in each mesh
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_opened_q <= 1'b0;
      rsp_opened_q <= 1'b0;
    end else begin
      if (req_paused != '1) begin
        req_opened_q <= 1'b1;
      end
      if (rsp_paused != '1) begin
        rsp_opened_q <= 1'b1;
      end
    end
  end

  // Pick the lowest pending request
  if (RUNTIME_RETIRE) begin : g_runtime
    assign pending = retire_req_i & ~served_q;
  end else begin : g_static
    assign pending = '0;
  end

  // Take the lowest pending request by a prefix OR of the requests below
  // each tile, in log2(TILES) steps. A subtraction over all tiles would
  // ripple through a chain as long as the tile count.
  always_comb begin
    below = pending << 1;
    for (int unsigned span = 1; span < TILES; span *= 2) begin
      below |= below << span;
    end
  end

  assign lowest         = pending & ~below;

  assign newly_disabled = req_disabled & ~before_q;

  // Step through one retirement
  always_comb begin
    state_d     = state_q;
    tile_d      = tile_q;
    served_d    = served_q;
    req_raise_d = req_raise_q;
    rsp_raise_d = rsp_raise_q;
    ack_d       = ack_q | (boot_set_q & req_retire_ack_i & rsp_retire_ack_i);
    before_d    = before_q;
    drained_d   = drained_q;

    unique case (state_q)
      SEQ_BOOT: begin
        if (sampled_q) begin
          served_d = boot_set_q;
        end
        if (sampled_q && req_opened_q && rsp_opened_q) begin
          state_d = SEQ_IDLE;
        end
      end
      SEQ_IDLE: begin
        if (pending != '0) begin
          tile_d      = lowest;
          served_d    = served_q | lowest;
          req_raise_d = req_raise_q | lowest;
          before_d    = req_disabled;
          drained_d   = '0;
          state_d     = SEQ_REQ_MESH;
        end
      end
      SEQ_REQ_MESH: begin
        if ((req_retire_ack_i & tile_q) != '0) begin
          state_d = SEQ_DRAIN;
        end
      end
      // Wait until the epoch has ended at every tile and each newly disabled
      // interface has been idle once. An interface seen idle stays so, because
      // every ingress now refuses packets to and from its tile.
      SEQ_DRAIN: begin
        drained_d = drained_q | (newly_disabled & ni_idle);
        if (req_paused == '0 && (newly_disabled & ~(drained_q | ni_idle)) == '0) begin
          rsp_raise_d = rsp_raise_q | tile_q;
          state_d     = SEQ_RSP_MESH;
        end
      end
      SEQ_RSP_MESH: begin
        if ((rsp_retire_ack_i & tile_q) != '0) begin
          state_d = SEQ_ACK;
        end
      end
      SEQ_ACK: begin
        ack_d   = ack_d | tile_q;
        state_d = SEQ_IDLE;
      end
      default: state_d = SEQ_BOOT;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SEQ_BOOT;
      tile_q      <= '0;
      served_q    <= '0;
      req_raise_q <= '0;
      rsp_raise_q <= '0;
      ack_q       <= '0;
      before_q    <= '0;
      drained_q   <= '0;
    end else begin
      state_q     <= state_d;
      tile_q      <= tile_d;
      served_q    <= served_d;
      req_raise_q <= req_raise_d;
      rsp_raise_q <= rsp_raise_d;
      ack_q       <= ack_d;
      before_q    <= before_d;
      drained_q   <= drained_d;
    end
  end

  // Hold every request raised until reset, as the meshes expect of a level request
  assign req_retire_req_o = boot_set_q | req_raise_q;
  assign rsp_retire_req_o = boot_set_q | rsp_raise_q;
  assign retire_ack_o     = ack_q;

  // Assertions
  a_sets_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_ACK || state_q == SEQ_IDLE |-> req_disabled == rsp_disabled)
  else
    $error(
        "bk_retire_seq: disabled sets differ, request mesh %b, response mesh %b",
        req_disabled,
        rsp_disabled
    );

  a_one_retirement :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      tile_q
  ) && $onehot0(
      req_raise_q & ~rsp_raise_q
  ))
  else $error("bk_retire_seq: more than one retirement in progress");

  a_response_after_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rsp_raise_q & ~req_retire_ack_i) == '0)
  else $error("bk_retire_seq: response mesh asked before the request mesh acknowledged");

  a_drained_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_DRAIN && state_d == SEQ_RSP_MESH |->
      (newly_disabled & ~(drained_q | ni_idle)) == '0)
  else $error("bk_retire_seq: response mesh asked before the newly disabled interfaces were idle");

  a_ack_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ack_q & ~(req_retire_ack_i & rsp_retire_ack_i)) == '0)
  else $error("bk_retire_seq: acknowledge before both meshes acknowledged");

  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_raise_q & ~req_raise_d) == '0 && (rsp_raise_q & ~rsp_raise_d) == '0 &&
      (ack_q & ~ack_d) == '0)
  else $error("bk_retire_seq: request or acknowledge withdrawn before reset");

  a_state_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {state_q, retire_req_i, req_retire_ack_i, rsp_retire_ack_i}
  ))
  else $error("bk_retire_seq: unknown state or handshake");

  // Cover each step
  c_boot_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == SEQ_IDLE && boot_set_q != '0);

  c_request_mesh :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_REQ_MESH && state_d == SEQ_DRAIN);

  c_drain_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_DRAIN && (newly_disabled & ~(drained_q | ni_idle)) != '0);

  c_drain_joined :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_DRAIN && (newly_disabled & ~tile_q) != '0);

  c_response_mesh :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == SEQ_RSP_MESH && state_d == SEQ_ACK);

  c_acknowledge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == SEQ_ACK);

  c_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    state_q != SEQ_IDLE && state_q != SEQ_BOOT && (pending & ~tile_q) != '0);

endmodule
