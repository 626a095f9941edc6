// Tile status monitor

module tb_status_monitor
  import bk_pkg::*;
  import tb_noc_pkg::*;
#(
  parameter  int unsigned COLS      = 4,
  parameter  int unsigned ROWS      = 4,
  parameter  int unsigned BOOT_EDGE = 4,
  localparam int unsigned TILES     = COLS * ROWS,
  localparam int unsigned PHASE_W   = $bits(epoch_phase_e)
) (
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input tile_status_t [TILES-1:0]              status_i,
  input logic         [TILES-1:0]              inj_tvalid_i,
  input logic         [TILES-1:0]              inj_tready_i,
  input logic         [TILES-1:0]              inj_tlast_i,
  input logic         [TILES-1:0]              err_valid_i,
  input logic         [TILES-1:0]              retire_ack_i,
  input logic         [TILES-1:0][PHASE_W-1:0] phase_i
);

  localparam int unsigned PHASES = 1 << PHASE_W;

  // Last cycle's inputs
  bit                          sampled;
  bit                          was_reset;
  tile_status_t    [TILES-1:0] last_status;
  logic            [TILES-1:0] last_ack;
  logic            [TILES-1:0] last_taken;
  epoch_phase_e                last_phase         [TILES];

  // Stream and expectations per tile
  bit                          in_packet          [TILES];
  bit                          fall_due           [TILES];
  bit                          rise_due           [TILES];
  bit                          booted             [TILES];

  // Times of the last events, for the directed tests. The edges after reset are counted so
  // that a value first seen at an edge is numbered by the edge that made it.
  int unsigned                 release_edges;
  longint unsigned             phase_cycle        [TILES] [PHASES];
  longint unsigned             disabled_rise_cycle[TILES];
  int unsigned                 disabled_rise_edge [TILES];
  longint unsigned             disabled_rise_after[TILES];
  epoch_phase_e                disabled_rise_phase[TILES];
  longint unsigned             paused_fall_cycle  [TILES];
  longint unsigned             ack_rise_cycle     [TILES];

  // Edges of both bits over all tiles, those at reset included
  int unsigned                 disabled_rises;
  int unsigned                 disabled_falls;
  int unsigned                 paused_rises;
  int unsigned                 paused_falls;
  int unsigned                 busy_rises;
  int unsigned                 busy_cycles;
  int unsigned                 checks;

  function automatic string tile_name(int unsigned tile);
    return $sformatf("tile %0d (%0d,%0d)", tile, tile % COLS, tile / COLS);
  endfunction

  // Compare the disabled bits with the tiles that the test expects disabled
  function automatic void check_disabled(string when);
    int unsigned wrong = 0;
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (status_i[tile].disabled !== env.tile_disabled[tile]) begin
        wrong++;
        env.fail($sformatf(
                 "%s: %s status disabled %b, expected %b",
                 when,
                 tile_name(
                     tile
                 ),
                 status_i[tile].disabled,
                 env.tile_disabled[tile]
                 ));
      end
    end
    $display("cycle %0d: tile status checked %s, %0d of %0d tiles disabled, %0d wrong", env.cycle,
             when, env.tiles - env.enabled_tiles(), TILES, wrong);
  endfunction

  // Expect every ingress open
  function automatic void check_open(string when);
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      if (status_i[tile].paused !== 1'b0) begin
        env.fail($sformatf("%s: %s status paused %b", when, tile_name(tile), status_i[tile].paused
                 ));
      end
    end
  endfunction

  function automatic void summary();
    $display(
        "tile status: %0d checks, disabled rose %0d and fell %0d times, paused rose %0d and %s",
        checks, disabled_rises, disabled_falls, paused_rises, $sformatf("fell %0d times",
                                                                        paused_falls));
    $display("tile status: busy rose %0d times and was high in %0d tile cycles", busy_rises,
             busy_cycles);
  endfunction

  // Check every tile in every cycle, from the values of the cycle that ends at this edge
  always @(posedge clk_i) begin
    for (int unsigned tile = 0; tile < TILES; tile++) begin
      tile_status_t status;
      epoch_phase_e phase;
      int unsigned  depth;
      status = status_i[tile];
      phase  = epoch_phase_e'(phase_i[tile]);
      depth  = tile % COLS + tile / COLS;

      // Count the edges of both bits, also those that reset makes
      if (sampled && !$isunknown(status) && !$isunknown(last_status[tile])) begin
        if (status.disabled && !last_status[tile].disabled) disabled_rises++;
        if (!status.disabled && last_status[tile].disabled) disabled_falls++;
        if (status.paused && !last_status[tile].paused) paused_rises++;
        if (!status.paused && last_status[tile].paused) paused_falls++;
      end

      if (!rst_ni) begin
        // Hold the reset values from the second edge of a reset on
        if (was_reset && status !== tile_status_t
'{busy: 1'b0, paused: 1'b1, disabled: 1'b0}
            ) begin
          env.fail($sformatf(
                   "%s: status busy %b paused %b disabled %b during reset",
                   tile_name(
                       tile
                   ),
                   status.busy,
                   status.paused,
                   status.disabled
                   ));
        end
        in_packet[tile] = 0;
        fall_due[tile]  = 0;
        rise_due[tile]  = 0;
        booted[tile]    = 0;
      end else if (was_reset || !sampled) begin
        // Start the checks one cycle after reset
      end else if ($isunknown(status)) begin
        env.fail($sformatf("%s: status unknown", tile_name(tile)));
      end else begin
        checks++;

        // Check busy against the stream: a beat taken at the last edge is still held, an
        // error response waits only while busy, and busy rises only after a taken beat
        if (status.busy) busy_cycles++;
        if (status.busy && !last_status[tile].busy) busy_rises++;
        if (last_taken[tile] && !status.busy) begin
          env.fail($sformatf(
                   "%s: status busy low in the cycle after a beat was taken", tile_name(tile)));
        end
        if (err_valid_i[tile] && !status.busy) begin
          env.fail($sformatf("%s: status busy low with an error response waiting", tile_name(tile)
                   ));
        end
        if (status.busy && !last_status[tile].busy && !last_taken[tile]) begin
          env.fail($sformatf(
                   "%s: status busy rose without a beat taken in the cycle before", tile_name(tile)
                   ));
        end

        // No packet starts while paused
        if (status.paused && !in_packet[tile] && inj_tready_i[tile]) begin
          env.fail($sformatf("%s: inj_tready high for a new packet while paused", tile_name(tile)));
        end

        // Disabled only rises, and only while the ingress is closed
        if (!status.disabled && last_status[tile].disabled) begin
          env.fail($sformatf("%s: status disabled fell without a reset", tile_name(tile)));
        end
        if (status.disabled != last_status[tile].disabled
            && !(status.paused && last_status[tile].paused)) begin
          env.fail($sformatf(
                   "%s: status disabled changed while the ingress was open", tile_name(tile)));
        end
        if (status.disabled && !last_status[tile].disabled) begin
          disabled_rise_cycle[tile] = env.cycle;
          disabled_rise_edge[tile]  = release_edges;
          disabled_rise_phase[tile] = phase;
          disabled_rise_after[tile] = env.cycle - phase_cycle[tile][phase];
          if (release_edges != BOOT_EDGE && !(phase inside {PHASE_FORM, PHASE_CUT})) begin
            env.fail($sformatf("%s: status disabled rose in phase %0d", tile_name(tile), phase));
          end
        end

        // Paused follows the router's run and pause phases one cycle later
        if (status.paused != last_status[tile].paused) begin
          if (status.paused && !rise_due[tile]) begin
            env.fail(
                $sformatf(
                "%s: status paused rose without the pause phase one cycle before", tile_name(tile)
                ));
          end
          if (!status.paused && !fall_due[tile]) begin
            env.fail(
                $sformatf(
                "%s: status paused fell without the run phase one cycle before", tile_name(tile)));
          end
        end else if (rise_due[tile] || fall_due[tile]) begin
          env.fail($sformatf(
                   "%s: status paused %b one cycle after the router entered phase %0d",
                   tile_name(
                       tile
                   ),
                   status.paused,
                   last_phase[tile]
                   ));
        end
        if (!status.paused && last_status[tile].paused) begin
          paused_fall_cycle[tile] = env.cycle;

          // At the end of boot the ingress holds no beat, so it opens in this cycle
          if (!booted[tile] && !inj_tready_i[tile]) begin
            env.fail(
                $sformatf(
                "%s: status paused fell at the end of boot with inj_tready low", tile_name(tile)));
          end
          booted[tile] = 1;
        end
        fall_due[tile] = 0;
        rise_due[tile] = 0;

        // Commands travel one router a cycle from tile 0
        if (phase != last_phase[tile]) begin
          phase_cycle[tile][phase] = env.cycle;
          if (tile != 0 && env.cycle != phase_cycle[0][phase] + depth) begin
            env.fail($sformatf(
                     "%s: phase %0d in cycle %0d, %0d cycles after tile 0",
                     tile_name(
                         tile
                     ),
                     phase,
                     env.cycle,
                     env.cycle - phase_cycle[0][phase]
                     ));
          end
          fall_due[tile] = phase == PHASE_RUN;
          rise_due[tile] = phase == PHASE_PAUSE;
        end

        // An acknowledge rises as the router enters the run phase, or in the run phase
        if (retire_ack_i[tile] && !last_ack[tile]) ack_rise_cycle[tile] = env.cycle;
        if (retire_ack_i[tile] && !last_ack[tile]
            && !(phase == PHASE_RUN && (last_phase[tile] != PHASE_RUN || !status.paused))) begin
          env.fail($sformatf(
                   "%s: retire_ack rose in phase %0d with status paused %b",
                   tile_name(
                       tile
                   ),
                   phase,
                   status.paused
                   ));
        end
        if (retire_ack_i[tile] && !status.disabled) begin
          env.fail($sformatf("%s: retire_ack high with status disabled low", tile_name(tile)));
        end
      end

      // Follow the stream's packets
      if (rst_ni && inj_tvalid_i[tile] && inj_tready_i[tile]) in_packet[tile] = !inj_tlast_i[tile];
      last_taken[tile]  = rst_ni && inj_tvalid_i[tile] && inj_tready_i[tile];
      last_status[tile] = status;
      last_phase[tile]  = phase;
    end
    last_ack      = retire_ack_i;
    release_edges = rst_ni ? release_edges + 1 : 0;
    was_reset     = !rst_ni;
    sampled       = 1;
  end

endmodule
