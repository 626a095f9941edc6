Design review
=============

The architecture was reviewed before design work by readers who had only the
requirements and the plan. Each finding below names the failing case, its
severity, the fix that the design now carries (or the reason for none), and
the test or run that covers it. The test names are those of
``dv/tests.txt``, and the proofs those of ``make formal``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - 8x8 mesh with one fault at (4,3), an interior FB-5. Forced ES at
       (3,3), forced EN at the south-east corner (5,2) and NW at the
       north-east corner (5,4) close a counter-clockwise ring of waits at the
       initial beads. Letting the cw bead onto (5,4) closes a clockwise ring.
     - high
     - The channel dependency graph includes forced turns, and the FB-5
       detour rules and bounds are changed until the model proves them
       acyclic (``routing.rst``).
     - Model proof over every pattern of up to three faults on 5x5 and
       ``test_finding_one_pattern`` (``dv/model/test_regions.py``),
       ``route_finding1``, and
       ``finding1_ccw_flows`` and ``finding1_cw_flows`` with the five flows
       of each ring repeated under the cycle watchdog.
   * - 2
     - Fault-free 4x4, cw bead at (2,0). A head at (2,1) latches output
       south, the bead moves up, (2,0) commits and forbids SW, then the stale
       grant sends the head to (2,0) where its legal set is empty.
     - high
     - The legal set is re-evaluated every cycle until grant and a held
       choice is dropped as soon as it becomes illegal. Bead migration uses a
       fence and an upstream acknowledge before it commits.
     - ``route_4x4`` and ``route_12x8`` replay the held choice of this case
       and drop it when the SW permission or the neighbor bit falls. The
       empty-legal-set assertion runs in every test. ``bead_finding2``
       replays the traffic of this case, and ``bead_held_turn`` holds the
       SW turn of (2,0) under ES demand, both under the bead monitor.
       ``turn_ctl_column`` and ``turn_ctl_long`` check the acknowledge on a
       six-node column, and the ``beads`` proof of ``make formal`` shows
       that no commit happens while a granted head at the feeding neighbor
       has not left.
   * - 3
     - Back-to-back 4-flit worms along a line. As first planned a head's
       credit came back a cycle late, giving 0.667 flits per cycle per link,
       and an 8-flit worm stalled after its fourth flit on every hop.
     - high
     - Grants take no credit, ST spends a credit in the cycle it arrives,
       and ST writes the ejection buffer directly.
     - ``perf_line_rate_depth4`` (1.000), ``perf_line_rate_depth2`` (0.500),
       ``perf_zero_load_latency``, ``perf_long_packet``.
   * - 4
     - An output with one credit left: a tail does ST while a new head is
       granted on the same count, and a fifth flit lands in a full FIFO.
     - high
     - Removed by the flow control of finding 3. Grants take no credit and
       each credit is spent once at ST.
     - FIFO-overflow and credit-count assertions in every test, the
       credit conservation checker bound into every simulation of
       ``bk_noc``, and the unbounded ``credit_d2`` and ``credit_d4`` proofs
       of ``make formal``.
   * - 5
     - Route plus allocation in one cycle counted at about 34 gate levels
       against about 25 that fit 2.08 ns at the slow corner.
     - high
     - The static route is computed at FIFO write and stored with the entry.
       RA only masks, selects and arbitrates.
     - ``make synth-router`` on one router at default width: the clock is
       met by the layout estimate, and the route and allocation path has
       slack (README, Measured results).
   * - 6
     - Uniform random on 12x8 without faults has a bisection bound of 0.330
       flits per node per cycle. A cycle model reached about 0.15. The 0.30
       target is 91 % of the bound.
     - high
     - No change within the constraints closes the gap. Every measure the
       constraints allow is taken. The target stands and is measured.
     - ``perf_saturation``, a load sweep on the default build whose peak
       accepted throughput is the figure, in the README and a known issue
       while the target is missed. ``perf_saturation_static`` and
       ``perf_saturation_depth16`` are reported beside it.
   * - 7
     - 10 % harvested tiles on 12x8: formation as written leaves a median of
       56 of 96 tiles enabled, and the ideal bound reaches 0.20 for only 57 %
       of random patterns.
     - high
     - None while the rules are implemented as written. Throughput is
       counted per enabled tile, on fixed seeded patterns whose enabled count
       and ideal bound the model reports.
     - ``perf_harvest_0`` to ``perf_harvest_7``, each figure beside the
       model's enabled count and bounds. Known issues while they miss.
   * - 8
     - 12x8, fuses at (5,0), (5,2), (5,4), (5,6), (5,7). A fresh recompute
       after retiring (6,3) ties 40 against 40, sacrifices the east side and
       brings columns 0 to 4 back.
     - high
     - The disabled set only grows until reset. Each recompute starts from
       the previous disabled set.
     - ``retire_partition``, with the model's stages in
       ``gen_window_tables.py``.
   * - 9
     - A harvested tile holds ``tvalid`` high without ``tlast`` forever, so
       its ingress never reaches a packet boundary and the next retirement
       hangs.
     - high
     - A disabled node reports idle unconditionally and keeps its data path
       fenced. Refusals are not network activity.
     - ``retire_stuck``.
   * - 10
     - A retired tile is reset with the block, comes back enabled, and its
       held request starts an epoch that cannot drain.
     - high
     - The boot fault set is ``harvest_i | retire_req_i`` sampled when reset
       ends, and ``retire_ack_o`` rises at the end of boot for such tiles.
     - ``retire_at_boot`` checks boot sampling with the request held through
       reset, ``retire_reset`` a run-time retirement followed by a reset in
       traffic with the request held, and ``reset_mid_epoch`` a reset during
       an epoch.
   * - 11
     - A block reset in mid-packet while the tile keeps beat 3 valid: the
       ingress takes it for a head.
     - medium
     - No port change. The specification requires the tile side of every
       stream port to be reset with the block.
     - ``reset_mid_traffic``.
   * - 12
     - A tile streams 5,000 beats without ``tlast``, so no worm-length bound
       and no grant bound exist.
     - high
     - The header length is authoritative with a maximum of 16 flits. The
       worm ends at the length or at ``tlast``, whichever comes first, and a
       mismatch is answered with one error response.
     - ``tlast_mismatch``, ``refusals``, and ``retire_long`` with 16-flit
       packets and late ``tlast`` during a retirement.
   * - 13
     - CI at ten minutes with about 2.9 million cells at default size and
       ``randomize()`` at about 100 calls per second.
     - medium
     - Lint and synthesis lint at 3x3 and 64 bits plus the default top once,
       functional tests on 4x4 at 64 bits, one operating point per target on
       the default mesh with ``$urandom``, router coordinates as ports.
     - CI run time in the README (under ten minutes on 8 cores).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - 5x5 with only (2,4) harvested (an FB-2). M is (1,0), so SW stays
       permitted throughout column 1. Four 8-flit packets (0,4) to (4,4),
       (1,4) to (0,3), (1,3) to (0,4) and (0,3) to (1,4) wait on each other
       in a ring around the forced ES at (1,4).
     - high
     - Per-node turn masks, set during formation along each column segment
       that a forced turn meets (``routing.rst``), remove the turns that
       close the ring, here SW in column 1 from M up to row 3.
     - ``test_review_case_s1`` in the model, ``route_review_s1``,
       ``review_s1_flows`` (the four packets repeated together) and
       ``review_s1_pairs``.
   * - S2
     - A tile that accepts a request only when it can queue the response
       holds ``ej_tready`` low while its ingress is paused, so the drain of a
       retirement never ends.
     - high
     - The specification requires a tile to accept ejected packets and to
       finish a started packet without waiting for a new injection.
     - ``retire_answers``.
   * - S3
     - Header length 4 with ``tlast`` on beat 2, followed at once by the next
       packet: either the next packet's head becomes payload or the worm has
       no tail.
     - high
     - The worm ends at the length or at ``tlast``, whichever comes first.
       Later beats through ``tlast`` are dropped and one error response is
       sent. Length 0 or above 16 is refused.
     - ``tlast_mismatch``.
   * - S4
     - A head accepted by the ingress waits behind an unaccepted error
       response while a retirement pauses the mesh, then enters the network
       during recompute with a stale route.
     - high
     - A head that has not entered the network is held while the ingress is
       closed and checked against the node state in force when it reopens.
     - ``retire_err_stall``.

Review of the later changes
---------------------------

The shadow join, the cut and join phases, bead migration with the new
selection rule, and run-time retirement with the router windows changed the
architecture after the reviews above. They were reviewed the same way, by a
reader who had only the documents and the reference model, and who worked
cases through them and ran the hardware order of the formation passes in the
model on about 26,000 random patterns without a difference. The findings were
in the stated bounds and in the documents, not in the behavior.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - 12x8, the network empties just after a drain poll passed a busy
       router. The next poll still reports busy, so the second idle poll is
       read up to four poll spacings (160 cycles) after the drain, where the
       retirement budget allowed three (120).
     - medium
     - The budget row is four poll spacings, and the drain allowance 287
       cycles.
     - ``retire_load`` and ``retire_long`` measure the whole retirement
       against the 3,000-cycle target.
   * - L2
     - A join that disables tiles reruns seven passes, whose bounds add to
       1,908 cycles at 12x8, where the boot bound allowed 1,856 for a join
       round.
     - medium
     - The join round term is ``6*COLS*ROWS + 35*(2*D + 4)``, which covers
       every mesh size.
     - The boot bound check of every ``tb_noc`` test, with one join round
       allowed.
   * - L3
     - A router window access arriving in the cycle in which the root
       starts the map phase waits through the whole map, although the
       specification promised the short wait outside the map phase.
     - low
     - The specification states that case as part of the map-phase
       exception.
     - Not covered by a test.
   * - L4
     - The phase table described phase 5 (resume) as lasting while the
       command crosses the tree, but the root shows it for one cycle only.
     - low
     - The phase table states the one cycle.
     - Not covered by a test, because the testbench polls the epoch
       register over APB and can miss a one-cycle phase.
   * - L5
     - Built without run-time retirement, the unit contract said that none
       of the retirement logic is built, which would leave a tile that
       requested at boot without its acknowledge.
     - low
     - The contract states that the acknowledge is built in both builds.
     - ``retire_boot_static``.

Read of the landed mesh
-----------------------

The landed mesh was read unit by unit against the documents and the model,
and four items in the routing and bead logic were taken up before the
figures of the release were measured.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Uniform random traffic on the default 12x8 build peaked at 0.154
       flits per node per cycle with migrating beads against 0.197 with fixed
       beads. Every stored candidate counted as demand, every refused demand
       started a move at once, and symmetric demand walked beads back and
       forth while their fences withdrew turns.
     - high
     - Only frozen heads whose legal outputs are all held make demand, a
       request must stand for ``BEAD_REQUEST_HOLD`` cycles in one direction,
       a bead rests ``BEAD_REST`` cycles after a move or an abort, and a
       fence that has not committed within ``BEAD_FENCE_LIMIT`` cycles is
       abandoned (``routing.rst``, Bead migration).
     - ``perf_saturation`` against ``perf_saturation_static`` at every sweep
       point, ``perf_transpose``, ``turn_ctl_column``, ``turn_ctl_long``,
       ``turn_ctl_immediate``, ``turn_ctl_abort``, ``turn_ctl_no_rest``, and
       the ``beads`` and ``beads_cover`` proofs.
   * - R2
     - A head granted on a forced detour port toward a node that fences a
       turn is not held back by the fence, and only an argument said that no
       such head needs the fenced turn.
     - medium
     - None needed. The model checks every single move from every bead
       state it visits against every forced head that can be stored at the
       feeding neighbor, and found no case on any pattern.
     - ``test_fences_hold_forced_heads`` and
       ``test_fence_hazard_found_on_planted_forced_head``
       (``dv/model/test_regions.py``), and ``make model-sweep``.
   * - R3
     - The model and the design disagreed on two register bits: the stop of
       a pinned bead toward a segment end, and the LBDR bits received from a
       disabled neighbor. The tests accepted either value.
     - low
     - The specification decides both. A pin stops the bead both ways, also
       at a segment end, so the model was changed. The LBDR bits from a
       direction without a connected neighbor read 0, so the design's
       register view was changed. The tests compare every bit.
     - ``apb_windows``, ``apb_epoch_access``, ``retire_reference``,
       ``retire_several``, ``retire_mid_epoch``, ``retire_partition``,
       ``retire_reset``, ``reset_mid_epoch`` and
       ``test_bead_stops_at_segment_ends_and_second_bounds``.
   * - R4
     - The shadow join fired where no ring forms: 5x5 with (2,0), (0,2) and
       (2,4) faulty kept 10 of 22 fault-free tiles, and 4x9 with (1,1), (0,4)
       and (1,7) kept 25 of 33.
     - medium
     - The join fires only where other regions force turns back toward the
       FB-4 on both sides (``routing.rst``, Formation). The two patterns keep
       22 and 33 tiles. The rule still fires on some ring-free patterns
       (``routing.rst``, Known open case).
     - ``region_apart_5x5``, ``region_apart_4x9``,
       ``region_west_run_join``, ``region_west_run_apart``,
       ``region_join_16``, ``region_join_25``, ``region_join_46``,
       ``test_exhaustive_5x5_forced_return_join``, and the ``a_no_shadow``
       check of the region proofs and of every mesh test.

Review of bead pacing
---------------------

The pacing of R1 changed the architecture, so it was reviewed the same way,
by a reader who had only the documents and the model. The reader found no
fault in the invariants: an abort leaves the turn permitted at the node and
only restores the exports, so a bead never leaves a held turn, no fence
empties a legal set, and the retirement budget is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - One column, cw bead at node 2, hold 16. ES demand at node 3 for 12
       cycles and then SW demand at node 1 started a downward fence after 6
       cycles, because the hold count ignored the direction, so alternating
       demand could still walk a bead.
     - medium
     - The hold count keeps its direction and restarts when the direction
       that could be served changes.
     - ``turn_ctl_column`` and ``turn_ctl_long`` (they fail without the
       fix).
   * - P2
     - A request blocked by a stop still cancelled the request from the
       other side, so a bead next to its stop never moved.
     - low
     - A request that its stop blocks takes no part in the cancel test.
     - ``turn_ctl_column``.
   * - P3
     - With ``BEAD_REST`` and ``BEAD_REQUEST_HOLD`` both 0 an aborted fence
       restarts at once, which the documents said could not happen.
     - low
     - The documents state the case. It is safe, because the turn stays
       permitted at the node.
     - ``turn_ctl_no_rest``.
   * - P4
     - The testbench takes the requests that join an epoch at the first
       read of ``EPOCH`` that shows the new count, while the specification
       joins those that are high when the pause command passes each tile. A
       request raised between the two would load the wrong tables.
     - low
     - None in the design. No test raises a request in that window, and a
       test that did would fail on a missing table folder.
     - Not covered by a test.

Review of the AXI4 network interface
------------------------------------

The plan of the network interface and the two-mesh top was reviewed the same
way before its design, by a reader who had the requirements, the mesh's plan
and specification, and the interface plan. Each finding is fixed in the plan
and in the Network interface specification. The tests are those of
``dv/axi/tests.txt`` and the models those of ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - A master reads ID 2 from a live tile, then ID 2 from a tile on the dead
       list. The second read, answered at once without a slot, reaches the
       master before the first, which pairs the ``SLVERR`` beats with the
       first read. The same holds for B and for ``DECERR`` of an address
       that does not decode.
     - high
     - A locally answered request takes a slot and leaves through the per-ID
       order pick (specification, section Local answers).
     - ``axi_n1_local_order``, and local answers in the message model
       (``ni_message``).
   * - N2
     - A master issues AW ID 0 to one tile and AR ID 1 to another, and sources
       the write data from the read. A write worm started before its W beats
       exist holds the request injection port, the read waits behind it and
       W waits for the read. A pause in W also blocks the pause wave of a
       retirement.
     - high
     - A packet is offered only when every flit is held, with a write-data
       buffer of ``W_BLOCKS`` blocks, and reads and writes have separate
       request engines.
     - ``axi_n2_w_after_read`` (W held until the master's own read returns)
       and ``axi_n2_w_pause_retire`` (W paused mid-burst while a retirement
       runs).
   * - N3
     - A slave keeps ``ARREADY`` high and never answers. Sixteen reads fill the
       target's slots, each times out and keeps its slot, and isolation needs
       a ``READY`` held low, so the target's requests back up across the mesh
       and a retirement of the tile hangs. A ``WREADY`` that falls mid-packet
       leaves the packet in the ejection port. An epoch that pauses responses
       for 2,700 cycles makes a healthy target time out.
     - high
     - Isolation also when no slot is free and the oldest slot has timed out,
       the rest of a write packet taken and dropped, a started W burst
       finished with zero-strobe beats, and timers that hold while the tile
       is paused by an epoch.
     - ``axi_n3_never_read``, ``axi_n3_wready_drop`` (each followed by a
       retirement of that tile), ``axi_n3_short_timeout`` (retirement under
       load with target timeouts shorter than an epoch), and
       ``axi_isolation_full``.
   * - N4
     - A target starts a read's response worm at its first beat. The slave
       interleaves all other IDs before that read's second beat, staging
       fills, ``RREADY`` falls and the worm holds the response injection port
       for ever.
     - high
     - An AR is issued only with a reserved staging block, and a read-data
       packet is offered only when its chunk is complete.
     - ``axi_n4_extremes`` under the cycle watchdog, and ``ni_tgt`` (R
       interleaved at the extremes).
   * - N5
     - A slot times out at generation 0, is cleared, times out again at
       generation 1 and is back at generation 0 for a new read when the
       first read's answer arrives and is taken as the new read's data.
       Separately, a 256-beat INCR of 4-byte beats from byte 4, split at
       16-beat address boundaries, makes 17 chunks.
     - high
     - Owed completions per slot and generation, a slot reused only in a
       generation that owes nothing, and chunks counted from the burst's
       first beat, at most 16.
     - ``axi_n5_late_completions``, ``axi_n5_long_narrow``, the witness
       ``ni_message_n5`` and the cases CE2 and PICK-2 of the models.

Read of the landed network interface
------------------------------------

The landed interface and two-mesh top were read against their specification
and tests. Five weaknesses that a user of the block would meet were fixed
rather than listed.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Sev.
     - Fix
     - Covering test or run
   * - I1
     - A head that the request mesh's ingress holds in its register, because
       the local input port has no credit, is invisible to the interface. A
       release of its dead destination completes, the head is then refused,
       its echo finds nothing owed, and after one more timeout of that slot
       in the same generation it can be taken for a newer transaction's
       completion.
     - high
     - The mesh's tile status carries a registered ``busy`` bit of the
       ingress, and a release also waits for it to be low.
     - ``axi_ce4_release_ingress``, the model configurations of case CE4,
       and a planted fault that removes the wait.
   * - I2
     - A fifth release of a new destination, written while four wait, was
       dropped without an error.
     - medium
     - The write ends with ``pslverr_o``, changes nothing and is counted in
       ``RELEASE_REFUSALS``.
     - ``axi_release_refused`` and the register unit test.
   * - I3
     - Target timeouts counted from intake, so a healthy slave whose
       requests queue behind a full table, or behind a response mesh paused
       by an epoch, was answered ``SLVERR`` and could be isolated.
     - high
     - A slot's timer starts at the slave's handshake of its request (for a
       write the later of AW and the last W beat). The wait before it is
       bounded by the isolation triggers.
     - ``axi_tgt_timer_queue``, ``axi_tgt_timer_epoch``, the target unit
       test, and the earlier timeout and isolation tests.
   * - I4
     - The AXI testbench predicted disabled tiles with the two formation
       rules only, so its fault patterns avoided the partition and join
       rules.
     - medium
     - The testbench takes its expected disabled sets from the reference
       model's tables, as the mesh tests do.
     - Every AXI test with harvest or retirement, and a test whose faults
       reach the partition or join rule under traffic.
   * - I5
     - ``.ci/run`` took 48 minutes, above the 40 aimed at.
     - low
     - The long lint and the long tests start first, and the test lists run
       in one pool.
     - The run time of ``.ci/run`` in the README.
