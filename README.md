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
   error response <--- | bk_epoch: tree node, bk_ingress (head check, refusal)|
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

- Full mesh `bk_noc` with its final ports: per-tile AXI4-Stream injection and
  ejection, error responses, harvest fuse, retire request and acknowledge, and
  one APB4 port.
- Router pipeline with static route at FIFO write, credit-based output
  selection with LFSR tie-break, separable round-robin allocation with worm
  locks, back-to-back worms without a lost cycle, and a two-entry ejection
  buffer.
- Abacus beads at their initial positions in every column segment, with the
  turn permissions and the LBDR bits they imply.
- Ingress with registered head check: refusal of destinations outside the
  mesh, of invalid lengths and of a disabled source, each with one error
  response; the header length is authoritative and a `tlast` mismatch is
  answered and counted.
- Boot sampling of `harvest_i | retire_req_i` and distributed fault-region
  formation over the control tree: both formation rules of the reference
  paper to a fixed point, the partition rule, classification into the nine
  region types, ring positions, extensions to the reference nodes M and m,
  per-node region records, and bead initialization per column segment.
- Routing around fault regions: the full detour table for the nine region
  types (`doc/routing.rst`), decisions against M and m on the extended
  boundaries, and per-node turn masks, proven deadlock-free and complete by
  the reference model for every pattern of up to three faults on 5x5 and for
  seeded patterns on 12x8.
- Disabled-tile map at every ingress, with refusal of packets to disabled
  tiles (`ERR_DST_DISABLED`) and from them (`ERR_SRC_DISABLED`).
- A control tree with phase commands, quiet polls and a resume wave, and the
  APB4 global register window.
- Run-time retirement (`RUNTIME_RETIRE`): a pause wave that closes every
  ingress at a packet boundary, drain polls with sticky busy bits and the
  lowest busy tile in the `DRAIN` register, the region phases again, the new
  map and a resume wave that raises `retire_ack_o`.
- Router register windows over the control tree: status, connectivity,
  region records, masks, beads and bead limits, turn permissions, received
  LBDR bits, and counters of flits per output, packets injected, ejected and
  refused, length mismatches and bead moves, with clear and freeze.
- Concurrent assertions in every unit: FIFO overflow, credit bounds, worm
  contiguity, lock exclusivity, empty legal set, stream and APB handshakes.

The specification is `doc/interface.rst`. The unit contracts are in
`doc/microarchitecture.rst`, the review findings and the tests that cover them
in `doc/design_review.rst`, and the register offsets in `sw/bk_regs.h`.

## Running the checks

```
make ci
```

runs `make lint` (Verilator `-Wall` and slang on the 3x3 64-bit build and the
default 12x8 256-bit build, and on one router), `make test` (reference model
tests, register header check, every test of `dv/tests.txt`, mutants) and
`make elab` (synthesis lint of both builds: no latch, loop, undriven or
multiply driven net). `.ci/run` installs what these need and calls `make ci`.
`make synth` synthesizes the default mesh and `make synth-router` one router.

`make test` holds 115 reference-model tests (two of them the exhaustive
proofs, one an expected failure listed below), the register header check, 114
simulation tests (105 pass, 9 throughput measurements are known issues) and
the 30 mutants.
`.ci/run` took 543 s and 590 s in two runs on an 8-core machine, before the
retirement tests were added.
The tool bindings are in `tools/` (see `tools/README.rst`).

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Zero-load head latency | 3 cycles per hop | exactly `c + 5 + 3h` from acceptance to ejection, 0 to 18 hops | `make test` (`perf_zero_load_latency`) |
| Body flits at zero load | 1 per cycle | 1.000 (16-flit packet) | `make test` (`perf_long_packet`) |
| Back-to-back 4-flit worms on one link, depth 4 | 1.0 flit per cycle | 1.000 | `make test` (`perf_line_rate_depth4`) |
| Back-to-back 4-flit worms on one link, depth 2 | 0.5 flit per cycle | 0.500 | `make test` (`perf_line_rate_depth2`) |
| Saturation throughput, uniform random, 4-flit packets, 12x8, 256 bits, no faults | 0.30 flits per node per cycle | 0.163 (missed) | `make test` (`perf_saturation`) |
| Retirement of one tile at 0.40 flits per tile per cycle, 4-flit packets, 12x8, 256 bits | 3,000 cycles from request to resumed injection | 1,214 cycles to the acknowledge (drain 242 cycles), 1,328 with 16-flit packets | `make test` (`retire_load`, `retire_long`) |

Throughput per enabled tile with 10 % of the tiles harvested (ten faulty
tiles on the default mesh, fixed patterns `harvest-0` to `harvest-7`), target
0.20, measured by `make test` (`perf_harvest_0` to `perf_harvest_7`):

| Pattern | 0 | 1 | 2 | 3 | 4 | 5 | 6 | 7 |
|---|---|---|---|---|---|---|---|---|
| Measured | 0.109 | 0.052 | 0.092 | 0.073 | 0.115 | 0.144 | 0.134 | 0.089 |

Every pattern misses. The model's channel-load bound at the initial beads is
below 0.20 on every pattern too (the test log prints the enabled count and
the bounds beside each figure).

Synthesis at the slow ASAP7 corner against 480 MHz (2083 ps), measured by
`make synth-router` and `make synth` with the constraints in `syn/`:

| Top | Cells | Registers | Area (um2) | Clock by the layout estimate |
|---|---|---|---|---|
| `bk_router`, default width | 37,062 | 8,784 | 5,352 | met with 20 ps to spare |
| `bk_noc`, 12x8 at 256 bits, router kept | 3,407,652 | 806,581 | 490,498 | met with 61 ps to spare |

The router row includes run-time retirement and the router windows, the
mesh row was measured before them. By ideal clocks the router's worst path
runs 167 ps late, from `coord_i` into the region unit's change flag, which
the layout estimate does not see because `coord_i` is a constant in the
mesh. Place and route has not been run.

The 30 planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs, 15
in control logic, spread over all seven units) run in `make test`: 27 are
caught by their test, 2 are waived as equivalent with the reason in the table,
and 1 survives (below).

## Known issues

| Item | Reason |
|---|---|
| Saturation throughput 0.163 against 0.30 | Measured with every source always offering. The initial beads permit ES only in row 0 and EN only in the top row, so eastbound traffic routes vertically first, and bead migration is not built. XY routing on the same router measured about 0.21 in a trial, and 0.25 at FIFO depth 16. The design review expected about 0.15 at depth 4 for this architecture. |
| Harvest throughput 0.05 to 0.14 against 0.20 | Per enabled tile, on all eight fixed patterns. The beads stay at their initial positions, and the model's channel-load bound at those positions is already below 0.20 on every pattern. |
| Deadlock around an FB-4 with regions above and below its east column | The model finds a ring of waits on a 6x10 mesh with tiles (3,0), (0,5), (2,5), (4,5) and (4,8) faulty, at the initial beads. No local rule fixes it. A mesh with such a pattern can hang. It is kept as an expected failure in `dv/model/test_regions.py`, and no top-level test covers it. The 5x5 proof of every pattern of up to three faults and the 12x8 harvest patterns are not affected. |
| A mesh whose formation disables every tile | Specified (every packet is refused) but not tested. |
| Mutant M25 survives | It changes the reset value of the root's map step counter, which is never observed, because every phase change clears the counter. The argument is written in `dv/mutants/mutants.tsv`. The equivalence tool could not prove it without that invariant, and both waivers are used. |
| Bead migration and its build option | Not built. Beads stay at their initial positions. |
| Injection between back-to-back epochs | When a further retire request waits as an epoch resumes, the next epoch starts in the following cycle, so each ingress is open for about two cycles between them. A run of requests arriving one by one keeps injection closed for about 1,000 cycles each on the default mesh. |
| A tile stuck in the middle of a packet, or not accepting ejected packets | Holds the drain forever, as specified. The epoch register sets `TIMEOUT` after its bound and `DRAIN` names the lowest busy tile, but the epoch cannot be abandoned short of reset. |
| Coverage, formal proofs, place and route | Not run in this release. |
