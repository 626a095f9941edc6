Verification plan
=================

The block is verified against its specification (``interface.rst``) by a
reference model, a top-level testbench, unit testbenches for the hardest
units, performance tests that measure the stated targets, and a set of planted
faults that the tests must catch. Expected values come from the model or from
checkers written from the specification, never from the RTL.

Reference model
---------------

``dv/model`` is a Python model written from the specification. It computes
the bead permissions of every node, the LBDR bits, and the legal output set of
every node, input and destination together with the permission that each
member depends on. It proves deadlock freedom (the channel dependency graph
built from every reachable routing state is acyclic) and reachability (every
enabled pair is delivered along every legal choice) for every mesh from 2x2 to
6x6 and 12x8 at the initial beads, for every bead placement on 4x4 and for
seeded placements on 12x8. A negative test shows that the checker finds a
cycle when the right-boundary rule is broken. The testbenches load the model's
tables with ``$readmemh``. They are generated at build time by
``dv/model/gen_tables.py``.

With fault regions, the region model proves every 5x5 pattern of up to three
faults, the eight harvest patterns and a fixed sample of seeded patterns in
``make test``. ``make model-sweep`` (outside ``make ci``) checks thousands of
seeded patterns on seven mesh sizes from a master seed that it prints.
``dv/model/gen_region_tables.py`` writes the expected formation, records and
bead stop bits of each pattern for ``tb_region``, and the tables of a boot
pattern followed by retirement epochs, each epoch grown from the disabled
set of the one before. The model also lists the legal bead moves of a
segment under its limits and demand, and checks every placement within
limits and every step of a move, for the bead controller's testbench and the
bead monitors.

Top-level testbench
-------------------

``dv/tb/tb_noc.sv`` drives every tile of ``bk_noc`` with an AXI4-Stream source,
an ejection sink and an error-response sink, each with random backpressure,
and drives the APB port. A scoreboard checks exactly-once delivery, payload
integrity, the source field written by the network, contiguity on every
ejection port, the length rules, and that every refused or mismatched packet
gets exactly one error response in packet order. A link monitor checks worm
contiguity on every internal link, and a grant-legality monitor follows each
head from hop to hop and checks each output against the model's legal set. A
cycle watchdog turns a hang into a failure. Every RTL assertion is on in every
test.

Every packet carries a unique id in bits 63:32 of its head flit, and every
other 32-bit word is a function of the id, the beat and the word, so a beat
can be checked wherever it turns up. The source field is sent as random bits.
The scoreboard predicts each packet when its first beat is taken. A packet
from a disabled tile, with a length of 0 or above ``MAX_LEN``, or for a
destination outside the mesh or disabled, is expected back as one error
response with the first code that applies, in packet order per tile. The disabled tiles are
those of the fault pattern as the model forms it, absorbed and sacrificed
tiles included. Any other packet is expected exactly once at its destination,
with the real source in the source field, ``min(len, beats)`` flits, an intact
payload and ``tlast`` on its last flit, followed by ``ERR_LEN_MISMATCH`` when
``tlast`` disagreed with ``len``. A stalled beat or response must stay
unchanged, and nothing may be outstanding at the end of a phase.

The link monitor checks on every link that no head starts inside an open worm
and no body flit travels outside one, that no flit leaves the mesh or touches
a disabled tile, and that no head turns back through its input. In a mesh
without a fault pattern every head must also move closer to its destination.
Detours around a region are not minimal, so with a pattern the legal sets
alone decide. The grant-legality monitor follows each head by its id and
checks every output it takes, the ejection included, against the legal set
for that router, input port and destination.

A bead monitor runs in every test from the cycle the first ingress opens. It
reads the turn permissions and bead positions of every ``bk_turn_ctl`` and
the lock matrix of every ``bk_alloc``, and checks each column segment of
enabled nodes every cycle against the bead rules of ``routing.rst``:

* no node permits ES above a node that permits SW, and no node permits NW
  above a node that permits EN;
* every node of the segment places one cw and one ccw bead at the same row,
  or, for at most two cycles after a commit, between the old and the new
  node;
* a bead moves one node at a time, starts at the end of its segment that the
  specification gives, stays within the pins and bounds that the model gives
  for its segment (``limits.hex`` beside the legal sets), and never moves in
  a build without migration;
* a restricted turn is never withdrawn from a node while a worm holds it
  there (ES holds the west input on the south output, SW the north input on
  the west output, EN the west input on the north output, NW the south input
  on the west output).

The monitor pauses in the region phases of a retirement epoch, from the
first router that enters formation until the first router runs again. The
network is empty then, and the beads are placed again by a wave that crosses
the tree, so the segments and bead positions disagree for a while. It starts
again from the new initial positions, under the bead limits of the new
formation.

Both monitors follow every formation. ``python3 dv/model/gen_tables.py
--epochs NAME`` writes the legal sets, static routes and bead limits of each
formation that a test can reach: one table set for the faults held through
reset, and below it one for each epoch, formed from the disabled set before
it plus the tiles that join it (``routing.rst``, Formation). ``NAME`` is the
test's retirement scenario, or ``single`` for every single tile disabled at
boot or retired at run time on a fault-free mesh. The testbench watches every
read of ``EPOCH`` on the APB port, and the tests poll it throughout an epoch.
The first read that shows an epoch in a region or map phase switches the
tables. At that read the drain has ended, so every head seen on a link before
it was granted under the old tables, and no ingress opens before the resume
command, so every head after it is granted under the new ones. The testbench
checks that no head is in the network at the switch, and fails a test whose
epoch resumes before a read saw its region phases. The bead monitor takes the
new limits when it next starts from the initial beads. After a reset the
tables of the faults then held are loaded.

With migration built, the grant-legality monitor checks each output against
the model's static candidates and the permissions that the node holds when
the head leaves its FIFO, because the legal sets at the initial beads no
longer apply. A restricted turn that is not forced must be permitted at the
node (``perm_o`` of its ``bk_turn_ctl``) in the cycle the head leaves the
FIFO, a worm's lock keeps that permission from the grant on, and the turn
that the head needs at the next node is checked there. The monitor counts the
hops that only moved beads make legal. The ``*_static_beads`` tests build the
mesh without migration and keep the exact check at the initial beads.

Tests
-----

``dv/tests.txt`` lists every test. ``make test`` runs them all. Each test's
seed is derived from its name, so no seed is stored.

Every ``tb_noc`` test except ``harvest_source`` and ``retire_at_boot`` reads
the epoch register in the first cycle after reset and polls it until it
reads the run phase. It fails when boot takes longer than the bound of the
interface specification or when a stream beat is taken while the register
still reads boot. Every tile whose retire request was held through reset must
raise ``retire_ack_o`` within ``COLS + ROWS`` cycles of the run phase, and no
other tile may. A phase fails after 20,000 cycles without a packet or
response moving, after 4,000 in the ``region_pairs`` tests and after 2,000 in
the flow and ``region_random`` tests, so a deadlock fails early.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``all_pairs``, ``all_pairs_2x2``
     - 4x4 at 64 bits, 2x2 at 128 bits
     - Every source and destination, a tile to itself included, lengths 1, 2,
       4 and 16
   * - ``uniform_random``, ``uniform_depth2``, ``uniform_wide_deep``
     - 4x4 at depths 4 and 2, 5x3 at 512 bits and depth 16
     - 3,000 packets (1,500 in the other two) of 1 to 16 flits to random
       destinations, a few of them refused or mismatched, backpressure on every ejection and error port,
       gaps inside and between packets
   * - ``refusals``
     - 4x4
     - Every refusal code from every tile between good packets: destinations
       outside the mesh, lengths 0 and above 16, and a packet that breaks two
       rules
   * - ``refusals_stall``
     - 4x4
     - Error channel held full: the ingress takes the packet whose response
       waits, the one whose response is due and at most one further beat,
       ``inj_tready`` stays low until the channel is freed, and the responses
       come out in order
   * - ``tlast_mismatch``
     - 4x4
     - Early and late ``tlast``, ``tlast`` on beat 1 of a 16-flit header and
       32 beats past ``len``, gapless and with gaps
   * - ``reset_mid_traffic``
     - 4x4
     - Reset twice in random traffic and once during boot, with the tile
       models reset alongside, then clean traffic, an APB access and a stream
       beat in the first cycle after each reset, and ``SCRATCH`` reading 0
       again
   * - ``random_init``
     - 4x4
     - Random traffic from a random register state before reset
   * - ``apb_global``, ``apb_global_wide``
     - 4x4, 5x3
     - Every global register against the build, writes to read-only
       registers, ``SCRATCH`` with byte strobes and ignored address bits 1:0,
       ``pslverr`` on unmapped offsets, on routers outside the mesh, on
       unmapped router offsets and on windows 2 and 3, no wait states in the
       global window, every router's ``STATUS`` with exactly
       ``2*(x + y) + 3`` wait states, ``CTRL`` freeze and clear with every
       counter reading 0 after the clear, an access during boot
   * - ``harvest_source``
     - 4x4
     - A harvested corner tile refuses its own packets with
       ``ERR_SRC_DISABLED``, its ``retire_ack_o`` stays low, and the traffic
       among the other tiles is delivered
   * - ``retire_at_boot``
     - 4x4
     - The far corner, held out by ``retire_req_i`` through reset, stays
       disabled and is acknowledged by the end of boot
   * - ``retire_runtime``
     - 4x4
     - A random tile retired while the others exchange traffic: the drain
       phase read on the epoch register, the acknowledge within 3,000 cycles,
       refusals from and to the tile afterwards, one epoch counted in
       ``EPOCH`` and the tile retired in the router window
   * - ``retire_load``, ``retire_long``
     - 12x8 at 256 bits
     - Retirement at 0.40 flits per tile per cycle with 4-flit and 16-flit
       packets, 2 % of the long ones with ``tlast`` up to 48 beats late:
       cycles from the request to the first beat injected again against
       3,000, every packet accounted for, and the tile refusing afterwards
   * - ``retire_reference``, ``retire_several``, ``retire_mid_epoch``
     - 12x8 at 64 bits
     - A retirement that moves M, three at once, and a request that arrives
       in the drain phase and waits for a second epoch, with every router
       window against the model before and after and ``EPOCH`` counting one
       or two epochs
   * - ``retire_partition``, ``retire_stuck``, ``retire_reset``
     - 12x8 at 64 bits
     - Design review findings 8, 9 and 10. ``retire_partition`` sends every
       pair after the retirement (columns 0 to 6 refuse, 7 to 11 deliver),
       and then the requests of a sacrificed and a retired tile are
       acknowledged within two cycles without an epoch. In ``retire_stuck``
       the harvested tile (7,4) offers a packet without ``tlast`` forever and
       (1,6) never takes its error responses, while (3,2) retires within
       3,000 cycles. In ``retire_reset`` (4,4) is retired, then the block is
       reset in traffic with the request held, and the tile stays disabled,
       is acknowledged at the end of boot and starts no epoch.
   * - ``retire_answers``
     - 12x8 at 64 bits
     - Every tile answers each request it takes with 1 to 8 flits and keeps
       taking requests while its answers wait (S2). A retirement in this
       traffic ends within 3,000 cycles and every request and answer is
       accounted for.
   * - ``reset_mid_epoch``, ``retire_err_stall``
     - 4x4
     - Reset in the pause, drain or a later phase of an epoch with the request
       held, after which the tile is disabled from boot on, and a packet behind
       a full error channel while its destination retires, which must never be
       delivered (S4)
   * - ``retire_off``, ``retire_static``
     - 4x4, ``RUNTIME_RETIRE`` 0
     - A late request starts no epoch, is not acknowledged and leaves the
       tile's traffic delivered. In ``retire_off`` a request held through
       reset still disables its tile.
   * - ``retire_boot_static``
     - 4x4, ``RUNTIME_RETIRE`` 0
     - A tile held out by ``retire_req_i`` through reset is disabled and
       acknowledged at the end of boot
   * - ``long_worms``, ``long_cut``
     - 8x8 at 128 bits, ``MAX_LEN`` 31
     - 31-flit worms between the corners and from every tile to the tile
       opposite it, gapless and then with gaps and backpressure, and packets
       whose ``len`` of 31 is followed by 32, 40 or 93 beats, each cut after
       beat 31, answered with ``ERR_LEN_MISMATCH`` and the further beats
       dropped
   * - ``uniform_len31``
     - 4x4, ``MAX_LEN`` 31
     - ``uniform_random`` with packets of 1 to 31 flits
   * - ``len_limit_20``, ``len_limit_31``
     - 4x4, ``MAX_LEN`` 20 and 31
     - From every tile a packet of ``MAX_LEN`` flits delivered, one with a
       beat less and one with a beat more cut, and lengths ``MAX_LEN + 1``
       (with 1 and ``MAX_LEN + 1`` beats), 31 and 0 refused with
       ``ERR_LEN_INVALID``, only 0 at 31
   * - ``refusals_len20``, ``apb_global_len31``
     - 4x4, ``MAX_LEN`` 20 and 31
     - ``refusals`` with the lengths above 20, and ``BUILD1`` reading
       ``MAX_LEN`` 31 (``apb_global`` reads 16)
   * - ``status_boot``, ``status_static``
     - 4x4, ``RUNTIME_RETIRE`` 1 and 0
     - Boots without faults, with the fuse of (3,0), with the request of
       (3,3) held through reset and again without faults: ``disabled`` from
       the fourth edge after reset for the faulty tile alone,
       ``retire_ack_o`` one cycle before ``paused`` falls, every router's
       ``STATUS`` against ``disabled``, and both edges of both bits. The
       status monitor runs in every ``tb_noc`` test. It checks the reset
       values, that ``disabled`` never falls outside reset and changes only
       while ``paused`` is high, in a form or cut phase or at the fourth edge
       after reset, that ``paused`` rises and falls exactly one cycle after
       the router enters the pause and run phases, which reach tile (x,y)
       ``x + y`` cycles after tile (0,0), that no packet starts while
       ``paused`` is high, that ``inj_tready`` rises with the fall of
       ``paused`` at the end of boot, and that ``retire_ack_o`` rises only as
       the router enters the run phase or while ``paused`` is low, and only
       with ``disabled`` high. ``disabled`` is compared with the tiles that the
       test expects disabled after boot and after every epoch.
   * - ``status_pattern``
     - 5x5, ``cut-column-west``
     - The fuses of the pattern from the fourth edge, the tiles that
       formation absorbs and sacrifices in form and cut phases, every
       router's ``STATUS`` against ``disabled``, and traffic around the
       regions
   * - ``status_retire``
     - 4x4
     - A run-time retirement: ``disabled`` of the tile two cycles after its
       router enters the first form phase of the epoch, ``retire_ack_o`` one
       cycle before ``paused`` falls and ``STATUS`` against ``disabled``.
       Then a reset with the request held, in which ``disabled`` falls, and
       from the fourth edge after it ``disabled`` is high again.
   * - ``all_pairs_static_beads``, ``uniform_static_beads``,
       ``region_fb5_static_beads``, ``finding1_cw_static_beads``
     - 4x4 to 8x8, ``BEAD_MIGRATION`` 0
     - The same checks as the tests they repeat, with the beads fixed
   * - ``region_shadow_join``, ``region_shadow_5x5``, ``ripple_random``
     - 6x10, 5x5, 16x16 at 64 bits
     - All pairs on the ``shadow-join`` and ``shadow-apart`` patterns, and
       random traffic on a 16x16 mesh whose boxes grow late, under the grant
       monitor
   * - ``apb_windows``, ``apb_epoch_access``, ``apb_counters``
     - 5x5, 4x4
     - Every router register against the model after boot and after a
       retirement, with wait states, unmapped offsets, routers outside the
       mesh and writes to read-only registers, accesses during reset
       release, boot and an epoch with ``DRAIN`` read in the drain phase,
       and every counter against the flits counted on the links and the
       scoreboard, then freeze, clear while frozen, release and clear
   * - ``smoke_default``, ``smoke_16x16``
     - 12x8 at 256 bits, 16x16 at 64 bits
     - Random traffic on the default and the largest mesh
   * - ``route_4x4``, ``route_12x8``
     - unit
     - ``bk_route`` against the model: candidates and LBDR dependences for
       every node, input and destination, the next-node turns, connectivity,
       the selection (unlocked outputs, then credits, then the tie rule), the
       held choice, leaving a locked output and the frozen choice
   * - ``alloc_bound``
     - unit
     - ``bk_alloc`` under heavy contention for one output, with stalled tail
       pops and heads behind tails: work conservation, and the grant bounds
       of the ordering table counted in the testbench. Every mesh input must
       reach the bound of four and the local input must wait past its yield.
   * - ``turn_ctl_column``, ``turn_ctl_long``
     - unit
     - A column of six ``bk_turn_ctl`` with the feeding neighbors modelled:
       random demand, candidates, locks, limits, segment breaks and
       re-initialization, checked every cycle against a reference of the
       bead rules written in the testbench
   * - ``region_4x4``, ``region_5x5``, ``region_12x8``, ``region_16x16``,
       ``region_6x10``, ``region_join_5`` to ``region_join_46``,
       ``region_apart_5x5``, ``region_apart_4x9``, ``region_west_run_join``,
       ``region_west_run_apart``, ``region_ripple_column``,
       ``region_ripple_row``
     - unit
     - A grid of ``bk_region`` driven through the phases like the root, on
       hand-worked and seeded fault patterns, second formations after
       retirements, shadow joins and boxes that grow late: status, records,
       masks, bead limits and initial beads against the model, and the
       number of passes
   * - ``route_fb1`` to ``route_fb9``, ``route_review_s1``,
       ``route_finding1``, ``route_harvest_1``, ``route_harvest_7``,
       ``route_extension_fb8``, ``route_extension_fb5``
     - unit
     - ``bk_route`` with region records and turn masks against the model's
       static entries, and forced ports taken whatever the beads say. The
       two extension tests use seeded patterns whose extensions end on
       another region's ring (an FB-8 on 5x5, an FB-5 and an FB-2 on 8x8),
       so that destinations lie beyond M or m and the diverting entries of
       the extension nodes apply
   * - ``region_fb1`` to ``region_fb9`` and the other ``region_*`` tests,
       ``review_s1_*``, ``finding1_*``
     - 4x4 to 8x8
     - Every region type, the partition cuts, a one-node segment, a merge, a
       destination below M, the second review's four packets and the first
       review's two flow sets, all pairs or repeated flows under the grant
       monitor with the pattern's legal sets
   * - ``harvest_random_0`` to ``harvest_random_7``
     - 12x8 at 64 bits
     - Uniform random traffic on the fixed harvest patterns
   * - ``perf_harvest_0`` to ``perf_harvest_7``
     - 12x8 at 256 bits
     - Peak accepted throughput per enabled tile of the load sweep on the
       fixed harvest patterns against 0.20, with the model's enabled count and
       bounds beside each figure
   * - ``tlast_stall``
     - 4x4
     - Length mismatches behind a full error channel
   * - ``perf_line_rate_depth4``, ``perf_line_rate_depth2``
     - 8x2 at depths 4 and 2
     - Back-to-back 4-flit worms along a row at 1.0 and 0.5 flits per cycle
   * - ``perf_zero_load_latency``
     - 12x8 at 256 bits
     - Head latency ``c + 5 + 3h`` for 0 to 18 hops
   * - ``perf_long_packet``
     - 12x8 at 256 bits
     - A 16-flit packet's body at one flit per cycle
   * - ``perf_saturation``
     - 12x8 at 256 bits
     - Peak accepted throughput of a Bernoulli load sweep of uniform random
       4-flit packets, against 0.30 flits per node per cycle
   * - ``perf_saturation_depth16``, ``perf_saturation_static``,
       ``perf_transpose``, ``perf_transpose_static``
     - 12x8 at depth 16, 12x8 without bead migration, 8x8 with and without
       bead migration
     - The same sweep at depth 16, without bead migration and under
       transpose traffic, reported as figures without a target

Beads and deadlock freedom
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each test below runs with migration built (``BEAD_MIGRATION=1``, the default),
and the tests whose names end in ``_static`` repeat one with
``BEAD_MIGRATION=0``, where the bead monitor also checks that no bead leaves
its initial node. With migration built, each traffic test fails unless its
traffic moved a bead (in ``bead_held_turn`` and ``bead_finding2`` the cw bead
of column 2), and the log gives the number of hops that only the moved beads
made legal.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Checks
   * - ``bead_monitor``, ``bead_monitor_static``
     - 4x4
     - Faults forced on the monitor's taps of column 1: ES above SW, EN below
       NW, a second cw bead, a lost bead, a bead between two nodes for six
       cycles, a jump of two rows, ES withdrawn under a worm lock, and a cw
       bead one row up at boot. Each must be reported with its kind, and a
       one-cycle commit, a one-node move and dropped permissions must not.
   * - ``bead_limits``, ``bead_limits_static``
     - 5x5, FB-5 at (2,2)
     - Beads forced past M in the west column and off the pinned ccw node
       (2,1) must be reported as limit violations, and a cw move within the
       east column's bound must not. Random traffic follows.
   * - ``bead_transpose_4x4``, ``bead_transpose_8x8``, ``bead_hotspot_4x4``,
       ``bead_hotspot_8x8``
     - 4x4, 8x8 at 64 bits
     - Transpose traffic in rounds, and 40 % of the packets to the middle
       tile, which ask for ES and EN away from the initial beads
   * - ``bead_held_turn``
     - 4x4
     - Slow 16-flit worms through SW at (2,0) to throttled tiles while
       eastbound traffic asks for ES at (2,1). The worms must hold the turn
       for at least 200 cycles.
   * - ``bead_finding2``
     - 4x4
     - The traffic of the first review's finding 2: slow 16-flit worms hold
       the south output of (2,1), heads from the north pass (2,1) for (0,0),
       and eastbound traffic asks for ES at (2,1). Every head is delivered
       and no legal set is empty.
   * - ``bead_fb5_turns``, ``bead_fb6_turns``, ``bead_fb2_turns``,
       ``bead_finding1_turns``
     - 5x5, 8x8
     - Traffic that needs a restricted turn beside pinned and bounded beads:
       FB-5, FB-6 and FB-2 regions and the first review's FB-5 on 8x8
   * - ``bead_transpose_static``, ``bead_hotspot_static``,
       ``bead_held_static``, ``bead_finding2_static``, ``bead_fb5_static``
     - as above
     - The same without migration
   * - ``all_disabled``
     - 2x2
     - Fuse at (0,0) and retire request at (1,1), which disable every tile:
       boot ends, the retired tile is acknowledged, every packet is refused
       with ``ERR_SRC_DISABLED`` and no flit enters a link
   * - ``shadow_flows``, ``shadow_flows_static``
     - 6x10 at 64 bits
     - An FB-4 with an FB-8 below and an FB-5 above, which formation joins
       with one side (``shadow-join``): one flow for each stretch of the ring
       of waits that the mesh had before the join, among the tiles that stay
       enabled, started together and repeated 120 times at 16, 8 and 4
       flits, under the stall limit and the cycle watchdog.
       ``region_shadow_join`` runs every pair of the same mesh.
   * - ``shadow16_flows``, ``shadow16_pairs``
     - 16x16 at 64 bits
     - The same shape from the seeded 16x16 run (pattern 19 of
       ``pattern-16x16-25``): its flows 40 times, and from every source to one
       destination in 16 at two flits, one column and one row apart

A test that is known to fail is marked in ``dv/tests.txt`` with its reason.
The runner reports it and does not count it as a failure, and the README lists
it as a known issue.

Retirement
~~~~~~~~~~

Each retirement test names a scenario of the window tables, whose stages give
the disabled set after boot and after each epoch, so the tiles that an epoch
disables are known before it starts. While an epoch is under way, the
scoreboard leaves open the outcome of every packet from or to such a tile
whose first beat is taken between the request and the acknowledge, and of the
last packet that each source started before the request, because that head
may still be held unchecked in its ingress. An open packet must end either
delivered exactly once or refused with ``ERR_SRC_DISABLED`` or
``ERR_DST_DISABLED``, in packet order with the tile's other error responses.
Every other packet, those addressed to the retiring tile included, must be
delivered as usual, and once the acknowledges are high the new disabled set
is in force.

The tile model checks the retirement handshake with concurrent assertions: a
request is held until its acknowledge, an acknowledge rises only for a
request, and it stays high until reset. Every bit of the ``TURN`` and
``BEAD`` registers is compared with the model. A pin stops the bead both ways
on the side node, also where that node ends its column segment, and an LBDR
bit received from a direction without a connected neighbor (mesh edge or
disabled tile) reads 0. Bead positions, permissions and the LBDR bits from
connected neighbors are compared only while no flit has moved since the
beads were placed, because bead migration moves them under traffic.

Fault patterns
~~~~~~~~~~~~~~

A fault pattern is a named set of tiles held faulty at boot, each through
``harvest_i``, ``retire_req_i`` or both, and formed by the model as the
routing description specifies. The ``region_pairs`` tests send every source
to every destination at lengths 1, 4 and 16: pairs of enabled tiles are
delivered and every packet from or to a disabled tile is refused with its
code. The ``region_random`` tests send 1,500 packets of 1 to 16 flits with
gaps and backpressure, mostly between enabled tiles, 8 % between any two
tiles and 3 % refused or mismatched for other reasons. The ``flows`` tests
start fixed flows in the same cycle and repeat them back to back, so a ring
of waits shows up as a stall or the watchdog.

.. list-table::
   :header-rows: 1

   * - Tests
     - Mesh
     - Patterns
     - Case
   * - ``region_fb1`` to ``region_fb9``
     - 5x5
     - ``corner-nw``, ``edge-north``, ``corner-ne``, ``edge-west``,
       ``interior``, ``edge-east``, ``corner-sw``, ``edge-south``,
       ``corner-se``
     - One region of each type
   * - ``region_fb5_4x4``, ``region_rule_two``, ``region_three``,
       ``region_fb1_fb5``
     - 4x4, 5x5
     - ``interior``, ``rule-two``, ``random-5x5-5``, ``random-5x5-8``
     - An FB-5 whose ring meets the mesh edge, formation rule 2, three
       regions, an FB-1 beside an FB-5
   * - ``region_cut_west``, ``region_cut_east``, ``region_cut_tie``,
       ``region_cut_row``
     - 5x5
     - ``cut-column-west``, ``cut-column-east``, ``cut-column-tie``,
       ``cut-row``
     - A region from edge to edge: the smaller side is sacrificed and
       refused, the east or north side on a tie
   * - ``region_one_node``, ``region_merge``
     - 5x5
     - ``segment-one-node``, ``segment-merge``
     - A one-node column segment below a region, and two faults that would
       leave one between them and merge instead
   * - ``region_below_m``, ``region_below_m_5x5``
     - 6x6, 5x5
     - ``below-m``, ``random-5x5-6``
     - An extension that ends on another region's ring, so M is above row 0
       and destinations lie below it
   * - ``review_s1_pairs``, ``review_s1_flows``
     - 5x5
     - ``review-s1``
     - Second review S1, (2,4) fused: the four 8-flit flows (0,4) to (4,4),
       (1,4) to (0,3), (1,3) to (0,4) and (0,3) to (1,4) together, 100 times
   * - ``finding1_ccw_flows``, ``finding1_cw_flows``
     - 8x8
     - ``finding1``
     - Design review finding 1, (4,3) fused: the five flows P, Q, V, R and Z
       of the counter-clockwise ring and the four flows A, C, D and F of the
       clockwise one, 120 rounds at 16, 8 and 4 flits
   * - ``harvest_random_0`` to ``harvest_random_7``
     - 12x8
     - ``harvest-0`` to ``harvest-7``
     - ``region_random`` on the harvest patterns
   * - ``bead_fb5_turns``, ``bead_fb6_turns``, ``bead_fb2_turns``,
       ``bead_finding1_turns``, ``bead_fb5_static``
     - 5x5, 8x8
     - ``interior``, ``edge-east``, ``edge-north``, ``finding1``
     - ``bead_turns`` beside pinned and bounded beads
   * - ``region_shadow_join``, ``shadow_flows``, ``shadow_flows_static``,
       ``shadow16_flows``, ``shadow16_pairs``
     - 6x10, 16x16
     - ``shadow-join``
     - An FB-4 with regions above and below, joined with one side, and the
       same shape from the seeded 16x16 run. The flows are those of the ring
       of waits that the mesh had before the join.
   * - ``region_shadow_5x5``
     - 5x5
     - ``shadow-apart``
     - An FB-4 in column 0 between an FB-8 and an FB-2, which stay apart
       because a run in column 0 never counts for the join
   * - ``all_disabled``
     - 2x2
     - ``all-disabled``
     - The fuse of (0,0) and the retire request of (1,1), which disable
       every tile. The model refuses to form it, so the testbench holds it
       with the status that the interface specification gives.

Performance measurement
~~~~~~~~~~~~~~~~~~~~~~~

The performance testbench ``tb_perf`` drives every injection port from a
Bernoulli, an always-offering or a scripted source, keeps every ejection port
ready, and checks every delivered flit for its destination, the source field,
the payload, ``tlast`` on the last beat and exactly one delivery.

The line-rate tests stream back-to-back 4-flit packets from tile (0,0) to
tile (6,0) of an 8x2 mesh and count the ejected flits in a window of 1,000
cycles that starts 100 cycles after the first delivery. The zero-load tests
send one packet at a time at every distance from 0 to 18 hops and between
opposite corners. Each head must be offered for ejection exactly at the
latency that the interface specification gives, and every following beat one
cycle after the one before.

A load sweep offers 4-flit packets. In every cycle each sending tile starts a
packet with probability ``load / 4``, so ``load`` is the offered load in flits
per sending tile and cycle, and the packets wait in an unbounded source queue
until the ingress takes them. The sweep starts at a load of 0.050 and raises
it by 0.025 per point. A point warms up for 500 cycles and measures 2,000,
without draining between points. The sweep stops at the first point whose
accepted throughput is more than 5 % below its offered load, taken over all
senders together, so a few senders that fall behind early can stay hidden.
The figure is the peak accepted throughput over all points, the last one
included. A last point with every sender offering in every cycle is logged as
``always offering`` and is not used for the target. Then the sources stop,
the network drains and every packet must have been delivered. Uniform
traffic goes to random destinations other than the source. Transpose traffic
(tile (x,y) to tile (y,x)) needs a square mesh, so those tests run on 8x8,
where the 56 tiles off the diagonal send. A harvest test holds its pattern's
fuses and retire requests through reset, waits for the ingress of every
enabled tile, and offers traffic only among enabled tiles, so no error
response is expected, and its figure is per enabled tile.

A packet that is not delivered within its bound ends the test with an error.
The bound is 200 cycles past its zero-load latency, 2,000 cycles after the
line source stops, and 20,000 cycles after a sweep's sources stop. So do
1,000 cycles of offered traffic without an ejected flit.

One run of ``perf_saturation`` and ``perf_saturation_static`` by
``make test-sim`` gave these sweep points (accepted throughput in flits per
node and cycle, mean head latency in cycles):

.. list-table::
   :header-rows: 1

   * - Load
     - Accepted, migrating
     - Head latency, migrating
     - Bead moves
     - Accepted, fixed
     - Head latency, fixed
   * - 0.050 to 0.175
     - within 0.001 of the load
     - 26.9 to 32.6
     - 0
     - within 0.002 of the load
     - 26.6 to 33.5
   * - 0.200
     - 0.201
     - 73.7
     - 3
     - 0.201
     - 51.1
   * - 0.225
     - 0.158
     - 306.7
     - 28
     - 0.183
     - 245.8
   * - always offering
     - 0.132
     - 120.2
     - n/a
     - 0.169
     - 97.9

Under transpose traffic the tiles of column 0 send south-east to row 0. At
the initial beads the east-to-south turn is permitted only in row 0, so the
seven flows from (0,1) to (0,7) share the link from (0,1) to (0,0) at 1/7
flit per cycle each. In ``perf_transpose_static`` 6 of 56 senders hold a
backlog at the end of the sweep, the longest at (0,1), and the sweep stops
at a load of 0.200. With migration the cw beads climb toward the rows whose
heads wait to turn south, and ``perf_transpose`` stops at 0.325.

The pacing of bead moves (``BEAD_REQUEST_HOLD``, ``BEAD_REST`` and
``BEAD_FENCE_LIMIT``, by default 256, 256 and 1,024) was chosen from runs of
``perf_saturation`` and ``perf_transpose`` by ``dv/run_tests.py`` with those
tests' seeds and the three parameters set on the test lines:

.. list-table::
   :header-rows: 1

   * - Hold, rest, fence limit
     - ``perf_saturation`` peak
     - Moves at a load of 0.200
     - ``perf_transpose`` peak
   * - 0, 0, 0 (the paper's rule)
     - 0.170
     - 1,383
     - not run
   * - 128, 128, 16
     - 0.194
     - 7
     - 0.326
   * - 192, 192, 16
     - 0.199
     - 3
     - 0.304
   * - 256, 128, 16 and 256, 256, 16
     - 0.201
     - 3
     - 0.306
   * - 256, 256, 1,024 (default)
     - 0.201
     - 3
     - 0.306
   * - 512, 512, 16
     - 0.202
     - 0
     - 0.181

Before this pacing, when every stored candidate counted as demand and every
request started a move at once, ``perf_saturation`` measured 0.154. The fence
limit changes none of these figures, because the fences of the sweeps drain
within 16 cycles. In ``bead_held_turn`` worms hold SW at (2,0) for about a
thousand cycles, and whether the cw bead of column 2 moves while the demand
lasts depends on the fence limit, not monotonically, and on the seed. With the
default pacing it passed with nine seeds, with a limit of 16 it failed with
five of five and with 512 with four of five, where aborts and rests left the
bead without a move. The test is therefore built with a fence limit of 0, so
its fence waits behind the worms for as long as they hold SW and the move is
certain. Aborts are covered by ``turn_ctl_abort``, ``turn_ctl_no_rest`` and
the bead proofs.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal``, at most four at a
time, and fails on a failed, undecided or timed-out proof. Its last run, at
three jobs on a shared machine, took 16 minutes (Formal proofs, the guide of
the proofs' folder). ``make formal-long`` runs the deeper versions of the
region and delivery proofs, in about 40 minutes. ``make formal`` is part of
``make ci``, ``make formal-long`` is not. The properties are written from this
specification in wrapper modules that model the neighbors of the units with
free inputs. Every property also runs as a concurrent assertion in the mesh
tests, or is checked there by the scoreboard, where it needs a packet's
identity.

.. list-table::
   :header-rows: 1

   * - Proof
     - Units and build
     - Property
     - Depth
   * - ``credit_d2``, ``credit_d4``
     - ``bk_xbar_out`` at ``FIFO_DEPTH`` 2 and 4
     - Credit count, flit on the link, downstream occupancy and returning
       credit add up to ``FIFO_DEPTH`` on every mesh output, and the
       downstream FIFO never overflows
     - unbounded
   * - ``worm_d2``, ``worm_d4``
     - five input ports, the allocator and the crossbar at ``FIFO_DEPTH`` 2
       and 4
     - Worm contiguity on every output: after a head, every flit up to its
       tail comes from the head's input, in order, with no head in between
     - unbounded at depth 2, 11 cycles at depth 4
   * - ``grant``
     - ``bk_alloc``
     - The grant bounds of the ordering table: four grants to other inputs
       for a mesh input, 36 for the local input
     - unbounded
   * - ``region_f1``, ``region_f2``, ``region_free``, ``region_cut``
     - 16 region units on 4x4 with the root and the control tree modelled,
       harvesting one tile, up to two, any set, or a rectangle that cuts the
       mesh
     - Formation ends in time after at most two formation rounds, each cut
       disables exactly the smaller side, and the disabled set then holds
       every harvested tile, is closed under both formation rules, forms
       disjoint rectangles, leaves no FB-4 shadowed and no enabled tile
       isolated or cut off
     - 90 cycles for one tile (formation ends), 80, 100 and 136 in
       ``make formal`` (136 covers the cut), 106, 134 and 236 in
       ``make formal-long`` (236 ends formation after a cut)
   * - ``region_shadow``
     - 20 region units on 4x5 with the join passes modelled, and the one
       pattern of 4x5 with a shadowed FB-4
     - as above, through the shadow join
     - 612 cycles (formation ends)
   * - ``beads``
     - six bead controllers on one column segment, with the heads, worms and
       west neighbors modelled
     - One bead of each kind per segment, no clockwise or counter-clockwise
       right boundary, no commit while the lost turn is held, a head could
       take it or a head granted toward it has not left the feeding
       neighbor, and no move past a stop of the limits
     - unbounded
   * - ``delivery_clean``, ``delivery_f1``, ``delivery_tile4``
     - nine router data paths on 3x3 at the initial beads, with no fault,
       one harvested tile chosen freely, and the centre tile harvested, the
       region state taken from the model
     - One packet of one to four flits between any two enabled tiles is
       delivered at its destination only, exactly once, in order and
       intact, within 19 cycles (25 around the centre tile, a six-hop
       detour)
     - 25 cycles, 14 for a free tile (the bound is not reached), 31 for the
       centre tile, 25 for each other tile in ``make formal-long``

Simulating the region wrapper on every pattern of 4x4
(``dv/formal/sweep_region.py``) gives the formation times that set these
depths, and it finds every enabled set equal to the model's. The model finds
no pattern on 4x4 that needs a shadow join, so that proof runs on 4x5.

The one-router proofs run on the units rather than on ``bk_router``, because
the router's data path waits behind region formation and the control tree.
The units take connectivity, fences and credits as free inputs, which covers
every value the router can give them.

Coverage
--------

``make coverage`` runs the tests of ``dv/coverage/tests.txt`` in Verilator
with line, branch and cover property coverage, merges the results and checks
them. The list has the format of ``dv/tests.txt``, and the tests take the same
plusargs and model tables. The tests that share a top, file lists and
parameters share one compiled model and differ only in their plusargs. The
list covers the three builds of the mesh at the sizes of the tests: the
default build at 4x4 and 64 bits, the static-bead build
(``BEAD_MIGRATION=0``) and the build without run-time retirement
(``RUNTIME_RETIRE=0``), together with the unit testbenches of ``bk_alloc``,
``bk_route`` (4x4, the nine region types on 5x5 and the extension patterns
on 5x5 and 8x8) and ``bk_region`` (4x4 and 5x5). The AXI top ``bk_axi_noc``
is covered by its own testbench at 4x4 with ``DATA_W`` 64, ``FLIT_W`` 72 and
the default interface parameters, on one model that runs 26 of the tests of
``dv/axi/tests.txt``.

Line and branch figures count the files of ``rtl/`` only, in three unit
groups. The mesh group holds the files of ``rtl/bk_noc.f``, the network
interface group holds ``bk_ni*.sv``, ``bk_ram.sv`` and ``bk_retire_seq.sv``,
and the AXI top group holds ``bk_axi_noc.sv`` and ``bk_axi_pkg.sv``. The
behavioural models of the ASAP7 register-file macros are not counted. A test
fails the run when it fails its own checks, and so do a missing file, an
unparsed coverage record, an RTL file in no group, a figure below 90 % for
lines or branches in any group or over all of them, and a missed cover point
that is not listed as a known miss.

.. list-table::
   :header-rows: 1

   * - File in ``dv/coverage``
     - Contents
   * - ``tests.txt``
     - The coverage tests
   * - ``cover_bind.sv``
     - Cover properties bound into ``bk_router``, ``bk_in_port`` and
       ``bk_route``
   * - ``cover_bind_ni.sv``
     - Cover properties bound into the network interface's units and
       ``bk_retire_seq``, compiled only into models of the AXI top
   * - ``exclusions.txt``
     - Lines left out of the figures, each matched by file and line text,
       with its reason. An entry that matches no line fails the run.
   * - ``known_misses.txt``
     - Cover points that may be missed, each with its reason
   * - ``tool_waivers.txt``, ``past_in_generate.sv``
     - Assertion failures that the run does not count, and the probe that
       shows why

The run prints the line and branch figures of each file, of each build and
of each unit group, the merged figures over all builds, the first uncovered
lines and branches, and every cover point of the RTL and of the bind files
with its hit count. The annotated sources of the merged result are written to
``build/coverage/merged/annotated``. A cover point is counted once over all
its instances and builds.

The model of the AXI top has by far the most C++ to compile. The run starts
that model first and gives its compiler half of the job slots, so that it
does not finish last.

The plan asks for these cover points: every region type and ring position,
every detour rule of the table, bead moves up and down and each abort, each
epoch phase, each error code, a full FIFO on every port, lock contention, a
frozen head, counter clear and freeze, and APB errors. The bead controller,
the region unit and the epoch units carry the bead, epoch, error, APB,
counter and region points as ``cover property`` statements of their own. The
bind file carries the others, listed below. A detour point is counted per
region type and per ring position rather than per row of the table, and the
branch figures of ``bk_route`` show the rows.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
     - Event
   * - ``c_detour_fb1`` to ``c_detour_fb9``
     - ``bk_route``
     - A head written with a forced or only detour at a node with a region
       record of that type
   * - ``c_detour_north`` to ``c_detour_south_west``, ``c_detour_extension``
     - ``bk_route``
     - The same at each ring position, and on an extension off the ring
   * - ``c_lock_contention``
     - ``bk_router``
     - A request for an output that another input holds
   * - ``c_full_north`` to ``c_full_local``
     - ``bk_in_port``
     - A full FIFO on each input port
   * - ``c_head_frozen``
     - ``bk_route``
     - A head in route allocation with its choice frozen

A detour entry on an extension node applies only to a destination beyond the
extension's reference node (below M, or above m). When an extension runs to
the mesh edge, no such destination exists, and this is the case on every
pattern of the other route tests. ``route_extension_fb8`` (seeded pattern
``random-5x5-5``, an FB-8 whose north extension ends at row 3 on the ring of
an FB-2) and ``route_extension_fb5`` (``random-8x8-0``, an FB-5 whose north
extension ends at row 6 and an FB-2 whose south extension ends at row 3) were
picked with the reference model for extensions that end on another region's
ring.

The network interface's points stand in ``cover_bind_ni.sv``. The retirement
sequencer carries ``c_request_mesh``, ``c_drain_wait``, ``c_response_mesh``
and ``c_acknowledge`` itself, and the top carries its APB window points.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where
     - Event
   * - ``c_order_overlap``
     - ``bk_ni_req_chan``
     - A request waits for an older one of its channel with the same ID and
       destination whose byte range overlaps its own, both modifiable
   * - ``c_order_non_modifiable``
     - ``bk_ni_req_chan``
     - The same, with one of the two non-modifiable
   * - ``c_chunk_wait_read``, ``c_chunk_wait_write``
     - ``bk_ni_req_rd``, ``bk_ni_req_wr``
     - A chunk of a non-modifiable INCR burst longer than 16 beats waits for
       the previous chunk to complete
   * - ``c_tgt_fixed``, ``c_tgt_incr``, ``c_tgt_wrap``
     - ``bk_ni_tgt``
     - An AR or AW of that burst type taken by the slave
   * - ``c_exokay_read``, ``c_exokay_write``
     - ``bk_ni_rob``
     - An R beat or B with ``EXOKAY`` taken by the master
   * - ``c_exclusive_write_failed``
     - ``bk_ni_rob``
     - A B with ``OKAY`` for an exclusive write
   * - ``c_init_timeout``, ``c_tgt_timeout``
     - ``bk_ni_rob``, ``bk_ni_tgt``
     - An initiator and a target timeout
   * - ``c_isolate_awready``, ``c_isolate_wready``, ``c_isolate_arready``,
       ``c_isolate_full``
     - ``bk_ni_tgt``
     - Isolation with each cause
   * - ``c_both_generations_owe``
     - ``bk_ni_rob_timeout``
     - One slot owes completions in both generations
   * - ``c_release_forgets``
     - ``bk_ni_rob_timeout``
     - A release that takes effect and drops owed completions
   * - ``c_dead_clear``
     - ``bk_ni_regs``
     - A ``DEAD_CLEAR`` write that clears a listed destination
   * - ``c_late_completion``, ``c_tgt_late_answer``
     - ``bk_ni_rob``, ``bk_ni_tgt``
     - A late completion at the initiator, and a late slave answer at the
       target, dropped
   * - ``c_retire_drained``, ``c_retire_ack``
     - ``bk_retire_seq``
     - The step from the drain wait to the response mesh, and a rising
       ``retire_ack_o``

The cover properties that the units carry themselves are reported the same
way.

The simulator of the coverage run (Verilator 5.052) reads the signals of the
first pass of a generate loop when ``$past`` is used in a later pass. The RTL
therefore compares with registered copies of the previous cycle instead of
``$past`` inside generate loops, and no assertion failure is waived
(``tool_waivers.txt`` is empty). The run first builds ``past_in_generate.sv``,
which shows the fault on its own, and reports it, so that a new waiver can be
checked against it.

The testbench of ``bk_turn_ctl`` is not in the list. Verilator inlines its
tasks into one coroutine of 1.3 million lines of C++, which did not compile in
ten minutes. The bead controller is covered through the top-level tests. The
unit testbenches of the network interface (``ni_req``, ``ni_rob``, ``ni_tgt``,
``ni_regs``) are not in the list either, and the interface is covered through
the AXI top.

The AXI testbench compiles and runs in Verilator as it is, with no change.
Its model, with the bind files, takes about 6 minutes of Verilator and then
compiles about 300 C++ files.

Figures
~~~~~~~

The line, branch and cover point figures of the last ``make coverage`` run,
with its run time, are given in the README (Verification closure).

One line is excluded, the default of the retirement sequencer's state case.
In the network interface group, the lines that no test reached are the
isolation causes ``AWREADY`` and ``ARREADY`` in ``bk_ni_tgt_time``, the
overflow of the dead list in ``bk_ni_regs``, the backlog of counted events in
``bk_ni``, and the body of ``form_flit`` in ``bk_ni_tgt_pack``, a function
that Verilator folds into its callers and never counts. The AXI top's
tests also reach the mesh, which they run at ``FLIT_W`` 72 inside the two
meshes of the top.

The route tests of the extension patterns reach ``c_detour_extension``. The
cover points that may be missed stand in ``known_misses.txt``
with their reasons:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Status
   * - ``c_detour_fb9``
     - Unreachable. Every destination of the only entry that could apply at
       an FB-9 lies inside the region.
   * - ``c_abort`` of ``bk_turn_ctl``
     - Reached only by the column testbench in ``make test`` and the bead
       proof
   * - ``c_isolate_awready``, ``c_isolate_arready``
     - No AXI test holds the ready low. The target unit testbench has a
       test for each, which the coverage list does not run.
   * - ``c_release_forgets``
     - Missed, cause not looked into
   * - ``c_boot_set``, ``c_queued`` of ``bk_retire_seq``
     - No AXI test retires a tile through reset or two tiles at once
   * - ``c_event_backlog`` of ``bk_ni``
     - No test counts an initiator and a target event of one tile in the same
       cycle

Every other point of the network interface was hit: both ordering hazards,
the chunk wait of a non-modifiable INCR burst on both channels, FIXED, INCR
and WRAP bursts at the target, ``EXOKAY`` reads and writes and a failed
exclusive write, both timeouts, isolation by ``WREADY`` and by a full table,
both generations owing at one slot, a cleared dead-list entry, late
completions at the initiator and late answers at the target, and every step
of the retirement sequencer.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds one-line faults (deliberate test bugs) drawn
with ``shuf`` across the units from a fixed operator list. The mesh and the
network interface each have a share of 30 counted rows, half of them in
control logic. ``dv/mutants/run.py`` applies each to a copy of the RTL and
runs the test named in its row. A build error or a wall-clock time-out is
reported as such, never as a kill. A unit's rows join
``make test`` once the unit's own tests pass. A row marked equivalent runs no
test. ``dv/mutants/equiv.py`` instead proves the faulty module equal to the
original on every output and register, given the invariant of the row's
argument, unbounded on a 3x3 build (M25, the reset value of the root's map
step counter).

The draw reads the logic lines of each unit and leaves out declarations,
comments, instances, assertions, code for simulation only, and conditions on
the reset, parameters or generate indices alone. It also leaves out the lines
that feed only checks, as synthesis judges them: a line is left out when none
of the names that it writes survives in the netlist that Yosys keeps once the
assertions are stripped and the logic without a path to an output is removed.
A fault there changes no gate of the chip. A row whose line is found to feed
only checks stays in the table and still runs, but no longer counts toward
its share, and the draw adds a row in its place. The draw orders the lines with
``shuf`` from a random source derived from the unit's name, so the draw
repeats on the same RTL. For each line in that order it lists every change
that the operators allow, orders those with ``shuf`` as well, and takes the
first one whose class the unit still needs. A fault that does not elaborate
is skipped. Later draws only add rows, for a unit short of its share, and a
row leaves the table only when its fault does not build or its line is gone.

A fault is killed when its test fails on the changed copy, by a check, an
assertion or its cycle watchdog. Every test is first run on the unchanged
RTL, whose failure leaves the row without a verdict. A test with a
known-issue mark keeps it, so it may end ``KNOWN`` on the unchanged RTL, and
it kills a fault only by failing beyond its mark. A test's wall-clock limit
is five times its run on the unchanged RTL, at least two minutes. At most
two rows may be waived as equivalent, each with its reason in the table. A survivor needs a
new test or a proof that it is equivalent, and until then it is marked in the
table and listed as a known issue.

The table holds these rows:

.. list-table::
   :header-rows: 1

   * - Block
     - Rows
     - Counted
     - Counted in control logic
     - Not counted
   * - Mesh
     - 32
     - 30
     - 15
     - M35 (feeds only checks), M71 (written by hand)
   * - Network interface
     - 33
     - 30
     - 15
     - M47, M59 and M63 (feed only checks)

Harvest patterns
----------------

Throughput with harvested tiles is measured on eight fixed patterns of ten
faulty tiles on the default 12x8 mesh, named ``harvest-0`` to ``harvest-7``.
Each pattern is drawn uniformly by the model from a seed derived from its
name. The model reports each pattern's enabled tile count and ideal
throughput bound beside the measured figure. The bisection bound holds for
any routing. The channel-load bound is the rate at which the busiest link
saturates when each packet splits evenly over its legal outputs at the
initial beads. The bisection bounds of ``harvest-0`` to ``harvest-7``, as
``make test-sim`` prints them (``perf_harvest_0`` to ``perf_harvest_7``), are
0.118, 0.223, 0.190, 0.291, 0.227, 0.150, 0.189 and 0.212 flits per enabled
tile and cycle.

Gate level and equivalence
--------------------------

``make pnr`` checks the netlists as well as the layouts. Every routed
netlist is proven equal to its RTL by the equivalence checker, and only a
proof passes: a difference, an undecided answer or a time-out fails the
step. The proof lets the registers of the netlist be merged or moved. It
treats as don't-cares the value of the ingress's ``unique case`` where no arm
matches and one constant that the reference leaves unknown in the router.

The router's proof also checks that no clock or clear of the netlist can
glitch where the RTL's cannot. The mesh is proven with that rule off,
because under it the checker gave no answer in two runs of 25 and 29
minutes, the second with plain controls required: it found no partner of its
own for the second register of ``bk_rst_sync``, which drives every clear. The mesh's proof therefore covers function only, and glitches on
its clear tree are not checked.

The 3x3 mesh netlist at 64 bits, as synthesized for the layout, runs in the
simulator with the PDK's cell models and no timing, so every register starts
unknown. Synthesis keeps the router, turn controller, allocator and epoch
unit with their ports, and a wrapper generated at build time by
``dv/gate/gen_shim.py`` gives ``tb_noc`` the internal nets that its monitors
read. The wrapper takes them from those ports alone, so the bead monitor and
the link monitor check the netlist as they check the RTL.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Checks
   * - ``make gate-test``
     - ``all_pairs`` with ``tb_noc``
     - Every check of ``tb_noc`` on the netlist
   * - ``make gate-xreset``
     - ``tb_gate_reset``
     - No unknown value on ``inj_tready_o``, ``ej_tvalid_o``,
       ``err_valid_o``, ``retire_ack_o`` or ``pready_o`` in any cycle after
       reset ends, none on ``ej_tdata_o``, ``ej_tlast_o`` or ``err_data_o``
       while their valid is set, and none on ``prdata_o`` or ``pslverr_o``
       when a read completes

``tb_gate_reset`` holds every input at a known idle value, releases the reset
after 16 cycles and checks for 400 cycles and 41 APB reads: four words of the
global window, four of each router window and one of the unmapped window.

Not yet covered
---------------

Line and branch coverage run in Verilator only, on the tests of
``dv/coverage/tests.txt`` (see Coverage). The region proofs with free or
partly free fault inputs are bounded short of the end of formation, so on
4x4 only the simulation of every pattern follows each one to its end, and the
delivery proof covers one packet of up to four flits on a 3x3 mesh with at
most one harvested tile, reaching its bound for a free tile only in
``make formal-long`` one tile at a time. The known ring
of the shadow join was not reproduced in simulation with the join undone, so
the shadow tests show delivery with the join, not the hang without it.

Network interface
-----------------

The interface of ``bk_axi_noc`` is verified against the Network interface
specification (``ni.rst``) in three layers: protocol models that checked its
ordering, completion, timeout and retirement rules before the RTL was written,
unit testbenches for each unit of ``bk_ni`` with a reference model of the
unit's neighbors, and a top-level testbench that drives every AXI4 port of
the block. Expected values come from the specification, never from the RTL.
The unit split and the internal interfaces are described in
``ni_microarchitecture.rst``.

Protocol models
~~~~~~~~~~~~~~~

``make model`` runs the Murphi models of ``dv/protocol`` through
``dv/protocol/run.py``, one configuration at a time with 300 s each, outside
``make ci``. A configuration marked as a witness passes only when it fails
with the error that the runner names. The models, their sizes and what each
leaves out are described in ``dv/protocol/README.rst``, and the cases they
found in ``dv/protocol/counterexamples.rst``.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Model
     - Checks
   * - ``ni_message_refusals``, ``ni_message_local``, ``ni_message_target``, ``ni_message_order``
     - One initiator, two targets and a mesh that reorders
     - Per-ID answer order, exactly one answer per request, completions of
       the slot's own transaction only, late completions owed, slave answers
       paired with their requests, and no stuck state, with initiator
       timeouts, with target timeouts and isolation, and with neither
   * - ``ni_message_n5``
     - The same, witness
     - Must fail its invariant: a late answer dropped after two timeouts of
       one slot, and the slot then reused (W1)
   * - ``ni_pick``
     - Cycle model of the slot table and the answer pick
     - No slot picked twice, no R beat before its data flit, per-ID order,
       owed counts, every slot freed on a drain
   * - ``ni_pick_head``, ``ni_pick_tag``
     - The same, witnesses
     - Must fail with an R beat read before its data flit (PICK-1) and a late
       completion taken as the slot's own (PICK-2)
   * - ``ni_pick_rtl``
     - The cycle model with the pick and R delivery of ``bk_ni_rob``
     - The properties of ``ni_pick`` with a pick made during delivery
   * - ``ni_pick_rtl_nomask``
     - The same without ``pick_mask``, witness
     - Must fail with a slot picked twice
   * - ``ni_retire``
     - Retirement sequencer over both meshes
     - No response refused, one retirement at a time, equal disabled sets,
       every retirement acknowledged

Unit testbenches
~~~~~~~~~~~~~~~~

The unit tests are the ``ni_*``, ``ram_sizes`` and ``axi_smoke`` lines of
``dv/tests.txt``. The request, response and target units run at the default
width and again at ``DATA_W`` 64 and ``FLIT_W`` 72. Each testbench prints its scenarios as they
run and ``PASS`` with its name only when no check failed. The latency and
bandwidth figures that the testbenches print are checked against the bounds
of the specification's section Performance. At ``FLIT_W`` 64, where a request
has three header flits, the write bandwidth of ``tb_ni_req`` is held to 99 %
of the packet format's ceiling of 16/19 instead.

.. list-table::
   :header-rows: 1

   * - Tests
     - Drives
     - Checks
   * - ``ni_req``, ``ni_req_small``
     - ``bk_ni_req`` from an AXI4 master model, with a model of the slot
       table, completions, timeouts, read-data blocks and the dead list in
       place of ``bk_ni_rob``, and random ``tready`` on both packet streams
     - Chunk split and chunk addresses of every INCR length, FIXED, WRAP and
       exclusive bursts whole, local answers in ID order, the ordering rule
       (waits and go-aheads), chunk pacing of non-modifiable bursts, a W held
       behind the master's read, stopped transactions (also a read timed
       out in the engine's queue whose slot is freed and taken again before
       the engine reaches it), random traffic, reset
       in traffic, every packet against the reference, zero-load latency from
       AR and from the last W beat, and W bandwidth
   * - ``ni_rob``, ``ni_rob_small``
     - ``bk_ni_rob`` with the request side, the request mesh's ingress and
       echoes, the response mesh's ejection and the master modelled: out of
       order answers, refusals, local answers, pauses, stalls and releases
     - Every R beat and B against the reference, the slot table after every
       edge, timeout times against the bounds of the specification, late
       completions at two generations, a release while a refusal can still
       come (CE1), a timed-out read without blocks (CE3), reset in traffic,
       zero-load latency and R throughput. The test requires timeouts, late
       completions and at least three releases to have happened.
   * - ``ni_regs``
     - ``bk_ni_regs`` through APB4, with event, idle, dead-list and
       isolation inputs pulsed
     - Reset values, an access in the first cycle after reset, ``STATE``,
       settings, read-only registers, ``PSLVERR`` on unlisted offsets,
       prescaler periods, the dead list with duplicates, overflow and clear,
       the release pulse, isolation with its first cause, counters with
       clear and wrap, the interrupt, back-to-back accesses and reset
   * - ``ni_tgt``, ``ni_tgt_small``
     - ``bk_ni_tgt`` from request packets of several tiles, with a slave
       model that answers each extended ID in order and interleaves R, and
       random ``tready`` on the response stream
     - Every AR, AW, W beat and response packet against the reference,
       random and extreme R interleaving, a slave that never answers, a full
       table, ``WREADY`` stuck mid-burst (released later or not),
       ``WREADY`` held at each beat of an 8-beat write until isolation with
       the strobes of every later beat and the answers of that write and of
       the write behind it checked, ``ARREADY`` and ``AWREADY`` held low,
       timers held in a pause, reset in traffic, zero-load latency and read
       and write bandwidth
   * - ``ram_sizes``
     - ``bk_ram`` at 13 sizes, flop and macro builds, with random reads and
       writes
     - Every read word against a reference, old data on a read of the word
       written at the same edge
   * - ``axi_smoke``
     - ``bk_axi_noc`` on 2x2 at ``DATA_W`` 64
     - The mesh and interface windows during boot with their wait states,
       ``pslverr`` outside the mesh and in window 3, a write and a read back
       between two tiles, the slave's memory, retirement of the target tile
       through both meshes and ``DECERR`` to it afterwards

Top-level testbench
~~~~~~~~~~~~~~~~~~~

``tb_axi_noc`` is described in ``dv/axi/README.rst``. Every tile has an AXI4
master model on its slave port and an AXI4 slave model with a sparse memory
and an exclusive monitor on its master port. The master issues the queued
requests with random ``BREADY``, ``RREADY`` and W gaps, and can hold W behind
its own read or pause it. The slave answers every extended ID in order after
a random delay, interleaves R across IDs, drives random ``AxREADY`` and
``WREADY``, and can be made never to answer, to drop ``WREADY`` mid-burst or
to interleave R at the extremes. An APB4 model reaches the mesh and interface
windows.

A protocol checker on every AXI4 port checks stable payloads until
handshake, ``WLAST`` and ``RLAST`` placement, and no answer for an ID with
nothing outstanding. The scoreboard of ``tb_axi_pkg`` expects exactly one
answer per accepted request in per-ID and per-channel order, unbroken read
bursts, every AR and AW at the slave matching one chunk of an accepted
request with the attributes of the section Chunks, the master's W data and
strobes at the slave, the ordering rule and the chunk pacing at the slave,
read data against a reference memory, and the response codes of each case,
widened while a retirement or a timeout is under way. The top also checks
reset and boot behavior, ``retire_ack_o``, the disabled state of every tile
in both meshes (``tile_status_o`` and the ``ENABLED`` bit of its router
window) after boot and after every retirement against the reference model's
disabled sets, and at the end of every test the counters and ``STATE`` of
every interface.

A test fails when requests wait and no answer reaches any master for 20,000
cycles (``+STALL``), after 3,000,000 cycles (``+WATCHDOG``), and when a
retirement is not acknowledged within 15,000 cycles of its request. Every
RTL assertion is on.

Tests
~~~~~

``dv/axi/tests.txt`` lists the tests, and ``make test`` runs them after the
mesh tests. Every test runs on 2x2, 3x3 or 4x4 at ``DATA_W`` 64 and ``FLIT_W``
72, except ``axi_smoke_default``, ``axi_fault_cut`` (6x4) and
``axi_ce4_release_ingress``, which needs one-flit read requests and runs at
``FLIT_W`` 144. The findings are those of the review of the
AXI4 network interface in ``design_review.rst``, and the model cases those of
``dv/protocol/counterexamples.rst``.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
     - Finding
     - Model case
   * - ``axi_random_3x3``, ``axi_random_4x4``
     - All-to-all random traffic: every burst type, lengths 1 to 256, narrow
       and unaligned beats, random strobes, exclusive pairs and undecoded
       addresses under random backpressure
     -
     -
   * - ``axi_ni_registers``
     - ``BUILD``, reset values, read-write fields, counters and their
       clearing, one wait state, ``pslverr`` for unknown offsets, tiles
       outside the mesh and window 3
     -
     -
   * - ``axi_exclusive``
     - Exclusive pairs that pass, a write by another master in between, a
       write without a reservation, two IDs of one master, one ID from two
       masters, and exclusive pairs in random traffic
     -
     -
   * - ``axi_same_id_3x3``, ``axi_same_id_4x4``
     - Same-ID requests that overlap, two IDs over one page per master and
       two targets, then a read-back of every page
     -
     -
   * - ``axi_refusals_3x3``, ``axi_refusals_4x4``
     - A tile harvested at boot: requests to it and from its master answered
       ``DECERR``, one ``REFUSALS`` count per chunk
     -
     -
   * - ``axi_init_timeout``
     - A slave that never answers: ``SLVERR`` within the timeout bounds, the
       dead list, local ``SLVERR``, ``DEAD_CLEAR``, the interrupt, retirement
       of the tile, ``RELEASE`` and every slot usable again
     -
     -
   * - ``axi_tgt_timeout``
     - Target timeout, a read stalled after three beats, late answers dropped
       and counted, and new requests of the same IDs answered with their own
       data
     -
     -
   * - ``axi_isolation_wready``
     - ``WREADY`` held low mid-burst: isolation with its cause, ``SLVERR``
       without reaching the slave, the burst finished with empty strobes,
       and the end of isolation by a register write
     - N3
     -
   * - ``axi_isolation_full``
     - A full table whose oldest slot timed out isolates the target
     - N3
     -
   * - ``axi_harvest_3x3``, ``axi_harvest_4x4``
     - Random traffic with tile 4, and tiles 5 and 10, harvested
     -
     -
   * - ``axi_retire_load``
     - Random traffic across a retirement that also disables a neighbor
       (tile 5 harvested, tile 13 retired, tile 9 disabled with it)
     -
     -
   * - ``axi_fault_cut``
     - 6x4: a harvest whose column cuts the mesh at boot, then a retirement
       under all-to-all traffic that completes a second cutting column, so
       the partition rule sacrifices a column each time
     -
     -
   * - ``axi_reset_mid_traffic``
     - Reset in traffic, with an AR, an AW and an APB access in the first
       cycle after it
     -
     -
   * - ``axi_n1_local_order``
     - One ID toward a live tile, a dead-listed tile and an undecoded
       address: answers in order
     - N1
     -
   * - ``axi_n2_w_after_read``
     - W held until the master's own read returns
     - N2
     -
   * - ``axi_n2_w_pause_retire``
     - W paused mid-burst while a retirement runs
     - N2
     -
   * - ``axi_n3_never_read``
     - A slave that never answers reads, then the tile's retirement
     - N3
     -
   * - ``axi_n3_wready_drop``
     - A slave that drops ``WREADY`` mid-burst, then the tile's retirement
     - N3
     -
   * - ``axi_n3_short_timeout``
     - Retirement under load with timeouts shorter than the epoch, and no
       timeout counted
     - N3
     -
   * - ``axi_n4_extremes``
     - R interleaved at the extremes, under the stall watchdog
     - N4
     -
   * - ``axi_n5_late_completions``
     - ``NI_SLOTS`` 4: two timeouts of one slot, the other slots filled, a
       new read that must not take the slot before the second late answer,
       both late answers dropped and counted
     - N5
     - W1
   * - ``axi_n5_long_narrow``
     - 256-beat INCR bursts of 4, 2 and 1-byte beats from unaligned
       addresses, 16 chunks each
     - N5
     -
   * - ``axi_smoke_default``
     - 12x8, ``DATA_W`` 256, ``FLIT_W`` 288: boot and a few hundred random
       requests
     -
     -
   * - ``axi_perf_latency``
     - ``ni_latency_*`` figures (below)
     -
     -
   * - ``axi_perf_bandwidth_read``, ``axi_perf_bandwidth_write``
     - ``bandwidth_read`` and ``bandwidth_write`` figures
     -
     -
   * - ``axi_perf_retire_load``
     - ``retire_40pct_cycles`` figure
     -
     -
   * - ``axi_perf_all_to_all``
     - ``all_to_all_throughput`` figure
     -
     -
   * - ``axi_ce1_release_echo``
     - ``RELEASE`` of a retired destination while the refusal of a timed-out
       read is on its way: the release waits, the refusal is a late drop
     -
     - CE1
   * - ``axi_ce2_two_generations``
     - A read slot that timed out twice meets the late answer of its first
       request, which is dropped
     - N5
     - CE2
   * - ``axi_ce3_timed_out_read``
     - ``NI_SLOTS`` 4, ``ROB_BLOCKS`` 2: a read that times out while every
       read-data block is held starts on R at once
     -
     - CE3
   * - ``axi_w1_reuse``
     - A slot that owes a completion at each generation is not taken by a
       local answer
     - N5
     - W1
   * - ``axi_pick1_read_tail``
     - Read data mixed with refusal echoes at the completion intake, so that
       R waits for beat 16 and a refusal meets a one-beat read
     -
     - PICK-1
   * - ``axi_pick2_late_tag``
     - The write form of ``axi_ce2_two_generations``
     - N5
     - PICK-2
   * - ``axi_retire1_busy_master``
     - The retiring tile's master keeps every slot busy during its
       retirement, which is acknowledged
     -
     - RETIRE-1
   * - ``axi_ce4_release_ingress``
     - ``RELEASE`` of a harvested destination while the source's ingress
       holds a head to it without a local credit: the release waits until
       the head is refused, and a newer read of the slot keeps its own answer
     -
     - CE4
   * - ``axi_release_refused``
     - A fifth ``RELEASE`` while four wait ends with ``pslverr``, changes no
       register but ``RELEASE_REFUSALS``, and the four still complete
     -
     -
   * - ``axi_tgt_timer_queue``, ``axi_tgt_timer_epoch``
     - A slave of fixed latency behind a full target table, without and with
       an epoch that pauses the response mesh: no target timeout, no
       isolation
     -
     -
   * - ``axi_timeout_queued_read``
     - A read that times out while it waits behind a 256-beat read for the
       read engine, at ``INIT_TIMEOUT`` 1 to 4, alone and with a write and a
       read that take its freed slot: ``SLVERR`` at once, no request for it
       at any slave, and only the new requests at their target
     -
     -
   * - ``axi_isolation_wready_last``
     - ``WREADY`` held at each beat of an 8-beat write, and in the first and
       last chunk of a 40-beat write, until isolation with cause
       ``WREADY``: the held beat keeps its data, every later beat of the
       burst reaches the slave without strobes, and the write is answered
       ``SLVERR`` when a beat was cleared
     -
     -
   * - ``axi_reset_first_access``
     - An access started in the first cycle after reset to an interface
       window, a router window of each mesh and each global window, reads
       and writes, each after its own reset: it completes with the right
       value and no assertion fires
     -
     -

Figures
~~~~~~~

The performance tests print ``FIGURE NAME VALUE`` and fail when a value
misses its target from the specification's section Performance.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measurement
     - Target
   * - ``ni_latency_request_inject``, ``ni_latency_target_issue``,
       ``ni_latency_response_inject``, ``ni_latency_answer``
     - Worst of 12 transactions, one at a time, of each crossing, from the
       starting handshake to the first cycle of the following valid
     - at most 4 cycles
   * - ``bandwidth_read``, ``bandwidth_write``
     - 256 bursts of 16 beats on IDs 0 to 3 from tile 0 to tile 5, beats
       over the cycles from the first acceptance to the last answer
     - at least 0.85 beats per cycle
   * - ``retire_40pct_cycles``
     - Retirement of tile 6 while every master offers 0.4 data beats per
       cycle in 4-beat bursts, from request to acknowledge
     - at most 8,000 cycles
   * - ``all_to_all_throughput``
     - Data beats answered per tile and cycle of saturating random traffic
     - reported only

One run each of ``axi_perf_latency``, ``axi_perf_bandwidth_read``,
``axi_perf_bandwidth_write`` and ``axi_perf_retire_load`` by
``dv/run_tests.py``, with the seeds derived from the test names, gave these
figures. ``axi_perf_all_to_all`` was not run for them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
   * - ``ni_latency_request_inject``
     - 4
   * - ``ni_latency_target_issue``
     - 3, with the second header flit of ``FLIT_W`` 72
   * - ``ni_latency_response_inject``
     - 3
   * - ``ni_latency_answer``
     - 4
   * - ``bandwidth_read``
     - 0.926
   * - ``bandwidth_write``
     - 0.879
   * - ``retire_40pct_cycles``
     - 843

Formal proofs
~~~~~~~~~~~~~

Four proofs of ``make formal`` cover the interface, on small builds and with
the units' neighbors modelled in wrappers. They are listed with their
environments in the guide of the proofs' folder, Formal proofs.

.. list-table::
   :header-rows: 1

   * - Proof
     - Units and build
     - Property
     - Depth
   * - ``rob_slots4``, ``rob_slots2``
     - ``bk_ni_rob`` with four slots, two read-data blocks, two IDs and bursts
       of one chunk, with the request side modelled and completions, refusal
       echoes and timeouts arriving freely, in any order and of either
       generation. ``slots2`` allocates only two of the slots.
     - Answers of one ID and channel leave in acceptance order, a read's beats
       together with ``RLAST`` on the last, and every accepted transaction gets
       exactly one answer, never one it was not owed. A B waits for the last
       W beat and for completion or timeout. The codes follow the section
       Answers of the specification, and each R beat carries its own chunk's
       data.
     - 9 cycles with four slots, 13 with two (bounded)
   * - ``tgt``
     - ``bk_ni_tgt`` with two slots and two staging blocks, an in-order
       slave, target timeout and isolation off
     - Read data is offered only after the slave's last beat, a B packet only
       after the slave's B, and ``RREADY`` stays high while a read issued to
       the slave has beats to come
     - unbounded
   * - ``retire``
     - ``bk_retire_seq`` on 2x2 tiles
     - The step order of the specification's section Boot and retirement, one
       retirement at a time, lowest tile first
     - unbounded

The reorder-buffer proof is bounded. Its cover run first reaches an answered
write at step 6, an answered read at step 7 and two answers of each of two
slots at step 12. The two-slot run at depth 13 therefore covers two full
transactions per slot, while the four-slot run at depth 9 covers the first
answers only. Each further step took three to four times as long as the one
before, so the four-slot run is kept at depth 9 to fit ``make formal``, and it
was not run deeper. Multi-chunk bursts, the release and a request mesh that is
not idle are not modelled. The properties that need no model of the neighbors
also run as concurrent assertions in the unit tests of the reorder buffer and
the target and in every AXI top test (Formal proofs, section In simulation).

Not yet verified
~~~~~~~~~~~~~~~~

The interface's proofs in ``make formal`` are listed above, with their
limits.

The message model leaves out AXI4 beats (so W ordering, ``W_BLOCKS`` and
the target's staging blocks), response codes, the ordering rule and the chunk
pacing, exclusive accesses, epoch pauses of the timers, dead-list overflow, a
second initiator and ``ERR_SRC_DISABLED``, and it never combines initiator
and target timeouts in one configuration. In its initiator configuration a
target answers in one step, and the release never fires, because its mesh
loses no completion. The slot pipeline models let only slot 0 time out, pick
the lowest eligible slot instead of round robin, and leave out local answers,
read blocks and the R start condition on them, W data, the ordering rule, the
dead list, the release and the response codes. The retirement model leaves
out timeouts, isolation, target slot limits, boot and a second request from a
tile that is already disabled. These cases rest on the directed tests and the
top-level testbench.

The top-level testbench holds its own readings where the specification is
silent, listed in ``dv/axi/README.rst`` (Assumptions): the crossing latency is
counted to the first cycle of the following valid, an initiator timeout
answer must reach the master within 24 cycles of the latest time-out the
specification allows, a late slave answer counts once per B or R burst, a
refused destination refuses every chunk, and ``ISOLATED_REQS`` counts one per
single-chunk request. Its expected disabled sets come from the reference
model's formation, partition and join rules. ``axi_fault_cut`` reaches the
partition rule at boot and at a retirement, while no test of the top reaches
the join rule, whose patterns need a larger mesh. Except
``axi_smoke_default`` and ``axi_fault_cut``, every test runs at
``DATA_W`` 64 and ``FLIT_W`` 72, so the 256-bit data path and the macro
build of the write-data buffer are reached only by that smoke test, the unit
tests at the default width and ``ram_sizes``.
