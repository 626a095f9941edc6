Microarchitecture
=================

This document describes the units inside one router and how they meet. The
ports of the block and its externally visible behavior are in
``interface.rst``. Types and constants come from ``bk_pkg``.

Router structure
----------------

``bk_router`` contains one ``bk_route`` and one ``bk_in_port`` per input (four
mesh directions and the local port), one ``bk_alloc``, one ``bk_xbar_out``, one
``bk_turn_ctl``, one ``bk_region``, one ``bk_epoch`` (which contains the
ingress and the register window) and one ``bk_lfsr``. Its coordinates enter
as the ``coord_i`` port, so one module serves every mesh position. Ports are indexed by ``port_e``: north
0, east 1, south 2, west 3, local 4. A mesh direction index also names the
neighbor on that side.

Every signal that crosses between routers leaves a register in the sender:
the link control and data, the credit pulse, the sideband (``side_t``) and the
control tree. The receiver may use them combinationally.

Pipeline
--------

A hop takes three cycles.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - RA
     - t
     - The head at the front of an input FIFO is masked with the current
       permissions, one output is selected, and the allocator grants it. The
       grant is written into the lock registers at the end of the cycle. A
       grant does not need a credit.
   * - ST
     - t+1 or later
     - Each locked output moves one flit of its worm per cycle from the FIFO
       front into its link register whenever a credit is available. The
       FIFO pops in the same cycle.
   * - LT
     - t+2 or later
     - The link register drives the wires. The downstream FIFO writes the
       flit, and its static route, at the end of the cycle.

The downstream RA of the head is therefore at t+3 at the earliest.

Credits
-------

An output credit counter starts at ``FIFO_DEPTH`` and counts free entries of
the downstream FIFO. A credit is available in a cycle when the count is not
zero or the credit pulse from downstream is present in that cycle. ST
decrements the count and a credit pulse increments it, both in one cycle if
both happen. The receiving input port registers one credit pulse for each
popped flit, so the pulse reaches the sender the cycle after the pop.

The local output has no link register. ST writes a two-entry ejection buffer
that drives the AXI4-Stream master, and the free entries of that buffer are the
local output's credits. A flit written by ST is visible on ``ej_tvalid_o`` in
the next cycle.

Locks and back-to-back worms
----------------------------

``bk_alloc`` holds a lock matrix ``lock_o[in][out]``, at most one bit per row
and per column. A grant sets the bit at the end of the RA cycle. The bit is
cleared at the end of the cycle in which the worm's tail does ST
(``tail_pop``). An output whose lock is being released in this cycle may be
granted again in the same cycle, so back-to-back worms lose no cycle.

An input port offers a head for RA (``ra_valid_o``) in two cases:

* the input is not locked and the FIFO front entry is a head, with
  ``ra_next_o`` low;
* the input is locked, the FIFO front entry is the tail of the locked worm and
  the second entry is a head, with ``ra_next_o`` high. The allocator accepts
  such a request only in a cycle where ``tail_pop_i`` is high for that input.

In both cases ``ra_route_o`` is the stored route of the offered head.

Unit contracts
--------------

bk_in_port
  Flop FIFO of ``FIFO_DEPTH`` entries, each holding the flit, its framing
  (``link_ctl_t``) and the static route computed at write (``route_t``). A
  write happens when ``wr_ctl_i.valid`` and ``enable_i`` are high. With
  ``enable_i`` low the flit is dropped and no credit is returned, which fences
  a disabled upstream neighbor. ``pop_i`` removes the front entry.
  ``credit_o`` is a register that is high in the cycle after each pop.
  ``head_ctl_o`` and ``head_data_o`` show the front entry, with
  ``head_ctl_o.valid`` low when the FIFO is empty. ``turn_cand_o[turn]`` is
  high while any stored head has a candidate output that would make that
  restricted turn at this node (only the west, north and south inputs can
  produce one). ``front_turn_o`` is the ``next_turn`` of the front entry while
  it is a head (zero otherwise), and always among the ``next_turn`` of the
  stored heads. ``empty_o`` is high when the FIFO is empty. Assertions: no
  write when full, no pop when empty, flits of one worm contiguous (a head
  only after a tail or at the start, a body or tail only inside a worm).

bk_route
  Static part, combinational from the incoming flit to the FIFO write: from
  the destination in ``wr_head_i``, the node's coordinates, the
  connectivity ``conn_i`` and the region records ``rec_i`` it produces the
  candidate outputs (productive directions, or the local port when the
  destination is this node), never the input's own direction, and for each
  candidate whether it needs the neighbor's left or right LBDR bit and
  whether it is a forced detour turn. Every region record in ``rec_i`` is
  evaluated in parallel against the detour table of ``routing.rst``, in the
  mirrored frame for FB-7 and FB-8. An "only" entry is stored with ``cand``
  and ``forced`` both equal to its set and no need bits, a forced port is
  added to ``cand`` and ``forced``, and a suppressed port is removed. A plain
  candidate whose own turn is set in ``mask_i`` is dropped at write. Dynamic part, in RA: the stored
  candidates are masked by the own-node permission of the turn that each
  candidate makes (``perm_i``, unless forced) and by the neighbor LBDR bits
  (``nbr_left_i``, ``nbr_right_i``). Among the remaining legal outputs an
  output whose ``out_locked_i`` bit is low beats one whose bit is high, then
  the larger ``credit_cnt_i`` wins. Among outputs ranked equal, ``tie_i`` high
  picks the lowest port index and ``tie_i`` low the highest. The ranking uses
  only registered inputs and is formed in parallel with the legal set. The
  choice is kept in a register while ``ra_valid_i`` stays high, the choice
  stays legal, its ``out_locked_i`` bit is low and no ``grant_i`` has come. A
  wait counter counts the cycles with ``ra_valid_i`` high and no grant, and
  from ``FREEZE_WAIT`` (8) on the head is frozen: the choice is kept while
  legal whatever ``out_locked_i`` shows. The choice is dropped when
  ``ra_valid_i`` falls, and replaced in the same cycle when it becomes
  illegal, or locked before the head is frozen. ``grant_i`` is registered and
  clears the choice and the wait count in the next cycle, which keeps it off
  the RA path. ``req_o`` is one-hot or zero. ``out_locked_i`` is also high for
  an output held by the input's own worm, so a head behind a tail leaves that
  output for an unlocked one if it has one. ``wr_route_o.next_turn`` names the
  restricted turns that the head could take at the neighbor behind its
  candidates: ES and EN behind east (toward a destination south or north), SW
  behind south and NW behind north (toward a destination west).
  ``here_demand_o`` and ``next_demand_o`` are registers that carry the bead
  demand of the offered head, one cycle late: when the head is frozen and no
  output of its legal set has its ``out_locked_i`` bit low, the restricted
  turns of its unforced candidates at this node and at the next node (the
  need bits), else zero. Assertions:
  request one-hot, legal and idle without an offer, an offered head with an
  empty legal set, a legal unlocked choice kept, a frozen head that leaves
  a legal output, and bead demand only from a head that waited.

bk_alloc
  One round-robin arbiter per output over the inputs that request it. An
  input may request when it is unlocked (``req_next_i`` low) or when its
  tail pops this cycle (``req_next_i`` and ``tail_pop_i`` high). An output may
  be granted when it is unlocked or its holder's tail pops this cycle.
  ``grant_o[in]`` is high in the cycle of an effective grant. The pointer of
  an arbiter starts at input 0 after reset and moves to just past the granted
  input. ``in_locked_o`` is the OR of each row of ``lock_o``.

  The local input yields to the mesh inputs. While a mesh input has an
  effective request for an output, the local input's request for that output
  is dropped from the arbiter, unless the local input is urgent. A wait counter
  counts the cycles in which the local input has an effective request and is
  not granted. It is cleared when the local input is granted and holds in
  every other cycle. When it reaches ``LOCAL_WAIT`` (32) the local input is
  urgent and takes part in the round robin like a mesh input until it is
  granted. Because an output with an effective request is never left idle,
  every counted cycle is a grant of the requested output to another input.
  Without the yield, tiles keep adding worms to congested outputs. In a trial
  with the yield removed, ``perf_saturation`` (``make test``) measured a
  sweep peak of 0.175 instead of 0.195 flits per node per cycle, and 0.105
  instead of 0.166 with every tile always offering.

  The grant bounds of the interface specification (section "Ordering where
  requests meet") are asserted per input (``a_grant_bound``). The assertion
  counts the cycles with an effective request and no grant, each of which is a
  grant of the requested output to another input, and restarts the count on a
  grant or when the route picks another output.

bk_xbar_out
  For each output the owner is the locked input in ``lock_i``. ST happens when
  the owner's front entry is valid, a credit is available and, for a mesh
  output, ``conn_i`` is high. ``pop_o[in]`` and ``tail_pop_o[in]`` report
  the ST of each input. ``credit_cnt_o`` are the registered counts (free
  ejection entries for the local output). ``st_o[out]`` is high in each ST
  cycle. ``idle_o`` is high when every link register and the ejection buffer
  are empty and every mesh credit count equals ``FIFO_DEPTH``. Assertions: a
  count never exceeds ``FIFO_DEPTH`` and never underflows.

bk_turn_ctl
  Holds the position of the cw and ccw bead of this node's column segment
  relative to the node (``bead_pos_e``), loaded by ``init_i``. ``perm_o`` is
  registered: ES when cw is here or above, SW when cw is here or below, EN
  when ccw is here or below, NW when ccw is here or above, each only while
  its bit of ``mask_i`` is clear. A turn is exported to a neighbor only when
  it is permitted, its output port is connected (``conn_i``) and no move is
  fencing it: south for ES, north for EN, west for SW and NW. It exports,
  toward each neighbor, the permissions of the two turns that a packet
  arriving from that neighbor could take here: toward the west ``left`` is EN
  and ``right`` is ES, toward the north ``right`` is SW and ``left`` is 1
  (SE), toward the south ``left`` is NW and ``right`` is 1 (NE), toward the
  east both are 1 (WS and WN). The receiver reads these as the LBDR bits
  ``Ren``/``Res`` (from its east neighbor), ``Rsw`` (south neighbor) and
  ``Rnw`` (north neighbor). The router masks ``conn_i`` with its own
  ``alive`` bit, so a disabled node takes no part in its neighbors' segments.

  With ``BEAD_MIGRATION`` set (the default) the beads move under traffic by
  the rules of ``routing.rst``. Each turn has one feeding neighbor, from
  whose side its packets arrive, and one output:

  .. list-table::
     :header-rows: 1

     * - Turn
       - Feeding neighbor (input)
       - Output
       - Lost by a move
     * - ES
       - west
       - south
       - cw down
     * - SW
       - north
       - west
       - cw up
     * - EN
       - west
       - north
       - ccw up
     * - NW
       - south
       - west
       - ccw down

  The demand for a turn here is the OR of ``here_demand_i`` over the inputs,
  ORed with the feeding neighbor's ``demand`` bit, and dropped when the turn
  is masked or its output is closed. ``turn_cand_i`` (every stored head) is
  used only for the drain. The node sends ``bead_side_o`` to each neighbor from
  registers:

  .. list-table::
     :header-rows: 1

     * - Field
       - Sent toward
       - Content
     * - ``pos``
       - north, south
       - Both bead positions, for the neighbor's assertions
     * - ``demand``
       - east (ES, EN), south (SW), north (NW)
       - OR of ``next_demand_i`` over the inputs, one cycle late
     * - ``ack``
       - east (ES, EN), south (SW), north (NW)
       - High when no input is locked toward that neighbor with a head at its
         front (``front_turn_i``) that names the turn, one cycle late
     * - ``req``
       - north, south
       - Per bead, the request line toward the bead
     * - ``pass``
       - north, south
       - Per bead, one pulse that hands the bead to the receiver

  A node whose bead is below it drives ``req`` south when it has demand for
  the bead's low turn (ES for cw, NW for ccw) or ``req`` arrives from the
  north, and a node whose bead is above it drives ``req`` north for the high
  turn (SW for cw, EN for ccw) or a ``req`` from the south. The bead node is
  idle until it sees a request and has no demand for either turn of the bead.
  A request may be served going up when ``req`` comes from the north and
  ``limit_i`` does not stop the bead going up, else going down on the same
  terms from the south. A request that ``limit_i`` stops is ignored. With
  ``BEAD_REQUEST_HOLD`` nonzero a request is not served while a request that
  is not stopped also comes from the other side.

  Each bead has one hold counter, with the direction it counts for, and one
  rest counter, and the two count at the same time. The hold counter of the
  idle bead here counts up, to ``BEAD_REQUEST_HOLD`` at most, in each cycle
  with a request it may serve and down in each cycle without one. A request
  it may serve in the other direction sets it to one and takes its
  direction. It is cleared while a move runs or the bead is elsewhere. The
  rest counter loads ``BEAD_REST`` when a ``pass`` arrives and at an abort,
  and counts down to zero. The move starts in a cycle with a request that
  may be served, once the hold counter has reached ``BEAD_REQUEST_HOLD`` in
  the direction of that request and the rest counter is zero. ``init_i``
  clears the hold counter and sets the rest counter to zero without loading
  ``BEAD_REST``, so a bead of a new initialization can move as soon as a
  request has stood for the hold. A move runs in three states:

  .. list-table::
     :header-rows: 1

     * - State
       - Cycles
       - Work
     * - ``MOVE_IDLE``
       - 
       - The decision cycle sets the fence in the export registers.
     * - ``MOVE_FENCE``
       - 1
       - The turn T that the move forbids is not exported. The feeding
         neighbor sees the withdrawal and registers its ``ack``. An ``ack``
         arriving in this cycle is ignored, because it was formed before the
         withdrawal was seen.
     * - ``MOVE_ACK``
       - 1 or more
       - Commit in the first cycle with ``ack`` for T (or no feeding
         neighbor), no ``turn_cand_i`` for T and no lock from T's input to
         T's output. Without a commit, abort in the fence's
         ``BEAD_FENCE_LIMIT``-th cycle (the second at the least, never with
         a limit of 0) and return to ``MOVE_IDLE``, which exports T again
         from the next cycle.

  At the commit the bead's position becomes above or below, ``perm_o`` loses
  T one cycle later, and ``pass`` goes to the neighbor, which takes the bead
  in the next cycle and permits its new turn in the cycle after. T stays
  permitted here until the commit, so heads already here keep it. The
  ``ack`` is what covers a head that the feeding neighbor has granted toward
  this node and not yet sent, because such a head can wait for a credit for
  any number of cycles. A head that the neighbor has not granted loses T
  from its legal set as soon as the withdrawal arrives, and ``bk_route``
  then chooses again. ``move_o`` pulses once for each committed move (twice
  when both beads leave in one cycle). ``init_i`` overrides the positions,
  the moves, the requests and the passes. With ``BEAD_MIGRATION`` clear only
  ``pos`` is sent and the beads change only on ``init_i``.

  Assertions: a pass arrives only from the side of the bead, a move state
  only at the bead node, a bead leaves only with T drained, the feeding
  neighbor's ``ack`` present, T withheld from the export in the cycle
  before the commit, in the commit cycle and after it, and no stop in
  ``limit_i`` in its way; an abort never in the cycle of a commit, only at
  the limit, and leaving the bead here and idle; no fence past its limit; a
  move starts only after the rest and after a hold in its own direction; a
  bead moves one
  node at a time; outside the three cycles around ``init_i`` and the cycle of
  a pass, the positions agree with the north neighbor's and the two nodes form
  no right boundary (ES above SW, EN below NW); the permissions, exports and
  masks agree as above. Cover points: a move up, a move down, an abort and a
  hold started again by a request the other way, of each bead.

bk_region
  Samples ``harvest_i | retire_req_i`` in the first cycle after reset to form
  the node's boot fault status, drives ``alive_o`` (a register) into the
  sideband and computes ``conn_o[dir]``: the neighbor exists inside the mesh
  and its ``alive`` bit is high. ``ready_o`` rises once the node's own status
  and its neighbors' are in place, so formation can start. In the phases of
  the next section it forms the fault regions together with its neighbors
  through ``region_side_t``, which carries the relayed status of the far
  neighbor (for the distance-two rule), the bounding box of the faulty
  component, the sacrifice flood, ring data, and the probe and reply of the
  extensions. ``rside_o`` is a register. It is loaded with the exchange as the
  node's state will be after the same edge, so a neighbor still sees each
  change one cycle after it is made, and no logic follows the register. In
  ``PHASE_FORM`` only the two formation rules and the box growth run. In
  ``PHASE_CUT`` only the partition floods and the join floods run: a node whose component's box
  cuts the mesh (north and south edges without west or east, or west and east
  without north or south) floods the smaller side (fewer columns or rows, the
  east or north side on a tie), and every node that a flood reaches becomes
  sacrificed. A node that the rules disable after a cut is absorbed. No node
  counts cycles to decide anything.
  ``rec_o`` holds the node's region records in any slot order. A node holds at
  most two, because a side node is the corner of no region, the two corners
  that one node can be are always opposite corners, and an extension node is
  on no ring. ``mask_o`` holds the node's four turn masks of ``routing.rst``.
  Each record can start a mask run (a turn, a direction along the column, a
  stop row), which moves one hop per cycle along the column segment in
  ``PHASE_EXTEND`` and ends at its stop row or at a disabled node.
  ``bead_init_o`` pulses on entering ``PHASE_MAP``, with cw here at the
  bottom of the node's column segment (below otherwise) and ccw here at the
  top (above otherwise), on the final connectivity.

  ``limit_o`` names the moves that the bead controller may not make with a
  bead that sits on this node, as set in ``PHASE_EXTEND``. A north side node
  of an FB-5 or FB-6 stops the cw bead both ways and a south side node the
  ccw bead. M stops the cw bead going up, m stops the ccw bead going down,
  and the top node of the east side of an FB-5 stops the cw bead going up. M
  and m are the nodes that answer an extension probe, so every limit is
  found where it applies and none is carried along the column.

  The formation rules, boxes and floods stay in ``bk_region``. The later
  phases run in three submodules:

  .. list-table::
     :header-rows: 1

     * - Module
       - Work
     * - ``bk_region_ring``
       - Side and corner records in ``PHASE_CLASS``, the extension probes and
         answers toward M and m in ``PHASE_EXTEND``, and the packing of the
         records into ``rec_o``
     * - ``bk_region_mask``
       - Mask runs started by the records or passed on along the column,
         ``mask_o``, and the bead limits ``limit_o``, all in
         ``PHASE_EXTEND``
     * - ``bk_region_join``
       - The shadow join of a west-edge region in ``PHASE_JOIN`` and the
         disabling of the joined columns in the cut pass after it

  Cover points: a node that a join disables (``c_join_disable``), a node that
  a cut sacrifices (``c_cut_sacrifice``), a retirement taken at run time
  (``c_retire_recompute``), and in ``bk_region_ring`` each region type
  (``c_type_fb1`` to ``c_type_fb9``) and each ring position held by a record
  (``c_pos_north``, ``c_pos_east``, ``c_pos_south``, ``c_pos_west``,
  ``c_pos_ne``, ``c_pos_nw``, ``c_pos_se``, ``c_pos_sw``, and
  ``c_pos_extension`` for a record off the ring).

  ``retire_i`` is taken when the node enters ``PHASE_FORM`` from
  ``PHASE_RUN``, ``PHASE_PAUSE`` or ``PHASE_DRAIN``. An enabled node with
  ``retire_i`` high becomes disabled with status retired. Such a formation
  keeps every disabled node and its box, so the disabled set only grows until
  reset, and clears the partition floods. Records, masks and limits are
  cleared in every ``PHASE_FORM`` and built again in the phases after it, and
  ``bead_init_o`` pulses again on entering ``PHASE_MAP``.

bk_epoch
  Relays the control tree (``tree_down_i`` to ``tree_down_o`` through one
  register, the reductions of its own state and both children to
  ``tree_up_o`` through one register) and contains ``bk_ingress`` and
  ``bk_regs``. The ingress opens when a resume command passes and closes
  when a pause command passes. The ingress registers each head beat before
  checking it, forwards accepted packets to the local input port through the
  registered ``loc_ctl_o``/``loc_data_o`` with its own credit counter for
  that FIFO, and answers refused packets and length mismatches on the error
  channel. While it is closed it completes the packet in progress and holds
  the next head unchecked. ``idle_o`` of the ingress is high when no packet
  is part way into the local input port and its credits are home.

  ``tile_status_o`` is registered. ``paused`` and ``disabled`` are
  registers of ``bk_epoch``, loaded from the open state of the ingress and
  the node's enabled bit, so each follows its source one cycle later.
  ``busy`` is a register of ``bk_ingress``, loaded from the next state of its
  front register, skid entry and error response. It is therefore high in
  exactly the cycles in which the ingress holds a beat taken from the tile
  (waiting for its check, for a credit or to be dropped) or an error
  response not yet taken, from the cycle after the beat's handshake on. A
  head held unchecked while the ingress is closed keeps ``busy`` high
  although ``idle_o`` is high, because that head has not entered the
  network. The interface uses ``busy`` to know that no refusal of a taken
  head can still come.

  The router's own idle state is ``idle_i`` (FIFOs, link registers,
  ejection buffer and output credits) and the ingress idle, or high when the
  node is disabled. In the run phase it goes up the tree as it is. From the
  pause command on, a sticky busy bit collects it and each drain poll latches
  the bit as the router's report and clears it. The up reduction carries the
  AND of the reports (``idle``) and the lowest busy tile index
  (``busy_tile``, all ones when none).

  With ``RUNTIME_RETIRE`` the node sends ``retire_req_i`` of an enabled tile
  up the tree as ``retire`` until it joins an epoch. A request that is high
  when the pause command passes joins: ``retire_o`` rises and stays high
  until reset. ``retire_ack_o`` rises while the ingress is open for a tile
  that is retired, or that requests and is disabled. Without
  ``RUNTIME_RETIRE`` the request path up the tree, the join of a request and
  ``retire_o`` are not built and ``retire_o`` is low. The acknowledge is built
  in both builds, so a tile that requested at the end of reset sees
  ``retire_ack_o`` rise at the end of boot.
  Assertions: the ingress is open only in the run phase, ``retire_ack_o``
  never falls, an acknowledged tile is disabled, a drained node reports
  every credit home, the phase commands come in epoch order, and in
  ``bk_ingress`` ``busy`` equals the OR of the front, skid and error
  registers and is high in the cycle after every accepted beat. Cover
  points in ``bk_ingress``: each error code taken on the error channel
  (``c_err_dst_outside``, ``c_err_dst_disabled``, ``c_err_src_disabled``,
  ``c_err_len_invalid``, ``c_err_len_mismatch``) and a head held for a
  credit with ``busy`` high (``c_busy_held_head``). Cover point in
  ``bk_epoch``: a rise of ``busy`` (``c_busy_rise``).

bk_regs
  The router window. A ``TREE_READ`` or ``TREE_WRITE`` whose ``target`` is
  this router is answered one cycle after it passes with ``rvalid``, the
  read data in ``rdata`` and ``rerr`` for an offset outside the table of
  ``interface.rst``. Every other router keeps those fields zero, so the OR
  reduction brings the answer to the root. Register fields are read from
  ``view_i`` and the counters. Counter events (``view_i.flit``,
  ``view_i.eject``, ``view_i.bead_move`` and the ingress's inject, refuse
  and mismatch pulses) are registered once before they are counted, to keep
  the router's late paths out of the adders. Assertion: exactly one answer
  per addressed command. Cover points: a counter clear (``c_counter_clear``)
  and a counted event held back by the freeze (``c_counter_freeze``).

bk_epoch_root
  Holds the APB4 slave and the epoch sequencer. After reset it waits until
  the tree reports every region ready, runs the region phases, distributes
  the map, sends the resume command down the tree and enters the run phase.
  In the run phase a ``retire`` reduction starts an epoch: the pause command,
  drain polls until two consecutive ones report the network idle, then the
  region phases, map and resume as at boot. The global window answers from
  registers with no wait state. A router window access is sent down the tree
  as ``TREE_READ`` or ``TREE_WRITE`` in a cycle where the sequencer sends
  nothing, and completes when ``rvalid`` comes back up. No router access is
  sent in the map phase, and the first map gather waits for an access still
  in flight, because both use ``rdata``. The sequencer and the ``EPOCH`` and
  ``DRAIN`` register words are in ``bk_epoch_root``. Cover points: each
  phase as the sequencer enters it (``c_cut``, ``c_class``, ``c_join``,
  ``c_extend``, ``c_map``, ``c_resume``, ``c_run``, ``c_pause``,
  ``c_drain``), and ``PHASE_FORM`` entered from boot (``c_boot_form``), after
  a cut that changed the regions (``c_reform``) and after a drain
  (``c_recompute``).

bk_epoch_apb
  The APB4 slave inside ``bk_epoch_root``: address decode, the global
  registers, the scratch register and the router window access. It takes the
  ``EPOCH`` and ``DRAIN`` words from the sequencer and starts a router access
  only in a cycle that the sequencer marks free (``tree_free_i``). The root
  sends ``access_cmd_o`` down the tree in the cycle of ``issue_o``.
  ``access_busy_o`` is high from the issue until the answer, which holds the
  first map gather. Assertions: the APB4 handshake, no wait state on the
  global window, and one answer within two tree passes per router access.
  Cover points: an error response of the global window
  (``c_apb_error_global``) and of a router window (``c_apb_error_router``),
  and a completed router window read (``c_router_read``) and write
  (``c_router_write``).

Control tree
------------

The root drives router (0,0). Router (0,y) forwards to (0,y+1) and (1,y), and
router (x,y) with x > 0 forwards to (x+1,y). The depth is
``D = (ROWS-1) + (COLS-1)`` router hops after the root's own register.
Missing children at the mesh edge are tied to ``TREE_UP_NEUTRAL``.

A command reaches router (x,y) ``x + y`` cycles after it leaves the root's
register, and a reduction that the router registers in cycle ``t`` reaches
the root in cycle ``t + x + y``.

.. list-table::
   :header-rows: 1

   * - Command
     - Fields used
     - Effect at each router
   * - ``TREE_PHASE``
     - ``arg``
     - Enter the region phase in ``arg``
   * - ``TREE_POLL``
     - none
     - Latch the quiet bit (region phases) or the busy bit (drain)
   * - ``TREE_MAP``
     - ``arg``, ``addr``, ``wdata``
     - Gather or load one word of the disabled map
   * - ``TREE_RESUME``
     - none
     - Enter the run phase and open the ingress
   * - ``TREE_PAUSE``
     - none
     - Enter the pause phase, close the ingress, join held retire requests
   * - ``TREE_READ``, ``TREE_WRITE``
     - ``target``, ``addr``, ``wdata``
     - The addressed router answers with ``rvalid``, ``rdata``, ``rerr``

.. list-table::
   :header-rows: 1

   * - Reduction
     - Operator
     - Meaning
   * - ``idle``
     - AND
     - Data path idle (run phase) or idle since the previous drain poll
   * - ``busy_tile``
     - minimum
     - Lowest busy tile index, all ones when none
   * - ``stable``
     - AND
     - Region ready (boot) or quiet at the last poll
   * - ``retire``
     - OR
     - An enabled tile requests retirement
   * - ``rvalid``, ``rerr``, ``rdata``
     - OR
     - Router window answer, or a gathered map word

Region phases
-------------

Fault regions are formed by every router together, in phases that the root
sequences over the control tree. The root sends ``TREE_PHASE`` with the phase
in ``arg``, and every ``bk_epoch`` holds the last phase it has seen on
``phase_o``. The root then sends ``TREE_POLL`` commands, ``2*D + 4`` cycles
apart. As a poll passes a router, ``bk_epoch`` pulses ``poll_o`` for one cycle
and latches ``quiet_i`` as the router's ``stable`` contribution to the up
reduction until the next poll. ``bk_region`` drives ``quiet_o`` high when none
of its region state has changed since the previous poll, and a poll clears
that record. The root reads ``tree_up.stable`` just before it sends the next
poll, and ends a pass after two consecutive polls that report every router
quiet.

Every change of a router is counted by the first poll that reaches it
afterwards, so the polls of a pass see every change made in it. Changes of
records, masks, limits and the join state pass a register first, to keep
their compare logic off the path into the quiet bit, so a change in the last
cycle before a poll may be counted by the next one. A router at depth ``d``
sees poll ``k`` at ``P(k) + d``. A quiet poll ``k`` therefore means that no
router changed anything from ``P(k-1) + D`` to ``P(k) - 2``, a window of
``D + 3`` cycles common to all routers. The exchange between
neighbors is registered at the sender but loaded with the sender's next
state, so a router's view of its neighbors lags by one cycle, and by two for
the relayed status of the far neighbor. Because nothing changes anywhere for
more than those two cycles, the state in the window is a fixed point, and it
stays one while the phase lasts. A pass whose last change falls ``L`` cycles
after its phase command leaves the root ends within ``L + 4*(2*D + 4)``
cycles.

.. list-table::
   :header-rows: 1

   * - Phase
     - Work in ``bk_region``
   * - ``PHASE_FORM``
     - Both formation rules of the reference paper's fault-model section and
       the bounding box of each faulty component, iterated to a fixed point.
   * - ``PHASE_CUT``
     - The partition floods, from every region whose final box cuts the mesh,
       each over the smaller side to the mesh edge.
   * - ``PHASE_CLASS``
     - Ring nodes learn their region's box and type, and their ring position.
   * - ``PHASE_JOIN``
     - The shadow join of ``routing.rst`` (Formation): each FB-4 learns
       whether other regions force a turn back toward it on its runs above
       and below it, and its corners choose the side to join. The cut pass
       that follows disables the chosen columns.
   * - ``PHASE_EXTEND``
     - Extensions from the corners of FB-2, FB-5 and FB-8 to M and m, the
       row of M or m sent back along them, the turn mask runs and the bead
       limits.
   * - ``PHASE_MAP``
     - The root gathers the disabled map over the tree and broadcasts it to
       every ingress. ``bk_region`` loads the initial bead positions.
   * - ``PHASE_RESUME``
     - The resume command opens every ingress.

Formation alternates between ``PHASE_FORM`` and ``PHASE_CUT``. The root runs
a ``PHASE_FORM`` pass and then a ``PHASE_CUT`` pass. When a poll of the cut
pass reported a change, it runs the pair again, otherwise it goes on to
``PHASE_CLASS``. A cut is decided on final boxes only, because the cut pass
starts after the boxes have stopped growing. No router needs to know when
that is.

After ``PHASE_CLASS`` the root runs a ``PHASE_JOIN`` pass and another
``PHASE_CUT`` pass, in which the join floods run. When that cut pass reported
a change, formation starts again with a ``PHASE_FORM`` pass, otherwise the
root goes on to ``PHASE_EXTEND``. Records, masks, limits and the join state
are cleared in every ``PHASE_FORM``.

In ``PHASE_JOIN`` every node passes along its column segment, toward both
ends, whether a turn back lies at it or beyond it. A node holds a turn back
for the runs below it when one of its records is at a north-run position of
the table in ``routing.rst`` (Formation), and for the runs above it when one
is at a south-run position. The bit passes a node only while that node's
west neighbor is enabled, so a side node learns only of turns back whose
west neighbors lie on its runs. Each north side node of an FB-4 ORs what
comes from above with what comes from the west along the side row, and
passes the result east to the north-east corner, which adds nothing of its
own column. The south side row does the same toward the south-east corner.
The corners exchange their findings along the east column and decide alike:
with turns back on both sides, the north-east corner sends the decision west
along the north side row when the region has no more rows above it than
below it, and the south-east corner along the south side row otherwise. In
the next ``PHASE_CUT`` each chosen side node disables itself and floods away
from the region to the end of its column segment. A node that was disabled
before passes no flood on. Every FB-4 decides at once against the same
disabled set, as the reference model does.

Each join round either merges the joined region with the region whose ring
ended a run, or takes it to the north or south edge, where it has no runs
any more. There are therefore fewer join rounds than twice the number of
regions, and ``tb_region`` fails a formation that needs more than four.

The form and cut pair runs at most twice in a row. Every cutting region floods in the first cut
pass, and each flood covers a whole side up to the mesh edge, which the next
formation pass joins to the cutting region. Every node that a rule disables
after a cut joins the component of a flooded side too, because a rule that
could fire without the new nodes would have fired in the first pass. Every
component that has changed thus touches three mesh edges and cuts nothing,
and the unchanged ones did not cut before. Two cutting regions never flood
toward each other, because each floods its smaller side, so the floods of one
pass give the regions of the reference model's one-at-a-time order.

The last change of a pass falls within these bounds after its phase
command leaves the root. ``T`` is ``COLS*ROWS``.

.. list-table::
   :header-rows: 1

   * - Pass
     - Bound (cycles)
     - Reason
   * - ``PHASE_FORM``
     - ``D + 3*T``
     - The command reaches every router within ``D``, the rules then add a
       node at least every second cycle until they stop, and a box crosses
       its component one node a cycle.
   * - ``PHASE_CUT``
     - ``D + max(COLS, ROWS) + 1``
     - A flood moves one node a cycle.
   * - ``PHASE_CLASS``
     - ``D + 3``
     - A side node learns its region in one cycle and a corner from the side
       node beside it in the next.
   * - ``PHASE_JOIN``
     - ``D + 2*ROWS + 2*COLS + 4``
     - The turns back gather along a column, the findings along a side row
       and the east column, and the decision goes back along the side row.
   * - ``PHASE_EXTEND``
     - ``D + 3*ROWS + 3``
     - A probe walks down or up a column, the answer walks back, and the mask
       runs walk the column once more.

``tb_region`` fails a pass that takes more polls than its bound allows, and
a formation that needs a third pair.

Before the first phase a router reports its ``region_ready`` as ``stable``.
From then on it reports the quiet bit latched at the last poll. The map is
moved in rounds of ``2*D + 3`` cycles, one per 32-bit word of the
``COLS*ROWS``-bit disabled map (tile ``t`` in word ``t/32``, bit ``t%32``). In
each round the root sends ``TREE_MAP`` with ``arg`` ``MAP_GATHER`` and the word
index, every router whose tile falls in that word ORs its disabled bit into
``rdata`` of the up reduction, and after ``2*D + 1`` cycles the root sends the
collected word down with ``TREE_MAP`` and ``arg`` ``MAP_LOAD``, which every
``bk_epoch`` stores for its ingress. A router never shows ``PHASE_RESUME``. It
enters ``PHASE_RUN`` as the resume command passes it, while the root shows the
run phase from the cycle it sends that command. In an epoch a router enters
``PHASE_PAUSE`` as the pause command passes it and stays there through the
drain, so it never shows ``PHASE_DRAIN``. The region phases that follow start
from ``PHASE_PAUSE`` as they start from ``PHASE_BOOT`` at boot, with
``retire_o`` already high on the joined tiles.

Timing and layout
-----------------

The design is built for one clock of 480 MHz (2083 ps) at the slow ASAP7
corner. Each layout design has its own constraints and flow settings under
``syn/pnr``, and synthesis reads the same constraints. The clock carries an
uncertainty of 50 ps for setup and 20 ps for hold. Every port except the
clock has a maximum and a minimum delay.

.. list-table:: Port budgets (ps)
   :header-rows: 1

   * - Ports
     - Counted from
     - Input maximum
     - Input minimum
     - Output maximum
     - Output minimum
   * - Router links (``link_*``, ``credit_*``, ``side_*``, ``tree_*``)
     - Clock port
     - 700
     - 100
     - 1583
     - -100
   * - Router ports that face the interface (``inj_*``, ``ej_*``,
       ``err_*``, ``tile_status_o``)
     - Router register ``u_epoch.open_q``
     - 1100
     - 100
     - 1383
     - -100
   * - Router ``rst_ni``
     - Router register ``u_epoch.open_q``
     - 800
     - 100
     -
     -
   * - Router ``harvest_i``, ``retire_req_i``, ``retire_ack_o`` and
       ``coord_i``, and every tile and APB port of the mesh, ``rst_ni``
       included
     - Clock port
     - 800
     - 100
     - 800
     - -100

A link between two routers is split as follows. The sender needs 500 ps for
its clock tree, clock-to-output delay and port buffer, the wire and its
repeaters take 200 ps, and the receiver keeps the rest of the period for its
logic up to the capture register. The minimum of 100 ps is the earliest
arrival at the fast corner from a neighbor with a clock tree like this one.

In the AXI top each router's tile port faces a network interface, and the
two split the period between them. The sender's output maximum and the
receiver's input maximum add up to exactly one period, and the sender's
output minimum is minus the receiver's input minimum. Both blocks count
these delays from the clock's arrival at a register of their own tree
(``-reference_pin``), and in the AXI top both trees are one balanced tree, so
the two references follow the same tree at each corner and the split holds
at the slow and the fast corner alike. Counted from the router's clock port
instead, the router's own tree latency would enter the budget with a
different size at each corner.

.. list-table:: Split of the period between router and interface (ps)
   :header-rows: 1

   * - Direction
     - Sender's share
     - Receiver's share
     - Minimum
   * - Router to interface
     - 700
     - 1383
     - 100
   * - Interface to router
     - 1100
     - 983
     - 100

Every router output toward the interface leaves a register, so its share is
the clock-to-output delay, the wire, and the chain of hold buffers that
holds the output for the 100 ps minimum, about 300 ps at the slow corner on
the ejection data. The interface drives its injection flit and its ready
signals through multiplexers after its registers, and the router's longest
inputs from it run from ``err_ready_i`` and ``ej_tready_i`` to the enables
of the ingress and ejection data registers.

Two paths are excepted from timing, and the constraints give the reason
beside each:

* ``rst_ni`` of the mesh is asserted asynchronously and released through
  ``bk_rst_sync``, so only the synchronized reset is timed.
* ``coord_i`` of the router is quasi-static. The mesh ties it to constants,
  so it holds one value from power-up on and never changes while the clock
  runs. Its delays are given, but no path from it is timed in the
  router-alone layout. In the mesh it is driven by tie cells, which start no
  timed path.

``rst_ni`` of the router drives every asynchronous clear and set of the
block. In the mesh and the AXI top it comes from the second register of
``bk_rst_sync``, on the same clock tree as the router, so its delays count
from the router's reference register. It is excepted from timing in
synthesis, floorplan and placement only, because its net is one unbuffered
net to every clear until placement buffers it. The clock tree stage of the
router's layout removes the exception before its repair
(``syn/pnr/timed_reset.tcl``, for the ports that ``TIMED_RESET_PORTS`` of
``config.mk`` names), and every later stage reads the constraints that stage
writes, so repair and sign-off time recovery and removal from ``rst_ni`` at
both corners. The cells' Liberty files give the recovery and removal arcs of
the asynchronous set and reset pins.

The layout is timed for setup, hold, recovery and removal at the slow and the
fast corner (``CORNERS = WC BC``). Each design must route every net with no
router DRC violation and no negative slack of any of these checks at either
corner. Sign-off fails a design whose ``TIMED_RESET_PORTS`` has no recovery
or no removal path from such a port at either corner. It also fails a
design whose clock is not 2083 ps, one with a port other than the clock
that lacks a minimum or a maximum delay, one with a register or macro clock
pin that no clock reaches, and one whose clock tree skew over
every clock sink exceeds 80 ps at either corner, the reserve that the 100 ps
minimum on the ports toward the interface keeps for the skew between the
two blocks' trees.

.. list-table:: Layout results
   :header-rows: 1

   * - Design
     - Cells
     - Cell area (um2)
     - Utilization
     - Setup slack WC / BC (ps)
     - Hold slack WC / BC (ps)
     - Recovery and removal slack, WC / BC (ps)
     - Tree skew WC / BC (ps)
     - DRC
     - Unrouted nets
   * - ``bk_router``, FLIT_W=256
     - 54,754
     - 6,809
     - 55.4 %
     - 55 / 241
     - 28 / 11
     - 760 / 1,003 and 63 / 65, from ``rst_ni``
     - 40 / 27
     - 0
     - 0
   * - ``bk_noc``, 3x3 at FLIT_W=64
     - 177,173
     - 22,539
     - 50.1 %
     - 231 / 795
     - 45 / 9
     - 899 / 1,468 and 156 / 61, from the reset synchronizer
     - 38 / 33
     - 0
     - 0

Cells count every placed cell except fill, so they include the tap cells and
the buffers that the flow adds. In the router hold repair adds about 8,900
buffers: some 3,600 on the input ports of the links, whose minimum of 100 ps
is counted from the clock port and is shorter than the clock tree, some
2,000 on the outputs toward the interface, which they hold for 100 ps after
the reference register, and the rest between registers. The router's tree
reaches its registers after 158 to 198 ps at the slow corner (skew 40 ps).
Its worst setup path runs from the turn controller's position register to
the sideband output ``side_o``, and its worst hold path at the fast corner
between two bits of the LFSR.

Both rows come from one ``make pnr`` on a clean clone of the present RTL
and constraints, on three cores of the eight-core build machine with no
other work beside it. An earlier run with the same RTL and settings gave the same figures
in about two thirds of these times.

.. list-table:: Run times (s)
   :header-rows: 1

   * - Design
     - Layout
     - Equivalence
   * - ``bk_router``
     - 173
     - 18
   * - ``bk_noc``, 3x3
     - 376
     - 71

Synthesis takes under half a minute per design, and ``make gate-test`` and
``make gate-xreset`` take a few seconds each.
