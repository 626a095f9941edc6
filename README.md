# Bukavu-NoC

Bukavu-NoC is a 2D-mesh network on chip for large tiled accelerators. It is
built from five-port wormhole routers without virtual channels, links from 64
to 512 bits wide, and meshes from 2x2 to 16x16 tiles. Routing is minimal and
adaptive under the abacus turn model of "A Reconfigurable Fault-tolerance
Routing Algorithm with Traffic Balance Strategy in NoC", with LBDR routing
bits on every port. Everything is SystemVerilog.

```
                 APB4
                  |
          +---------------+   control tree: up column 0, then along each row
          | bk_epoch_root |------------------------------------------+
          +---------------+                                          |
                                                                     v
   tile (x,y)                 bk_router (x,y)
   AXI4-Stream in ---> +-----------------------------------------------------+
   error response <--- | bk_epoch: tree node, bk_ingress, bk_regs (window)   |
   harvest, retire --> | bk_region: node status, connectivity, bead init     |
                       | bk_turn_ctl: cw/ccw beads, turn permissions, LBDR   |
        N,E,S,W links  |                                                     |
        flit+credit -->| bk_route + bk_in_port  x5 --> bk_alloc (5x5 RR)     |
        side band   -->|                               |                     |
                       |                         bk_xbar_out: crossbar,      |
                       |                         credits, link registers ----|--> N,E,S,W
   AXI4-Stream out <---|                         ejection buffer             |
                       +-----------------------------------------------------+
```

A hop takes three cycles (route and allocation, switch traversal, link
traversal), and body flits follow at one per cycle. Credits return one cycle
after a pop and may be spent in the cycle they arrive, so a FIFO depth of four
carries back-to-back worms at full link rate.

## Features in this release

- Full mesh `bk_noc`: per-tile AXI4-Stream injection and ejection, error
  responses, harvest fuse, retire request and acknowledge, and one APB4 port.
- Router pipeline with the static route computed at FIFO write, output
  selection that prefers an output no other worm holds, then more downstream
  credit, then an LFSR bit, with the choice frozen after eight waiting cycles,
  separable round-robin allocation with worm locks and a stated grant bound,
  back-to-back worms without a lost cycle, and a two-entry ejection buffer.
- Abacus beads in every column segment that move under traffic
  (`BEAD_MIGRATION`, on by default): turn demand to the neighbors, request
  lines along the segment, and moves by fence, upstream acknowledge, drain
  and commit, within the pins and bounds that the region unit gives.
- Ingress with a registered head check: refusal of destinations outside the
  mesh, of invalid lengths, of disabled destinations and of a disabled
  source, each with one error response. The header length is authoritative
  and a `tlast` mismatch is answered and counted.
- Distributed fault-region formation over the control tree: both formation
  rules of the reference paper to a fixed point, a cut phase for the
  partition rule, a join phase that merges an FB-4 with the regions above and
  below its east column (a departure from the paper that removes a deadlock,
  `doc/routing.rst`), classification into the nine region types, ring
  positions, extensions to the reference nodes M and m, per-node region
  records, turn masks and bead limits. Every sideband bit leaves a register.
- Routing around fault regions with the full detour table for the nine
  region types (`doc/routing.rst`), proven deadlock-free and complete by the
  reference model for every pattern of up to three faults on 5x5 and for
  seeded patterns up to 16x16.
- Run-time retirement (`RUNTIME_RETIRE`, on by default): a pause wave that
  closes every ingress at a packet boundary, drain polls with the lowest busy
  tile in the `DRAIN` register, the region phases again from the previous
  disabled set, the new map and a resume wave that raises `retire_ack_o`.
- Router register windows over the control tree: status, connectivity,
  region records, masks, beads and bead limits, turn permissions, received
  LBDR bits, and counters of flits per output, packets injected, ejected and
  refused, length mismatches and bead moves, with clear and freeze.
- Concurrent assertions in every unit: FIFO overflow, credit bounds, worm
  contiguity, lock exclusivity, grant bound, empty legal set, bead rules,
  stream and APB handshakes.

The specification is `doc/interface.rst`. The unit contracts are in
`doc/microarchitecture.rst`, routing and formation in `doc/routing.rst`, the
verification plan in `doc/verification.rst`, the review findings and the
tests that cover them in `doc/design_review.rst`, and the register offsets in
`sw/bk_regs.h`.

## Running the checks

```
make ci
```

runs `make lint` (a format check of every SystemVerilog file against
`lint/verible.flags`, then Verilator `-Wall` and slang on the 3x3 64-bit
build, the default 12x8 256-bit build, a 3x3 build without run-time
retirement, and one router), `make elab` (synthesis lint of those builds: no
latch, loop, undriven or multiply driven net), `make test-model`,
`make test-regs` and `make test-sim` side by side, then `make mutants`.
`.ci/run` installs what these need and calls `make ci`. `make format`
formats the SystemVerilog in place.

`make test` holds 125 reference-model tests (4 more skipped without the
exhaustive option) and 4 exhaustive proofs, the register header check (126
items), 144 simulation tests (135 pass, 9 throughput measurements are known
issues) and the 30 mutants.
`.ci/run` took 437 s and 426 s in two runs on a clean clone with an empty
home folder on an 8-core machine, each closing with `ci: 293 passed, 0 failed`.

Outside CI, `make formal` runs the SymbiYosys proofs of `dv/formal`
(`dv/formal/README.rst`), `make model-sweep` checks thousands of seeded fault
patterns on seven mesh sizes (`dv/model/README.rst`), `make synth`
synthesizes the default mesh and `make synth-router` one router. The tool
bindings are in `tools/` (see `tools/README.rst`).

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Zero-load head latency | 3 cycles per hop | exactly `c + 5 + 3h` from acceptance to ejection, 0 to 18 hops | `make test` (`perf_zero_load_latency`) |
| Body flits at zero load | 1 per cycle | 1.000 (16-flit packet) | `make test` (`perf_long_packet`) |
| Back-to-back 4-flit worms on one link, depth 4 | 1.0 flit per cycle | 1.000 | `make test` (`perf_line_rate_depth4`) |
| Back-to-back 4-flit worms on one link, depth 2 | 0.5 flit per cycle | 0.500 | `make test` (`perf_line_rate_depth2`) |
| Saturation throughput, uniform random, 4-flit packets, 12x8, 256 bits, no faults, default build | 0.30 flits per node per cycle | 0.154 (missed), peak of the load sweep | `make test` (`perf_saturation`) |
| Retirement of one tile at 0.40 flits per tile per cycle, 12x8, 256 bits | 3,000 cycles from request to resumed injection | 1,202 cycles with 4-flit packets, 1,479 with 16-flit packets, nothing lost | `make test` (`retire_load`, `retire_long`) |

Figures reported beside the targets, measured by the same load sweep in
`make test`:

| Build or traffic | Peak accepted throughput | Test |
|---|---|---|
| Uniform random, beads fixed (`BEAD_MIGRATION=0`) | 0.197 | `perf_saturation_static` |
| Uniform random, `FIFO_DEPTH` 16 | 0.209 | `perf_saturation_depth16` |
| Transpose on 8x8, beads migrating | 0.332 | `perf_transpose` |
| Transpose on 8x8, beads fixed | 0.204 | `perf_transpose_static` |

Throughput per enabled tile with 10 % of the tiles harvested (ten faulty
tiles on the default mesh, fixed patterns `harvest-0` to `harvest-7`), target
0.20, measured by `make test` (`perf_harvest_0` to `perf_harvest_7`) beside
the model's channel-load bound at the initial beads:

| Pattern | 0 | 1 | 2 | 3 | 4 | 5 | 6 | 7 |
|---|---|---|---|---|---|---|---|---|
| Enabled tiles | 33 | 76 | 41 | 66 | 65 | 32 | 54 | 81 |
| Measured | 0.111 | 0.068 | 0.111 | 0.119 | 0.104 | 0.144 | 0.141 | 0.104 |
| Model bound | 0.118 | 0.076 | 0.114 | 0.120 | 0.109 | 0.150 | 0.161 | 0.126 |

Synthesis at the slow ASAP7 corner against 480 MHz (2083 ps), measured by
`make synth-router` and `make synth` with the constraints in `syn/`:

| Top | Cells | Registers | Area (um2) | Clock by the layout estimate |
|---|---|---|---|---|
| `bk_router`, default width | 38,002 | 8,963 | 5,492 | met with 15 ps to spare |
| `bk_noc`, 12x8 at 256 bits, router kept | 3,695,115 | 860,674 | 529,747 | met with 47 ps to spare |

The latest router path by the layout estimate runs from `coord_i` into the
region unit. By ideal clocks and fan-out wires, before any repair, the
router's worst path is 197 ps late on the same kind of path; `coord_i` is
tied to constants in the mesh. Place and route has not been run.

`make formal` proves, on the units at small sizes: credit conservation at
depths 2 and 4 and the allocator's grant bounds (unbounded), worm contiguity
(unbounded at depth 2, 11 cycles at depth 4), the bead controller's rules on
a six-node column (unbounded), region formation on a 4x4 mesh of region units
with one and with up to two harvested tiles (90 and 106 cycles), and delivery
of one packet on a 3x3 mesh without faults (25 cycles).
Every proof passed in the last run (`dv/formal/README.rst`). No pattern of
two harvested tiles on 4x4 cuts the mesh or forms a shadow, so the region
proofs exercise neither the partition rule nor the join phase.

The 30 planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs, 15
in control logic, spread over all seven units) run in `make test`: 27 are
caught by their test, 2 are waived as equivalent with the reason in the
table, and 1 survives (below).

## Known issues

| Item | Reason |
|---|---|
| Saturation throughput 0.154 against 0.30 | The peak of the load sweep on the default build, with migrating beads. With the beads fixed the same sweep reaches 0.197, and 0.209 at `FIFO_DEPTH` 16, so the migration rules cost throughput under uniform traffic, while they gain it under transpose (0.332 against 0.204). Variants of the serving order and a dwell time after each move were tried and gave 0.112 to 0.120 on the earlier selection rule. The design review expected about 0.15 for this architecture at depth 4. |
| Harvest throughput 0.07 to 0.14 against 0.20 | Per enabled tile, on all eight fixed patterns, and within the model's channel-load bound at the initial beads, which is itself below 0.20 on every pattern. |
| The shadow join disables more tiles than a ring needs | It also fires where no ring forms: 5x5 with (2,0), (0,2), (2,4) faulty keeps 10 tiles instead of 22, and 4x9 with (1,1), (0,4), (1,7) keeps 25 instead of 33. It is checked on the exhaustive 5x5 set and the seeded sweep, not proven in general. |
| Join rounds are bounded by argument | Fewer join rounds than twice the number of regions is argued in `doc/interface.rst`, not proven. The boot bound check of the testbench allows one round, and no test pattern needs more. |
| A bead demand can wait forever behind higher-priority demand | As specified. It costs adaptivity, never a legal path. |
| A tile stuck in the middle of a packet, or not accepting ejected packets | Holds the drain of an epoch forever, as specified. The epoch register sets `TIMEOUT` after its bound and `DRAIN` names the lowest busy tile, but the epoch cannot be abandoned short of reset. |
| Injection between back-to-back epochs | When a further retire request waits as an epoch resumes, the next epoch starts at once, so each ingress is open for about two cycles between them. |
| Router window accesses during the map phase | They wait through the whole map phase, and APB has no time-out. |
| Mutant M25 survives | It changes the reset value of the root's map step counter, which is never observed, because every phase change clears the counter. The argument is written in `dv/mutants/mutants.tsv`. Both waivers are used by other rows. |
| Checks after a retirement | The grant-legality monitor is off from a retire request on, because its legal sets are those of the boot pattern, and the bead monitor no longer checks the bead limits after the first epoch. Routing after an epoch is checked by worm framing, the disabled-tile check on links and delivery. |
| Forced ports toward a fencing node | A head granted on a forced detour port toward a node that is fencing a turn is not held back by the fence. The detour table implies that the turn it needs there is closed or forced itself, which is argued, not proven. |
| Deadlock tests show delivery, not the hang | With the shadow join undone, flows built from the model's ring ran 200 rounds without a hang, so the shadow tests could not have shown the deadlock that the model finds. |
| Bead stops at a segment end | `doc/routing.rst` and the design set both stops for a pin at a segment end, while the model leaves that pin out. The tests accept either value for a stop toward the node's own segment end. |
| LBDR bits from a disabled neighbor | The specification does not say what the `TURN` register shows for them. The design shows 1, the model 0, and the tests check only the bits of mesh-edge directions (0). |
| `bk_region_ring.sv` | About 650 lines of logic before its assertions, past the split size of the house style. |
| Line and branch coverage, place and route | Not run in this release. |
