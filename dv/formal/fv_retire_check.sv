// Step order of the retirement sequencer

module fv_retire_check
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned TILES = 4,
  localparam int unsigned ONE   = 1
) (
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic         [TILES-1:0] retire_req_i,
  input logic         [TILES-1:0] retire_ack_o,
  input logic         [TILES-1:0] req_retire_req_o,
  input logic         [TILES-1:0] req_retire_ack_i,
  input tile_status_t [TILES-1:0] req_status_i,
  input logic         [TILES-1:0] rsp_retire_req_o,
  input logic         [TILES-1:0] rsp_retire_ack_i,
  input ni_idle_t     [TILES-1:0] idle_i
);

  logic             sampled_q;
  logic [TILES-1:0] boot_q;
  logic [TILES-1:0] retire_req_q;
  logic [TILES-1:0] req_out_q;
  logic [TILES-1:0] rsp_out_q;
  logic [TILES-1:0] ack_out_q;
  logic [TILES-1:0] served_q;
  logic [TILES-1:0] current_q;
  logic [TILES-1:0] acked_q;
  logic [TILES-1:0] before_q;
  logic [TILES-1:0] seen_idle_q;
  logic [TILES-1:0] disabled_q;
  logic             paused_q;

  logic [TILES-1:0] disabled;
  logic [TILES-1:0] paused;
  logic [TILES-1:0] idle;
  logic [TILES-1:0] req_rise;
  logic [TILES-1:0] rsp_rise;
  logic [TILES-1:0] ack_rise;
  logic [TILES-1:0] pending_q;
  logic [TILES-1:0] lowest_q;
  logic [TILES-1:0] newly;

  for (genvar t = 0; t < TILES; t++) begin : g_tile
    assign disabled[t] = req_status_i[t].disabled;
    assign paused[t]   = req_status_i[t].paused;
    assign idle[t]     = idle_i[t].drained && idle_i[t].tgt_idle;
  end

  assign req_rise  = req_retire_req_o & ~req_out_q & ~boot_q;
  assign rsp_rise  = rsp_retire_req_o & ~rsp_out_q & ~boot_q;
  assign ack_rise  = retire_ack_o & ~ack_out_q;
  assign pending_q = retire_req_q & ~served_q;
  assign lowest_q  = pending_q & ~(pending_q - TILES'(ONE));
  assign newly     = disabled_q & ~before_q;

  // Record the boot set and the steps seen so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q    <= 1'b0;
      boot_q       <= '0;
      retire_req_q <= '0;
      req_out_q    <= '0;
      rsp_out_q    <= '0;
      ack_out_q    <= '0;
      served_q     <= '0;
      current_q    <= '0;
      acked_q      <= '0;
      before_q     <= '0;
      seen_idle_q  <= '0;
      disabled_q   <= '0;
      paused_q     <= 1'b0;
    end else begin
      sampled_q    <= 1'b1;
      retire_req_q <= retire_req_i;
      req_out_q    <= req_retire_req_o;
      rsp_out_q    <= rsp_retire_req_o;
      ack_out_q    <= retire_ack_o;
      disabled_q   <= disabled;
      paused_q     <= paused != '0;
      if (!sampled_q) begin
        boot_q   <= retire_req_i;
        served_q <= retire_req_i;
      end else begin
        served_q <= served_q | req_rise;
      end
      if (req_rise != '0) begin
        current_q   <= req_rise;
        acked_q     <= req_rise & req_retire_ack_i;
        before_q    <= disabled_q;
        seen_idle_q <= '0;
      end else begin
        if ((req_retire_ack_i & current_q) != '0) acked_q <= current_q;
        if (acked_q != '0) seen_idle_q <= seen_idle_q | idle;
      end
      if ((ack_rise & current_q) != '0) current_q <= '0;
    end
  end

  // Raise one retirement at a time, the lowest waiting tile first
  a_retire_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_rise == '0 || (current_q == '0 && req_rise == lowest_q));

  // Raise a mesh request only for a requested tile, and hold every request
  a_retire_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_rise & ~retire_req_q) == '0 && (rsp_retire_req_o & ~req_retire_req_o) == '0);

  a_retire_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_out_q & ~req_retire_req_o) == '0 && (rsp_out_q & ~rsp_retire_req_o) == '0
      && (ack_out_q & ~retire_ack_o) == '0);

  // Ask the response mesh after the request mesh acknowledged and the newly
  // disabled interfaces drained with the epoch ended
  a_retire_rsp_after_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_rise == '0 || (rsp_rise == current_q && acked_q == current_q));

  a_retire_rsp_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_rise == '0 || ((newly & ~seen_idle_q) == '0 && !paused_q));

  // Acknowledge a requested tile after both meshes
  a_retire_ack_after_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ack_rise & ~boot_q & ~(current_q & rsp_out_q)) == '0);

  a_retire_ack_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ack_rise & ~(req_retire_ack_i & rsp_retire_ack_i & (served_q | boot_q))) == '0);

endmodule
