// NI initiator timeouts and generations

module bk_ni_rob_timeout
  import bk_pkg::*;
  import bk_axi_pkg::*;
#(
  parameter  int unsigned NI_SLOTS = 16,
  localparam int unsigned INDEX_W  = (NI_SLOTS > 1) ? $clog2(NI_SLOTS) : 1,
  localparam int unsigned COUNT_W  = CHUNK_W + 1
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  // Slot state
  input  logic   [    NI_SLOTS-1:0]              waiting_i,
  input  logic   [    NI_SLOTS-1:0]              progress_i,
  input  logic   [    NI_SLOTS-1:0][COUNT_W-1:0] unanswered_i,
  input  coord_t [    NI_SLOTS-1:0]              dst_i,
  output logic   [    NI_SLOTS-1:0]              expire_o,
  output logic   [    NI_SLOTS-1:0]              gen_o,
  output logic   [    NI_SLOTS-1:0]              owes_o,
  output logic   [    NI_SLOTS-1:0]              reporting_o,
  // Late completions
  input  logic                                   late_valid_i,
  input  logic   [     INDEX_W-1:0]              late_slot_i,
  input  logic                                   late_gen_i,
  // Timer settings
  input  logic                                   tick_i,
  input  logic                                   paused_i,
  input  logic   [            15:0]              timeout_i,
  // Release of a destination
  input  logic                                   release_i,
  input  coord_t                                 release_tile_i,
  input  logic                                   release_safe_i,
  output logic                                   release_pending_o,
  output logic   [DEAD_ENTRIES-1:0]              release_waiting_o,
  output coord_t [DEAD_ENTRIES-1:0]              release_waiting_tile_o,
  // Timeout reports
  output logic                                   dead_insert_o,
  output coord_t                                 dead_tile_o,
  output logic                                   timeout_o
);

  localparam int unsigned TIMER_W = 16;
  localparam int unsigned GENS = 2;
  localparam int unsigned SAFE_CYCLES = 3;
  localparam logic [NI_SLOTS-1:0] LOWEST = {{(NI_SLOTS - 1) {1'b0}}, 1'b1};

  logic   [    NI_SLOTS-1:0]                           gen_q;
  logic   [    NI_SLOTS-1:0][   GENS-1:0][COUNT_W-1:0] owed_q;
  coord_t [    NI_SLOTS-1:0][   GENS-1:0]              owed_dst_q;
  logic   [    NI_SLOTS-1:0][TIMER_W-1:0]              timer_q;
  logic   [    NI_SLOTS-1:0]                           report_q;
  logic   [    NI_SLOTS-1:0]                           report_first;
  logic   [DEAD_ENTRIES-1:0]                           pending_q;
  coord_t [DEAD_ENTRIES-1:0]                           pending_tile_q;
  logic   [DEAD_ENTRIES-1:0]                           pending_listed;
  logic   [DEAD_ENTRIES-1:0]                           pending_first;
  logic   [ SAFE_CYCLES-2:0]                           safe_q;
  logic                                                apply;
  logic                                                counting;
  logic                                                timeout_q;
  logic                                                dead_insert_q;
  coord_t                                              dead_tile_q;

  assign counting = tick_i && !paused_i;

  // Count ticks without progress, and time out at the tick after the limit
  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_timer
    assign expire_o[s] = waiting_i[s] && !progress_i[s] && counting && timer_q[s] >= timeout_i
                      && timeout_i != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q[s] <= '0;
      end else if (!waiting_i[s] || progress_i[s]) begin
        timer_q[s] <= '0;
      end else if (counting && timer_q[s] < timeout_i) begin
        timer_q[s] <= timer_q[s] + TIMER_W'(1);
      end
    end
  end

  // Keep requested releases until no refusal of a chunk to the destination
  // can still come, then apply them all in one cycle
  for (genvar i = 0; i < DEAD_ENTRIES; i++) begin : g_listed
    assign pending_listed[i] = pending_q[i] && pending_tile_q[i] == release_tile_i;
  end

  assign pending_first = ~pending_q & (pending_q + DEAD_ENTRIES'(1));

  // Apply only after the safe state has held for SAFE_CYCLES cycles, which
  // covers the ingress registers between an accepted head and its refusal
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_q <= '0;
    end else begin
      safe_q <= {safe_q[SAFE_CYCLES-3:0], release_safe_i};
    end
  end

  assign apply = release_safe_i && safe_q == '1 && pending_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      pending_tile_q <= '0;
    end else begin
      if (apply) pending_q <= '0;
      if (release_i && pending_listed == '0) begin
        for (int i = 0; i < DEAD_ENTRIES; i++) begin
          if (pending_first[i]) begin
            pending_q[i]      <= 1'b1;
            pending_tile_q[i] <= release_tile_i;
          end
        end
      end
    end
  end

  assign release_pending_o      = pending_q != '0;
  assign release_waiting_o      = pending_q;
  assign release_waiting_tile_o = pending_tile_q;

  // Owe the chunks in flight to the old generation at a timeout, and pay
  // them back with late completions or a release
  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_slot
    logic [GENS-1:0] released;

    for (genvar g = 0; g < GENS; g++) begin : g_gen
      logic [DEAD_ENTRIES-1:0] match;

      for (genvar i = 0; i < DEAD_ENTRIES; i++) begin : g_match
        assign match[i] = pending_q[i] && pending_tile_q[i] == owed_dst_q[s][g];
      end

      assign released[g] = apply && match != '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gen_q[s]      <= 1'b0;
        owed_q[s]     <= '0;
        owed_dst_q[s] <= '0;
      end else begin
        for (int g = 0; g < GENS; g++) begin
          if (released[g]) begin
            owed_q[s][g] <= '0;
          end else if (late_valid_i && late_slot_i == INDEX_W'(s) && late_gen_i == 1'(g)
                       && owed_q[s][g] != '0) begin
            owed_q[s][g] <= owed_q[s][g] - COUNT_W'(1);
          end
        end
        if (expire_o[s]) begin
          owed_q[s][gen_q[s]]     <= unanswered_i[s];
          owed_dst_q[s][gen_q[s]] <= dst_i[s];
          gen_q[s]                <= !gen_q[s];
        end
      end
    end

    assign owes_o[s] = owed_q[s][gen_q[s]] != '0;
  end

  assign gen_o        = gen_q;

  // Report one timeout per cycle, lowest slot first. The slot stays out of
  // allocation until it is reported, so its destination is still held.
  assign report_first = report_q & ~(report_q - LOWEST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q      <= '0;
      timeout_q     <= 1'b0;
      dead_insert_q <= 1'b0;
      dead_tile_q   <= '0;
    end else begin
      report_q      <= (report_q & ~report_first) | expire_o;
      timeout_q     <= report_q != '0;
      dead_insert_q <= report_q != '0;
      for (int s = 0; s < NI_SLOTS; s++) begin
        if (report_first[s]) dead_tile_q <= dst_i[s];
      end
    end
  end

  assign reporting_o   = report_q;
  assign timeout_o     = timeout_q;
  assign dead_insert_o = dead_insert_q;
  assign dead_tile_o   = dead_tile_q;

  // Assertions. The register window refuses a release of a new destination
  // while every entry waits, so every release that arrives joins or finds room.
  a_release_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_i |-> pending_listed != '0 || pending_q != '1)
  else
    $error(
        "bk_ni_rob_timeout: release of tile %0h reached a full queue of %0d",
        release_tile_i,
        DEAD_ENTRIES
    );

  a_late_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    late_valid_i |-> owed_q[late_slot_i][late_gen_i] != '0)
  else
    $error(
        "bk_ni_rob_timeout: late completion for slot %0d gen %0d owes nothing",
        late_slot_i,
        late_gen_i
    );

  a_expire_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (expire_o & ~waiting_i) == '0)
  else $error("bk_ni_rob_timeout: timeout of a slot that waits for nothing");

  for (genvar s = 0; s < NI_SLOTS; s++) begin : g_check
    a_expire_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      expire_o[s] |-> owed_q[s][gen_q[s]] == '0)
    else $error("bk_ni_rob_timeout: slot %0d timed out over owed completions", s);
  end

endmodule
