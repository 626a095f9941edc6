// NI target timeouts and isolation triggers

module bk_ni_tgt_time
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter int unsigned TGT_SLOTS = 16
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       tick_i,
  input  logic                       paused_i,
  input  logic       [         15:0] timeout_i,
  input  logic                       isolated_i,
  // Slot state
  input  logic       [TGT_SLOTS-1:0] alloc_i,
  input  logic       [TGT_SLOTS-1:0] started_i,
  input  logic       [TGT_SLOTS-1:0] waiting_i,
  input  logic                       full_i,
  input  logic                       oldest_timed_out_i,
  input  logic                       head_waiting_i,
  // Transfers held by the slave
  input  logic                       ar_stalled_i,
  input  logic                       aw_stalled_i,
  input  logic                       w_stalled_i,
  output logic       [TGT_SLOTS-1:0] timeout_o,
  output logic                       isolate_o,
  output iso_cause_e                 isolate_cause_o
);

  localparam int unsigned TIMER_W = 16;

  typedef logic [TGT_SLOTS-1:0] slot_vec_t;

  logic                                   timing;
  logic                                   count_tick;
  logic      [TGT_SLOTS-1:0][TIMER_W-1:0] timer_q;
  slot_vec_t                              running;
  slot_vec_t                              expired;
  slot_vec_t                              timeout_wait;

  assign timing     = timeout_i != '0;
  assign count_tick = tick_i && !paused_i;

  // Count ticks once the slave has taken the request, holding at the timeout.
  // Isolation runs every timer, so that each slot is answered. A timer that is
  // not running stays at zero, which also restarts a slot that isolation
  // counted but whose request the slave had not taken when isolation ended.
  assign running    = started_i | {TGT_SLOTS{isolated_i}};

  for (genvar s = 0; s < TGT_SLOTS; s++) begin : g_timer
    assign expired[s] = timing && running[s] && timer_q[s] >= timeout_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q[s] <= '0;
      end else if (alloc_i[s] || !running[s]) begin
        timer_q[s] <= '0;
      end else if (count_tick && timer_q[s] < timeout_i) begin
        timer_q[s] <= timer_q[s] + TIMER_W'(1);
      end
    end
  end

  // Time out one slot per cycle, so every timeout is counted
  assign timeout_wait = waiting_i & expired;

  always_comb begin
    timeout_o = '0;
    for (int s = TGT_SLOTS - 1; s >= 0; s--) begin
      if (timeout_wait[s]) begin
        timeout_o    = '0;
        timeout_o[s] = 1'b1;
      end
    end
  end

  // Count ticks while the slave holds READY low against a valid transfer
  logic [TIMER_W-1:0] ar_stall_q;
  logic [TIMER_W-1:0] aw_stall_q;
  logic [TIMER_W-1:0] w_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stall_q <= '0;
      aw_stall_q <= '0;
      w_stall_q  <= '0;
    end else begin
      if (!ar_stalled_i) begin
        ar_stall_q <= '0;
      end else if (count_tick && ar_stall_q < timeout_i) begin
        ar_stall_q <= ar_stall_q + TIMER_W'(1);
      end
      if (!aw_stalled_i) begin
        aw_stall_q <= '0;
      end else if (count_tick && aw_stall_q < timeout_i) begin
        aw_stall_q <= aw_stall_q + TIMER_W'(1);
      end
      if (!w_stalled_i) begin
        w_stall_q <= '0;
      end else if (count_tick && w_stall_q < timeout_i) begin
        w_stall_q <= w_stall_q + TIMER_W'(1);
      end
    end
  end

  // Name the first isolation trigger. A full table isolates only once a
  // request waits for a slot.
  logic       trigger;
  iso_cause_e trigger_cause;
  logic       isolate_d;
  logic       isolate_q;
  iso_cause_e isolate_cause_q;
  logic       isolate_wait_q;

  always_comb begin
    trigger       = 1'b1;
    trigger_cause = ISO_NONE;
    if (aw_stalled_i && timing && aw_stall_q >= timeout_i) begin
      trigger_cause = ISO_AWREADY;
    end else if (w_stalled_i && timing && w_stall_q >= timeout_i) begin
      trigger_cause = ISO_WREADY;
    end else if (ar_stalled_i && timing && ar_stall_q >= timeout_i) begin
      trigger_cause = ISO_ARREADY;
    end else if (full_i && oldest_timed_out_i && head_waiting_i) begin
      trigger_cause = ISO_FULL;
    end else begin
      trigger = 1'b0;
    end
  end

  // Report a trigger once, then wait for the isolation state to follow
  assign isolate_d = trigger && !isolated_i && !isolate_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isolate_q       <= 1'b0;
      isolate_cause_q <= ISO_NONE;
      isolate_wait_q  <= 1'b0;
    end else begin
      isolate_q      <= isolate_d;
      isolate_wait_q <= isolate_d || (isolate_wait_q && !isolated_i);
      if (isolate_d) begin
        isolate_cause_q <= trigger_cause;
      end
    end
  end

  assign isolate_o       = isolate_q;
  assign isolate_cause_o = isolate_cause_q;

  // Assertions
  a_one_timeout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(timeout_o))
  else $error("bk_ni_tgt_time: more than one timeout in a cycle");

  a_timeout_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !timing |-> timeout_o == '0)
  else $error("bk_ni_tgt_time: timeout while the timeout is off");

  a_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) isolate_o |-> isolate_cause_o != ISO_NONE)
  else $error("bk_ni_tgt_time: isolation without a cause");

endmodule
