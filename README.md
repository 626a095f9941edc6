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
          | bk_epoch_apb  |                                          |
          +---------------+                                          v
   tile (x,y)                 bk_router (x,y)
   AXI4-Stream in ---> +-----------------------------------------------------+
   error response <--- | bk_epoch: tree node, bk_ingress, bk_regs (window)   |
   harvest, retire --> | bk_region: status, ring, mask and join steps        |
                       | bk_turn_ctl: cw/ccw beads, paced moves, LBDR        |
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

Release 1.1 adds the AXI4 network interface and the two-mesh top
`bk_axi_noc` (below) to the mesh `bk_noc` of release 1.0.

```
   tile (x,y): AXI4 master            AXI4 slave
        |  AW W AR       B R  ^          ^  AW W AR       B R  |
        v                     |          |                     v
   +-------------------------------------------------------------+
   | bk_ni (x,y)                                                 |
   |  bk_ni_req: acceptance, decode, ordering check, chunks,     |
   |             write-data buffer, request packets              |
   |  bk_ni_rob: slots, generations, reorder RAM, per-ID order,  |
   |             timeouts, dead list                             |
   |  bk_ni_tgt: target slots, extended IDs, staging blocks,     |
   |             timeouts, isolation, response packets           |
   |  bk_ni_regs: the interface window                           |
   +-------------------------------------------------------------+
        | requests ^ refusals          ^ requests   | responses
        v          |                   |            v
   +-------------------------+   +-------------------------+
   | bk_noc: request mesh    |   | bk_noc: response mesh   |
   +-------------------------+   +-------------------------+
   bk_axi_noc: the two meshes, one bk_ni per tile, APB decode and the
   retirement sequencer bk_retire_seq
```

## Features of the mesh

- Full mesh `bk_noc`: per-tile AXI4-Stream injection and ejection, error
  responses, harvest fuse, retire request and acknowledge, a registered
  per-tile status output (disabled, paused, and busy while the ingress holds
  a beat or an error response), and one APB4 port.
- Router pipeline with the static route computed at FIFO write, output
  selection that prefers an output no other worm holds, then more downstream
  credit, then an LFSR bit, with the choice frozen after eight waiting cycles,
  separable round-robin allocation with worm locks and a stated grant bound,
  back-to-back worms without a lost cycle, and a two-entry ejection buffer.
- Abacus beads in every column segment that move under traffic
  (`BEAD_MIGRATION`, on by default): demand from frozen heads whose legal
  outputs are all held, request lines along the segment, and moves by fence,
  upstream acknowledge, drain and commit, within the pins and bounds that the
  region unit gives. Moves are paced by `BEAD_REQUEST_HOLD` (256 cycles of
  one-sided request), `BEAD_REST` (256 cycles after a move) and
  `BEAD_FENCE_LIMIT` (a fence not committed in 1,024 cycles is abandoned).
  Zero for all three gives the immediate rule of the paper.
- Ingress with a registered head check: packets of up to `MAX_LEN` flits (16
  to 31, default 16, reported in `BUILD1`), refusal of destinations outside
  the mesh, of invalid lengths, of disabled destinations and of a disabled
  source, each with one error response. The header length is authoritative
  and a `tlast` mismatch is answered and counted.
- Distributed fault-region formation over the control tree: both formation
  rules of the reference paper to a fixed point, a cut phase for the
  partition rule, a join phase that grows an FB-4 over one side where other
  regions force traffic back toward it from both sides (a departure from the
  paper that removes a deadlock, `doc/routing.rst`), classification into the
  nine region types, ring positions, extensions to the reference nodes M and
  m, per-node region records, turn masks and bead limits. Every sideband bit
  leaves a register.
- Routing around fault regions with the full detour table for the nine
  region types (`doc/routing.rst`), proven deadlock-free and complete by the
  reference model for every pattern of up to three faults on 5x5 and for
  seeded patterns up to 16x16.
- Run-time retirement (`RUNTIME_RETIRE`, on by default): a pause wave that
  closes every ingress at a packet boundary, drain polls with the lowest busy
  tile in the `DRAIN` register, the region phases again from the previous
  disabled set, the new map and a resume wave that raises `retire_ack_o`.
  The rules that every tile must keep while an epoch runs are stated in
  `doc/interface.rst` (Retirement).
- Router register windows over the control tree: status, connectivity,
  region records, masks, beads and bead limits, turn permissions, received
  LBDR bits, and counters of flits per output, packets injected, ejected and
  refused, length mismatches and bead moves, with clear and freeze.
- Concurrent assertions in every unit (FIFO overflow, credit bounds, worm
  contiguity, lock exclusivity, grant bound, empty legal set, bead rules and
  pacing, stream and APB handshakes) and cover points for bead moves and
  aborts, epoch phases, error codes, APB errors, window accesses, counter
  clear and freeze, joins, cuts, region types and ring positions.

## Features of the AXI4 network interface (release 1.1)

- `bk_axi_noc`: a request mesh and a response mesh of the same size and fault
  set, one `bk_ni` per tile, harvest to both meshes, one APB4 port reaching
  both meshes' windows and every interface window, and a retirement
  sequencer that retires one tile at a time, first in the request mesh, then,
  once the interfaces of the newly disabled tiles have drained, in the
  response mesh, and checks that both meshes disable the same tiles.
- Per tile an AXI4 slave port for the tile's master and an AXI4 master port to
  the tile's slave with IDs extended by the source tile, every burst type,
  lengths 1 to 256, narrow and unaligned transfers, strobes, exclusive
  accesses end to end, and `AxPROT`, `AxQOS`, `AxREGION` and `AxCACHE`
  carried to the target.
- Bursts split into chunks of at most 16 beats counted from the first beat,
  packets offered to a mesh only when every flit is held, and a read-data
  block reserved for each read chunk before it is sent, so the response mesh
  always drains.
- Answers to the master in request order per ID, separately for reads and
  writes, with no interleaving between read bursts, `DECERR` for addresses
  that do not decode and for disabled destinations, and the ordering check
  for same-ID requests to one destination.
- Initiator timeouts with a prescaler, slot generations and owed-completion
  counts, so that a late completion is never taken for a newer transaction,
  and a dead-destination list with clear and release. A release waits until
  no refusal to its destination can still come, also from the request mesh's
  ingress, and a release that the queue of four cannot take ends with
  `PSLVERR` and is counted.
- Target timeouts counted from the slave's handshake of each request, so a
  healthy slave is never timed out by queueing in front of it, and isolation
  of a slave that holds a `READY` low or stops answering. A W burst under
  way when isolation begins is finished with empty strobes after the beat
  on offer, and its write is answered `SLVERR`.
- `bk_ram`, a 1R1W RAM wrapper: flops up to 4,096 bits and ASAP7
  register-file macros above, with behavioural models of the macros.

The specification of the mesh is `doc/interface.rst`, that of the network
interface `doc/ni.rst`, its microarchitecture `doc/ni_microarchitecture.rst`,
and its protocol models `dv/protocol/README.rst`. The unit contracts, timing and
layout are in `doc/microarchitecture.rst`, routing and formation in
`doc/routing.rst`, the verification plan in `doc/verification.rst`, the
review findings and the tests that cover them in `doc/design_review.rst`, and
the register offsets in `sw/bk_regs.h`. The tool bindings are in `tools/`
(see `tools/README.rst`), the constraints and layout settings in `syn/`.

## Running the checks

```
make ci
```

runs six targets:

| Target | What it runs |
|---|---|
| `make lint` | Verible format check of every SystemVerilog file, Verilator `-Wall` and slang on the 3x3 64-bit build, the default 12x8 256-bit build, a 3x3 build without run-time retirement, one router, and the AXI top at 3x3 (`DATA_W` 64, `FLIT_W` 72) and at the default. Waivers with their reasons are in `lint/` and the Makefile. |
| `make elab` | Synthesis lint of the three mesh builds and the two AXI top builds: no latch, loop, undriven or multiply driven net. |
| `make test` | The reference-model tests and proofs, the register header check, the simulation tests of `dv/tests.txt` (mesh unit and top-level tests and the network interface's unit tests: directed and random on fixed seeds, backpressure, errors, reset under traffic, random initial state, assertions on, measured targets), and those of `dv/axi/tests.txt` on the AXI top. |
| `make coverage` | Line, branch and cover-point coverage of the RTL in Verilator over `dv/coverage/tests.txt`, on the default, static-bead and no-retire mesh builds and the AXI top at 4x4. It fails below 90 % of lines or branches in the mesh, in the network interface or in the AXI top, and on a missed cover point that is not listed with its reason. |
| `make formal` | The SymbiYosys proofs of `dv/formal`, of the mesh's units and of the interface's reorder buffer, target and retirement sequencer. A failed, undecided or timed-out proof fails. |
| `make mutants` | The 65 planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs), 32 in the mesh and 33 in the network interface, of which 30 of each count toward the block's share, each applied to a copy of the RTL and run against its test, or proven equivalent to the RTL. |

`make ci` runs lint, synthesis lint, the tests and the proofs together, so
that the long ones overlap. Coverage follows, with the Verilator lint of the
default AXI top beside it, because that lint grows to 8.7 GB and does not fit
beside the widest simulations at the start of the tests. The mutants run last.
`.ci/run` installs what these need and calls `make ci`. `make format`
formats the SystemVerilog in place. Outside CI, `make model` runs the Murphi
models of the network interface's protocol (the package `rumur` must be
installed), `make model-sweep` checks
thousands of seeded fault patterns on seven mesh sizes, `make formal-long`
runs the deeper proofs, `make synth` synthesizes one router, one network
interface, the default mesh and the default AXI top and checks each
estimate against the clock, and `make pnr` lays out one router, a 3x3 mesh,
one network interface and the AXI top at 2x2 with the equivalence and
gate-level checks (Implementation). Both run every step and fail at the end
if any step failed.

`make ci` holds the reference-model tests and exhaustive model proofs, the
register header check, 224 simulation tests of `dv/tests.txt` and
`dv/axi/tests.txt` (215 pass, and 9 throughput measurements of the mesh
miss their figures as known issues), 76 coverage tests, 20 proofs and 65
mutants. A test that carries a known-issue mark is excused only for its
missed figure: a wrong or lost flit, a hang, an assertion or a compile error
fails it like any other test (`dv/README.rst`). Three runs of `.ci/run` on
clean clones with the present checks and an empty home folder, on the 8-core
build machine with no other work beside it, passed in 2,139 s, 2,476 s and
2,694 s (36, 41 and 45 minutes), with at most 19.5, 18.5 and 19.0 GB of
memory in use and a build folder of at most 5.1 GB. Coverage, with the
Verilator lint of the default AXI top beside it, took 848 s, 1,097 s and
1,055 s of that, and lint,
synthesis lint, the tests, the proofs and the mutants the rest. `.ci/run`
prints the free space of the build disk as it starts and ends, because a
full disk cuts the logs and the coverage data short.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Zero-load head latency | 3 cycles per hop | exactly `c + 5 + 3h` from acceptance to ejection, 0 to 18 hops | `make test` (`perf_zero_load_latency`) |
| Body flits at zero load | 1 per cycle | 1.000 (16-flit packet) | `make test` (`perf_long_packet`) |
| Back-to-back 4-flit worms on one link, depth 4 | 1.0 flit per cycle | 1.000 | `make test` (`perf_line_rate_depth4`) |
| Back-to-back 4-flit worms on one link, depth 2 | 0.5 flit per cycle | 0.500 | `make test` (`perf_line_rate_depth2`) |
| Saturation throughput, uniform random, 4-flit packets, 12x8, 256 bits, no faults, default build | 0.30 flits per node per cycle | 0.201 (missed), peak of the load sweep | `make test` (`perf_saturation`) |
| Retirement of one tile at 0.40 flits per tile per cycle, 12x8, 256 bits | 3,000 cycles from request to resumed injection | 1,162 cycles with 4-flit packets, 1,359 with 16-flit packets, nothing lost | `make test` (`retire_load`, `retire_long`) |

Figures reported beside the targets, measured by the same load sweep in
`make test`:

| Build or traffic | Peak accepted throughput | Test |
|---|---|---|
| Uniform random, beads fixed (`BEAD_MIGRATION=0`) | 0.201 | `perf_saturation_static` |
| Uniform random, `FIFO_DEPTH` 16 | 0.268 | `perf_saturation_depth16` |
| Transpose on 8x8, beads migrating | 0.306 | `perf_transpose` |
| Transpose on 8x8, beads fixed | 0.191 | `perf_transpose_static` |

With migrating beads the uniform-random sweep accepts what the static build
accepts at every load up to the peak, and loses past it (below).

The shadow join fires on no pattern of the exhaustive set of up to three
faults on 5x5, where the earlier rule joined one, measured by `make test`
(`test_exhaustive_5x5_forced_return_join`), and on 4 of 2,381 patterns of one
seeded run of `make model-sweep`, where the earlier rule joined 17. The two
patterns that the earlier rule gave up now keep 22 of 22 fault-free tiles
(5x5 with (2,0), (0,2) and (2,4) faulty) and 33 of 33 (4x9 with (1,1), (0,4)
and (1,7) faulty), checked by `make test` (`region_apart_5x5`,
`region_apart_4x9`).

Throughput per enabled tile with 10 % of the tiles harvested (ten faulty
tiles on the default mesh, fixed patterns `harvest-0` to `harvest-7`), target
0.20, measured by `make test` (`perf_harvest_0` to `perf_harvest_7`) beside
the model's channel-load bound at the initial beads:

| Pattern | 0 | 1 | 2 | 3 | 4 | 5 | 6 | 7 |
|---|---|---|---|---|---|---|---|---|
| Enabled tiles | 33 | 76 | 41 | 66 | 65 | 32 | 54 | 81 |
| Measured | 0.110 | 0.074 | 0.112 | 0.103 | 0.107 | 0.134 | 0.149 | 0.115 |
| Model bound | 0.118 | 0.076 | 0.114 | 0.120 | 0.109 | 0.150 | 0.161 | 0.126 |

### Network interface

Measured by `make test` on the AXI top at 4x4 with `DATA_W` 64 and `FLIT_W`
72 (tests of `dv/axi/tests.txt`):

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Latency at zero load, AR handshake or last W beat to request head offered | at most 4 cycles | 4 | `make test` (`axi_perf_latency`) |
| Latency at zero load, request head ejected to AR or AW at the slave | at most 4 cycles | 3 | `make test` (`axi_perf_latency`) |
| Latency at zero load, last R beat or B at the slave to response head offered | at most 4 cycles | 3 | `make test` (`axi_perf_latency`) |
| Latency at zero load, response head ejected to first R beat or B at the master | at most 4 cycles | 4 | `make test` (`axi_perf_latency`) |
| One initiator to one target, 16-beat INCR reads, 4 IDs | 0.85 beats per cycle | 0.926 | `make test` (`axi_perf_bandwidth_read`) |
| One initiator to one target, 16-beat INCR writes, 4 IDs | 0.85 beats per cycle | 0.879 | `make test` (`axi_perf_bandwidth_write`) |
| Retirement at 40 % load (0.4 data beats per master and cycle) | 8,000 cycles, nothing lost, no timeout | 843 cycles, nothing lost, no timeout | `make test` (`axi_perf_retire_load`) |
| All-to-all random traffic | reported | 0.333 data beats per tile per cycle | `make test` (`axi_perf_all_to_all`) |

At the default `FLIT_W` of 288 a write chunk of 16 beats is a packet of 17
flits, so the request link carries at most 0.94 write beats per cycle; at
`FLIT_W` 64 it is 19 flits and at most 0.842, below the target.

The protocol models, run by `make model`, one core each. The figures with
a star come from a run on the 8-core build machine with the other cores
busy; the others are from a later run beside other jobs, in which
`ni_message_refusals` and `ni_pick` ran past their 300 s (Known issues):

| Model | What it checks | States | Time |
|---|---|---|---|
| `ni_message_refusals` | Message model: one initiator, two targets and a reordering mesh, with initiator timeouts, generations, refusals, release and the dead list | 3,646,958 | 189 s * |
| `ni_message_local` | The same without refusals, with local answers of undecoded addresses | 718,500 | 109 s |
| `ni_message_ingress` | Refusals and release behind the request mesh's ingress register stage of two requests, with the release waiting for its busy bit | 123,711 | 8 s |
| `ni_message_ce4` | The same without the wait for the busy bit, must fail (case CE4) | 1,494 | 0.1 s (fails as expected) |
| `ni_message_target` | Target slots, target timers from the slave's handshake, slaves that stall or never answer, isolation | 416,132 | 36 s |
| `ni_message_order` | Per-ID order with 3 slots and 4 requests | 622,072 | 50 s |
| `ni_message_n5` | Witness of finding N5, must fail its witness invariant | 330,703 | 12 s (fails as expected) |
| `ni_pick` | Cycle model of the slot pipelines as first planned | 1,335,813 | 172 s * |
| `ni_pick_rtl` | The same pipelines as the RTL picks, during delivery with a mask | 2,005,173 | 296 s |
| `ni_pick_head`, `ni_pick_tag`, `ni_pick_rtl_nomask` | Witnesses of cases PICK-1, CE2 and the missing mask, each must fail | 14,463, 252,466, 9,138 | under 33 s (fail as expected) |
| `ni_retire` | Retirement over the two meshes with a neighbour disabled and requests in flight | 413,046 | 16 s |

## Implementation

`make pnr` lays out every block, each from one config and one SDC in
`syn/pnr/`. The router and the interface are laid out whole, and the two
tops, which reach millions of cells at the default size, at reduced sizes:

| Layout | Size | What it holds |
|---|---|---|
| `bk_router` | whole, default width (`FLIT_W` 256) | one router with its route, allocator, crossbar, turn controller, region unit and epoch unit |
| `bk_noc` | 3x3 tiles at `FLIT_W` 64 (the default 12x8 mesh has 3.7 million cells) | nine routers, the epoch root, the global APB window and the reset synchronizer |
| `bk_ni` | whole, default parameters (`DATA_W` 256, `FLIT_W` 288) | one network interface with its 32 register files |
| `bk_axi_noc` | 2x2 tiles at `DATA_W` 64 and `FLIT_W` 72 | both meshes, four interfaces with 40 register files, the retirement sequencer, the reset synchronizer and the APB decode |

Every unit of `rtl/` lies in at least one of these layouts. Each is placed
and routed on ASAP7 at 480 MHz (2083 ps), at the slow and fast corners (WC
and BC), with separate minimum and maximum delays on every port, measured
by `make pnr-router`, `make pnr-noc`, `make pnr-ni` and `make pnr-axi` (the
steps of `make pnr`) on 3 cores. Sign-off fails a layout with a negative
slack, a DRC violation, an unrouted net, a netlist that is not proven equal
to its RTL, a clock other than 2083 ps, a port other than the clock without
both a minimum and a maximum delay, a register or macro clock pin that no
clock reaches, or a clock tree skew over every sink above 80 ps, the reserve
that the 100 ps port minimum keeps for the skew between two blocks' trees:

| Design | Cells | Cell area (um2) | Utilization | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | Recovery slack WC / BC (ps) | Removal slack WC / BC (ps) | Tree skew WC / BC (ps) | DRC | Unrouted nets |
|---|---|---|---|---|---|---|---|---|---|---|
| `bk_router`, `FLIT_W` 256 | 54,754 | 6,808.9 | 55.4 % | 54.6 / 240.5 | 28.4 / 10.9 | 759.7 / 1,002.8 from `rst_ni` | 62.5 / 65.0 from `rst_ni` | 40.0 / 27.4 | 0 | 0 |
| `bk_noc`, 3x3 at `FLIT_W` 64 | 177,173 | 22,539.1 | 50.1 % | 230.7 / 795.5 | 44.7 / 9.5 | 899.0 / 1,467.9 | 156.3 / 61.0 | 37.9 / 32.6 | 0 | 0 |
| `bk_ni`, default, 32 register files | 76,962 | 9,083.5 | 44.5 % | 93.3 / 237.9 | 46.4 / 8.6 | 540.1 / 884.2 from `rst_ni` | 225.8 / 148.4 from `rst_ni` | 55.0 / 32.1 | 0 | 0 |
| `bk_axi_noc`, 2x2 at `DATA_W` 64, 40 register files | 411,552 | 54,231.0 | 48.3 % | 27.9 / 235.4 | 49.6 / 14.5 | 1,083.8 / 1,565.3 | 134.4 / 57.1 | 54.2 / 38.8 | 0 | 0 |

All rows, and the gate-level checks below, come from one `make pnr` on a
clean clone of the present tree, which passed every step in 2,103 s (an
earlier run with the same RTL and settings gave the same figures in 1,552 s). The
cell counts include tap cells
and the buffers that the flow adds, but not fill. In the router and the
mesh most of those buffers pad hold on the ports. The mesh's recovery and
removal figures are those from its reset synchronizer.

A router's tile port faces an interface in the AXI top, and the two split
the period between them: from router to interface the router keeps 700 ps
and the interface 1383 ps, from interface to router the interface keeps
1100 ps and the router 983 ps, and each side holds its outputs for 100 ps.
Both blocks count these delays from a register of their own tree, which in
the AXI top is one balanced tree, so the split holds at both corners. The
router and the interface time recovery and removal from `rst_ni` from the
clock tree stage on, with its delays counted from the same register,
because it comes from the reset synchronizer's second register. Before the
tree the reset net is one unbuffered net and is not timed. The AXI top's
figures are those from its reset synchronizers. The
budgets and the timing exceptions of the mesh are given with their reasons
in `doc/microarchitecture.rst` (Timing and layout), and those of the network
interface and the AXI top in `doc/ni_microarchitecture.rst` (Timing and
layout).

The router's layout took 173 s and its proof 18 s. Its worst setup path
runs from the turn controller's bead state to `side_o`, and its tree reaches
the registers after 158 to 198 ps at the slow corner. Hold repair added
about 8,900 buffers, some 3,600 on link inputs and 2,000 on the outputs
toward the interface. The interface's layout took 227 s and its proof 33 s.
Its worst setup path runs from a target write register to
`req_ej_tready_o`, and its worst hold path at the fast corner into a
register file of the target's staging buffer. Its tree reaches every sink
after 188 to 243 ps at the slow corner. The tree builders of the interface
and the AXI top are asked for 50 ps of skew, because the builder holds its
limit against the late latencies alone, so at 80 ps it left the interface's
register files some 45 ps ahead of its registers (91 ps over every sink).

The AXI top's layout at 2x2 took 861 s and its proof 218 s. Its hold repair
works to a margin of 20 ps before routing, because routing takes a few ps
from short paths into the write-data pins of the register files, whose hold
time is 50 ps. Its APB pins are placed in one group, because the APB
feed-through has only 433 ps between the tile budgets on both sides, too
little for a wire between pins on different edges of the die. The worst
setup path is that feed-through from `paddr_i` to `pslverr_o`, and the worst
hold path runs from an interface's target write-data register to
`m_wdata_o`. The tree reaches every sink after 327 to 382 ps at the slow
corner.

Every routed netlist is proven equal to its RTL by the equivalence step of
its `make pnr-*` target, which `make pnr-*-eq` repeats on an existing
layout: the router and the interface with the checker's control rule on,
the mesh and the AXI top with it off, and the register files compared at
their pins. The flop build of `bk_ram` (the 72 x 32 write-data buffer) is
written as registers in the reference. Started from unknown values, the
synthesized 3x3 netlist leaves reset with every control output known,
`tile_status_o` busy included (`make gate-xreset`, 775 cycles checked), and
the same netlist passes `all_pairs` of the top-level testbench in
gate-level simulation (`make gate-test`). The synthesized 2x2 netlist of the
AXI top leaves reset with every control output known and answers APB reads
of both meshes and all four interfaces (`make gate-axi-xreset`, 508 cycles
checked), and passes `axi_gate_random_2x2` of the AXI testbench, random
reads and writes from all four masters (168 answered) with its scoreboard
and protocol checks (`make gate-axi-test`, 1,938 cycles). That testbench watches the tile ports
of both meshes, which in the netlist it reads at the interfaces' ports.

Synthesis at the slow ASAP7 corner against 480 MHz, measured by
`make synth` (its steps `synth-router`, `synth-ni`, `synth-noc` and
`synth-axi`) with the constraints in `syn/`. Each step fails when the
synthesis estimate of the layout misses the clock, and also when the
estimate times the paths across the borders of kept modules only by shares
of the period, because it then cannot decide whether those paths meet it:

| Top | Cells | Registers | Area (um2) | Clock by the synthesis estimate of the layout |
|---|---|---|---|---|
| `bk_router`, default width | 38,425 | 9,046 | 5,554 | met with 8 ps to spare |
| `bk_ni`, default | 51,406 | 10,958 | 13,830 | met with 10 ps to spare |
| `bk_noc`, 12x8 at 256 bits, router kept | 3,726,711 | 868,642 | 534,992 | met with 49 ps to spare |
| `bk_axi_noc`, 12x8 at `DATA_W` 256 and `FLIT_W` 288, router and interface kept | 13,095,057 | 2,968,299 | 2,505,207 | missed by 29 ps, with the paths across the borders timed only by shares, so `make synth` fails (Known issues) |

`make synth` on a clean clone of the present tree took 467 s on the 8-core
build machine. Its step `synth-axi` used 644 s of processor time and at most
9.7 GB of memory. The router's latest
estimated path runs from the bead state of the turn controller to the
sideband output, and its layout above meets the clock with more to spare.
The AXI top's cells and area include its 3,072 register-file macros (2,400
of 64 words and 672 of 32 words).

Up to about 4 million cells the estimate times each path across the border
of a module that is built once (the router, the interface) as one path. Above
that size it gives each side of such a path a share of the period instead,
and its late entries in the default AXI top are all such shares: the
router's sideband output, which leaves a register through an inverter and
is given 105 ps, the interface's APB read data, given 124 ps, and the
status wire from a response-mesh router to its interface (8 ps late). The
same router borders are timed whole in the default mesh, and in
`make synth-axi SYNTH_AXI_BUILD=axi_4x4` (the AXI top at 4x4 with the
default widths, 2.2 million cells), whose estimate misses the clock by 5 ps
on the APB feed-through from `paddr_i` to `prdata_o`, a path inside the top
(Known issues), while its list of the
router's and interface's shares shows the same entries 27 ps and 22 ps
short. The 2x2 layout meets that feed-through, with a worst setup slack of
27.9 ps at the slow corner on its path from `paddr_i` to `pslverr_o`.

The synthesis of the AXI top at 2x2 that `make pnr-axi` lays out gives an
estimate 41 ps short of the clock, on a path from `s_bready_i` into the
reorder buffer that crosses the interface's border and is timed by a guessed
share. Its layout times that path whole and meets the clock, and `make pnr`
judges the layout, not that estimate.

## Verification closure

`make coverage` measured, in each of the three runs of `.ci/run` above
(eight jobs, beside the Verilator lint of the default AXI top), over 76 tests on the default,
static-bead and no-retire mesh builds and the AXI top at 4x4 (`DATA_W` 64,
`FLIT_W` 72), with one line excluded (the unreachable default of the
retirement sequencer's state case, `dv/coverage/exclusions.txt`):

| Group | Lines | Branches |
|---|---|---|
| Mesh | 96.5 % (970 of 1,005) | 98.7 % (543 of 550) |
| Network interface | 98.4 % (677 of 688) | 98.4 % (563 of 572) |
| AXI top (`bk_axi_noc`) | 100 % (23 of 23) | 100 % (8 of 8) |
| All RTL | 97.3 % (1,670 of 1,716) | 98.6 % (1,114 of 1,130) |

Of the 115 cover points 107 are hit. The eight misses are listed with their
reasons in `dv/coverage/known_misses.txt` and under Known issues. The figures
per file and the cover points are printed by the run, and the test list and
its method are described in `doc/verification.rst` (Coverage).

`make formal` proves, on the units at small sizes (`dv/formal/README.rst`):
credit conservation at depths 2 and 4, worm contiguity at depth 2, the
allocator's grant bounds and the bead controller's rules on a six-node column
with pacing and aborts, all unbounded; worm contiguity at depth 4 to 11
cycles; region formation on a 4x4 mesh of region units with one harvested
tile (90 cycles, the end of formation), up to two (80 cycles), every harvest
bit free (100 cycles) and the six rectangles that cut the mesh (136 cycles,
through the cut decision), and on 4x5 with a west-edge region between two
others (612 cycles, the end of formation); delivery of one packet on a 3x3
mesh without faults (25 cycles), with the centre tile harvested (31 cycles)
and with one free harvested tile (14 cycles). For the network interface it
proves per-ID order toward the master and exactly one answer per transaction
of the reorder buffer with four slots and a free response stream (bounded:
13 cycles with two slots in use, two answers of each, and 9 cycles with all
four), that the target offers a read-data packet only after the slave's last
beat and a B packet only after the slave's B and keeps `RREADY` high
(unbounded), and the step order of the retirement sequencer on 2x2 tiles
(unbounded). The 20 proofs passed in 774 s, 803 s and 909 s at four jobs beside the tests
in `make ci`. The formal properties also run as concurrent assertions bound
into every mesh test, the interface's unit tests and every AXI top test of
`make test`. `make formal-long` takes the two-tile, free-input and cut proofs
and each single harvested tile of the delivery proof deeper.

`dv/mutants/mutants.tsv` holds 65 planted faults (deliberate test bugs),
drawn by `dv/mutants/draw.py` and written to the table before they ran,
except M71. A fault counts toward its block's share only on logic that
synthesis keeps: the draw leaves out lines whose names all vanish once the
assertions are stripped and the logic with no path to an output is removed.
M35, M47, M59 and M63 sit on registers that feed only assertions, so they
stay in the table but do not count. M71 is written by hand and does not
count either: it loses a flit in the ejection buffer, and `perf_saturation`,
which carries a known-issue mark for its missed figure, must catch it, which
shows that the mark excuses the figure and nothing else.

| Block | Rows | Counted | Counted in control logic | Caught by their test | Proven or waived equivalent |
|---|---|---|---|---|---|
| Mesh | 32 | 30 | 15 | 29 of 32 (M71 among them) | M25 proven by `dv/mutants/equiv.py`, M15 and M35 waived with the reason in the table |
| Network interface | 33 | 30 | 15 | 30 of 33 | M51, M57 and M59 proven by `dv/mutants/equiv.py`, by induction on the unit concerned |

No mutant survives. `make mutants` ran the 65 rows in 218 s at four jobs on a clean clone, closing
with `65 passed, 0 failed`.

## Known issues

A release has all its features and no known data corruption or hang. Each
item below was read against that rule. None loses, duplicates or corrupts a
flit, and none hangs a block whose tiles keep the rules of the specification.

| Item | Reason |
|---|---|
| Saturation throughput 0.201 against 0.30 | The peak of the load sweep on the default build (`perf_saturation`). The same sweep with the beads fixed also peaks at 0.201, and `FIFO_DEPTH` 16 reaches 0.268. The bisection bound of uniform traffic on 12x8 is 0.330, and the design review expected about 0.15 for a wormhole mesh without virtual channels at depth 4. The target stands. |
| Migrating beads lose past the saturation peak | At an offered load of 0.225 the default build accepts 0.158 against 0.183 with fixed beads, and with every source always offering 0.124 against 0.169 (`perf_saturation`, `perf_saturation_static`). Up to the peak both accept what is offered. |
| Harvest throughput 0.074 to 0.149 against 0.20 | Per enabled tile, on all eight fixed patterns, and within the model's channel-load bound at the initial beads, which is itself below 0.20 on every pattern. |
| The shadow join can disable more tiles than a ring needs | The join fires only where other regions force traffic back toward the FB-4 from both sides. A search of targeted patterns found it on ring-free patterns too, which then lose tiles. The rule is checked on the exhaustive 5x5 set and the seeded sweep, not proven in general. |
| Join rounds are bounded by argument | Fewer join rounds than twice the number of regions is argued in `doc/interface.rst`, not proven. The boot bound check of the testbench allows one round, and no test pattern needs more. |
| The join phase is not proven formally | The smallest mesh on which the join disables tiles is 6x10, beyond the proofs. The 4x5 proof shows only a west-edge region that the rule leaves apart. The join is covered by the region unit tests and by the `a_no_shadow` check in every mesh test. |
| The region proof with free fault inputs stops short of the end of formation | It reaches 100 cycles in `make formal` and 134 in `make formal-long`, where formation can take 232. `dv/formal/sweep_region.py` simulates all 65,536 patterns of 4x4 to the end, outside CI. The delivery proof with a free harvested tile reaches 14 cycles, and each single tile reaches the bound only in `make formal-long`. |
| A bead demand can wait forever | Behind higher-priority demand, or while requests stand on both sides of a paced bead, as specified. It costs adaptivity, never a legal path. |
| A tile that breaks the epoch rules holds the epoch until reset | As specified (`doc/interface.rst`, Retirement): a tile must finish the packet it injects and keep taking ejected beats while an epoch runs. The epoch register sets `TIMEOUT` and `DRAIN` names the lowest busy tile. |
| Injection between back-to-back epochs | When a further retire request waits as an epoch resumes, the next epoch starts at once, so each ingress is open for about two cycles between them. |
| Router window accesses during the map phase | They wait through the whole map phase, and APB has no time-out. |
| Epoch tables of the testbench | The testbench takes the requests that join an epoch at the first read of `EPOCH` in that epoch, while the block takes those that are high as the pause command passes. No test raises a request between the two, and one that did would fail on a missing table. |
| Deadlock tests show delivery, not the hang | With the shadow join undone, flows built from the model's ring ran 200 rounds without a hang, so the shadow tests could not have shown the deadlock that the model finds. |
| Coverage gaps of the mesh | The bead controller's own testbench does not compile in the coverage simulator, so the abort cover point is reached only in `make test` and the bead proof. The FB-9 detour cover point cannot be reached on any mesh, for the reason given in `dv/coverage/known_misses.txt`. |
| Equivalence of the routed mesh | It is proven with the checker's control rule off, because with the rule on the proof is undecided on the reset synchronizer, so glitches on the mesh's reset tree are not checked. The router is proven with the rule on. |
| Hold padding | Most of the buffers that the layout adds pad hold on input ports, whose minimum delay of 100 ps is shorter than the clock tree. |

The network interface and the AXI top of release 1.1 have these known
issues, read against the same rule. None of them loses, duplicates or
corrupts a transaction, and none hangs a block whose masters, slaves and
software keep the rules of the specification.

| Item | Reason |
|---|---|
| `make synth` fails on the default AXI top | The synthesis estimate of `bk_axi_noc` at 12x8 misses the clock by 29 ps (`make synth-axi`), and times the paths across module borders only by shares, so `make synth` fails. Its late entries are shares of paths across the borders of the router and the interface, which the estimate does not time as whole paths above about 4 million cells (Implementation). The share of the router's registered sideband output stays 25 to 32 ps short of the register's own delay at high synthesis effort, with the kept modules built in place, and with a flip-flop that drives the port without an inverter. The router, the interface and the default mesh meet the clock in `make synth`, and every layout of `make pnr` meets it. |
| The APB feed-through misses the synthesis estimate at 4x4 | `make synth-axi SYNTH_AXI_BUILD=axi_4x4` (the AXI top at 4x4 with the default widths) misses the clock by 5 ps on the combinational APB path from `paddr_i` to `prdata_o` through the top's decode, a path timed whole. The 2x2 layout meets the same feed-through with 27.9 ps to spare at the slow corner. No layout larger than 2x2 has been run, so the feed-through is not shown to meet the clock at the default 12x8, where the estimate times it only by shares. |
| Owed completions of a retired tile | A slot of a retired tile whose timed-out transaction still owes completions stays out of use, because the answers to the tile are refused by the response mesh. Software releases them on the retired tile's own interface (doc/ni.rst, Timeouts). Until it does, the retired tile's master can run out of slots and wait. |
| Write bandwidth at `FLIT_W` 64 | Three header flits limit one initiator's writes to 0.842 beats per cycle, below the 0.85 target. The target is met at the default and at `FLIT_W` 72. |
| `TGT_TIMEOUT` written to 0 while a slot has timed out | `TGT_TIMEOUT` 0 turns the target timeout and isolation off, but a slot that had already timed out can still start isolation through the full-table trigger, and in isolation with the timeout off no slot times out, so the slots taken before isolation are answered only when their slave answers. A write of 0 at run time is not covered by a test. |
| Models near their time limit | On a machine loaded by other jobs, `ni_message_refusals` (386 s) and `ni_pick` ran past the 300 s that `make model` allows and failed; alone they take about 190 s and 170 s, and `ni_pick_rtl` about 250 to 300 s. |
| Models leave parts out | Each Murphi model is cut down to run within five minutes, and `dv/protocol/README.rst` lists what each leaves out (for example W data and staging blocks in the message model, reads of one chunk behind the ingress stage, and a chunk of one flit in the RTL pick model). The message model has no clock, so it cannot tell a target timer started at intake from one started at the handshake for a request that waits and is then taken; the directed tests `axi_tgt_timer_queue` and `axi_tgt_timer_epoch` and the target unit test cover that rule. |
| The release race test uses harvest | `axi_ce4_release_ingress` disables its destination by harvest at boot, not by a retirement, because an epoch's drain empties the input FIFOs, so no head can be held in the ingress across it. |
| No AXI test reaches the join rule | `axi_fault_cut` reaches the partition rule at boot and at a retirement. The join patterns need meshes of 5x5 to 6x10, which were left out of the AXI list for run time. |
| Bounded proof of the reorder buffer | abc pdr did not close it, so it is bounded: depth 13 with two of four slots in use, which covers two answers of each slot, and depth 9 with all four, which covers only the first. Multi-chunk bursts, the release and a busy request mesh are not modelled. The checks of response codes, read data and generations exist in the proof's wrapper only; in simulation the testbench's scoreboard checks them. |
| `make ci` can take over half an hour | Three runs of `.ci/run` on the 8-core build machine (Running the checks) took 2,139 s, 2,476 s and 2,694 s, above the half hour aimed at. Coverage, with the Verilator lint of the default AXI top beside it (764 s to 814 s, 8.7 GB), took 848 s to 1,097 s, most of it in building the coverage models of the 5x5 mesh (411 s to 542 s) and of the AXI top (380 s to 538 s). Two runs of the same `make ci` on the previous release's tree took 1,534 s and 1,977 s on the same machine, whose speed varies by a quarter or more between runs. |
| Cover points of the interface missed by `make coverage` | Isolation on `AWREADY` and on `ARREADY` held low is driven and its cause checked only by the target unit test (`ni_tgt` in `make test`), which is not in the coverage list, so `c_isolate_awready` and `c_isolate_arready` are missed. `c_release_forgets` (a release that forgets a completion still owed) is reached by no test, and why has not been looked into. `c_boot_set`, `c_queued` and `c_event_backlog` are listed with their reasons in `dv/coverage/known_misses.txt`. |
