Network interface microarchitecture
===================================

This document describes the units inside one network interface, ``bk_ni``,
and the logic that ``bk_axi_noc`` adds around the two meshes. The behavior
at the ports and registers is specified in ``ni.rst``, and the mesh itself in
``interface.rst`` and ``microarchitecture.rst``. Types, tag and register
offsets come from ``bk_axi_pkg``. Every figure below is read from the RTL at
the default parameters of ``ni.rst`` unless a measurement is named.

Unit structure
--------------

``bk_ni`` contains four units and a little glue of its own.

.. list-table::
   :header-rows: 1

   * - Unit
     - Submodules
     - Work
   * - ``bk_ni_req``
     - ``bk_ni_req_chan`` (one for AR, one for AW), ``bk_ni_req_rd``,
       ``bk_ni_req_wr``
     - Takes AR, AW and W from the master, checks the ordering rule,
       allocates slots, splits bursts into chunks, buffers write data and
       builds the request packets
   * - ``bk_ni_rob``
     - ``bk_ni_rob_pick`` (one for B, one for R), ``bk_ni_rob_rd``,
       ``bk_ni_rob_timeout``
     - Owns the slot table, takes completions from the response mesh and
       refusal echoes from the request mesh, holds read data in the reorder
       RAM, picks and delivers B and R in per-ID order, and runs the
       initiator timeouts, generations and releases
   * - ``bk_ni_tgt``
     - ``bk_ni_tgt_in``, ``bk_ni_tgt_pack``, ``bk_ni_tgt_time``
     - Takes requests from the request mesh, issues them to the tile's
       slave, stages read data, builds the response packets, and runs the
       target timeouts and isolation
   * - ``bk_ni_regs``
     -
     - The interface window, the prescaler, the dead list, the release
       pulse, the isolation state, the counters and the interrupt

The glue in ``bk_ni`` holds the master out until both meshes have opened,
arbitrates the request injection port between the read and write packet
streams, and merges the event pulses that both sides count. The RAMs of
``bk_ni_req_wr``, ``bk_ni_rob_rd`` and ``bk_ni_tgt`` are ``bk_ram``
instances (section RAMs).

``bk_axi_noc`` instantiates ``bk_rst_sync`` once for both meshes and every
interface, the request mesh and the response mesh (two ``bk_noc`` with
``MAX_LEN`` from ``ni_max_len``), one ``bk_ni`` per tile, the retirement
sequencer ``bk_retire_seq`` and the APB window decode.

Internal interfaces
-------------------

Slot and chunk numbers are ``SLOT_W`` (5) and ``CHUNK_W`` (4) bits wide
whatever the build, and counts of chunks ``CHUNK_W + 1``.

Slot table, from ``bk_ni_rob`` to ``bk_ni_req``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``slot_free[s]``
     - Slot ``s`` holds no transaction, its current generation owes no
       completion and its timeout is not waiting to be reported. Only such a
       slot may be allocated.
   * - ``slot_busy[s]``
     - Slot ``s`` holds a transaction (``live_q``). The ordering check
       compares only with busy slots.
   * - ``slot_gen[s]``
     - Current generation of slot ``s``, written into the tag of every chunk
       sent
   * - ``slot_stop[s]``
     - Slot ``s`` holds a transaction that has timed out. Both engines send
       no further chunk of it and drop its W beats.
   * - ``slot_done[s]``
     - Chunks of slot ``s`` completed so far, for the chunk pacing of a
       non-modifiable INCR burst

Allocation, sent chunks, reservations and W completion, from ``bk_ni_req``
to ``bk_ni_rob``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``alloc_valid``, ``alloc_slot``
     - One request is allocated this cycle, to the lowest free slot
   * - ``alloc_kind``, ``alloc_id``, ``alloc_dst``, ``alloc_len``,
       ``alloc_lock``
     - Read or write, the master's ID, the destination tile, ``AxLEN`` and
       ``AxLOCK`` of the allocated request
   * - ``alloc_chunks``
     - Chunks of the request, 1 to 16, and 0 for a local answer
   * - ``alloc_local``, ``alloc_local_resp``
     - The request is answered locally, with ``DECERR`` (no decode) or
       ``SLVERR`` (dead destination)
   * - ``sent_valid``, ``sent_slot``
     - A chunk's head is offered for the first time this cycle. At most one
       per cycle over both engines, so each sent chunk is reported on its
       own.
   * - ``rsv_valid``, ``rsv_ready``, ``rsv_slot``, ``rsv_chunk``
     - Valid-ready request of one reorder block for one read chunk. The read
       engine holds the request stable until it is granted. ``rsv_ready`` is
       combinational from the block records.
   * - ``rsv_active``, ``rsv_active_slot``
     - The read engine is still reserving blocks for this slot. The answer
       pick treats the slot as holding its blocks, so a read whose first
       chunk returns before its last chunk is reserved can start.
   * - ``wdone``, ``wdone_slot``
     - The last W beat of the write in this slot has been taken, kept or
       dropped. B is never offered before it.

Request packets, from ``bk_ni_req`` to the injection arbiter of ``bk_ni``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``rd_pkt_tvalid``, ``rd_pkt_tready``, ``rd_pkt_tdata``,
       ``rd_pkt_tlast``
     - AXI4-Stream of read request packets, each held whole in the read
       engine before its head is offered
   * - ``wr_pkt_tvalid``, ``wr_pkt_tready``, ``wr_pkt_tdata``,
       ``wr_pkt_tlast``
     - The same for write request packets, whose beats are held in the
       write-data buffer

Release and drain, between ``bk_ni_rob`` and ``bk_ni``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``req_inj_idle``
     - to ``bk_ni_rob``
     - No request packet is part way into the request mesh (the injection
       arbiter is not locked)
   * - ``req_paused``, ``req_disabled``, ``req_busy``
     - to ``bk_ni_rob``
     - The tile's status in the request mesh. ``req_busy`` is high while the
       tile's ingress holds a beat it has taken or an error response.
   * - ``paused_i``
     - to ``bk_ni_rob``
     - The tile is paused in either mesh, which holds the initiator timers
   * - ``req_inj_hold``
     - from ``bk_ni_rob``
     - A release is pending. The arbiter offers no new head, but finishes a
       packet that has started.
   * - ``drained``
     - from ``bk_ni_rob``
     - No transaction that sent a chunk while the tile was enabled in the
       request mesh still waits for a completion of it. Goes into
       ``idle_o.drained`` for the retirement sequencer.

Register window, between ``bk_ni_regs`` and the units:

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``tick``
     - regs, rob and tgt
     - One-cycle pulse every ``PRESCALE + 1`` cycles, from a register
   * - ``init_timeout``, ``tgt_timeout``
     - regs, rob and tgt
     - ``INIT_TIMEOUT`` and ``TGT_TIMEOUT``, 16 bits, 0 off
   * - ``dead_valid``, ``dead_list``
     - regs, req
     - The four dead-list entries, compared with the destination of the
       request being allocated
   * - ``dead_insert``, ``dead_tile``
     - rob, regs
     - One timeout reported this cycle, with its destination
   * - ``release_valid``, ``release_tile``
     - regs, rob
     - One-cycle pulse after a write of ``RELEASE``, with the tile written
   * - ``release_pending``
     - rob, regs
     - A release waits, read as ``STATE[2]``
   * - ``release_waiting``, ``release_waiting_tile``
     - rob, regs
     - The four release entries and their tiles, registers of
       ``bk_ni_rob_timeout``, from which the window decides whether a
       ``RELEASE`` write is refused
   * - ``isolate``, ``isolate_cause``
     - tgt, regs
     - One-cycle pulse when an isolation trigger first fires, with its cause
   * - ``isolated``
     - regs, tgt
     - The target is isolated, from ``ISOLATION[0]``
   * - ``events``
     - ``bk_ni``, regs
     - One pulse per counted event (``ni_events_t``)
   * - ``idle_o``
     - ``bk_ni``, regs and ``bk_retire_seq``
     - ``init_idle``, ``tgt_idle`` and ``drained`` of ``ni_idle_t``

The target takes ``paused_i`` from the response mesh only.

Event pulses, each registered in its unit before it reaches ``bk_ni``:

.. list-table::
   :header-rows: 1

   * - Event
     - Source
     - Counter
   * - ``request``
     - ``bk_ni_req``, at each allocation
     - ``REQUESTS``
   * - ``response``
     - ``bk_ni_rob``, at each B taken and each ``RLAST`` taken, one pulse per
       cycle with the rest kept in a pending count
     - ``RESPONSES``
   * - ``refusal``
     - ``bk_ni_rob`` (echo of a request) and ``bk_ni_tgt`` (echo of a
       response)
     - ``REFUSALS``
   * - ``init_timeout``
     - ``bk_ni_rob_timeout``, one per reported timeout
     - ``INIT_TIMEOUTS``
   * - ``tgt_timeout``
     - ``bk_ni_tgt``
     - ``TGT_TIMEOUTS``
   * - ``late_drop``
     - ``bk_ni_rob`` (late completion) and ``bk_ni_tgt`` (late answer of the
       slave, once per burst or B)
     - ``LATE_DROPS``
   * - ``isolated_request``
     - ``bk_ni_tgt``, per request taken in isolation
     - ``ISOLATED_REQS``

``bk_ni`` merges the refusals and late drops of both sides. When both sides
pulse in one cycle, the second pulse waits in a backlog counter of
``SLOT_W + CHUNK_W + 1`` bits and is counted in a later cycle.

Request side
------------

Channel stages
~~~~~~~~~~~~~~

Each of AR and AW passes ``bk_ni_req_chan``, in two stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Input
     - Two input registers, so that ``AxREADY`` comes from a flop at full
       rate. On the way in the destination tile is decoded, the ``DECERR``
       case found, the byte range within the 4 KB page computed (FIXED over
       one beat, WRAP over the container, INCR from the aligned address to
       the last byte, clamped to the page end) and the chunk count formed.
   * - Check (stage B)
     - The request under check. A conflict vector is formed as the request
       enters: one bit per busy slot of the same channel that entered the
       mesh and has the same ID and destination, where either request is
       non-modifiable or the two byte ranges overlap. A bit is dropped when
       its slot is freed. The request is blocked while a bit is set.

The page and byte range are computed before the check, so that the adder
stays out of the compare with every slot. The check also compares with the
request that leaves stage B in the same cycle (``order_b``), whose slot is
not busy until the next edge. A request that does not decode has no
conflicts, and a locally answered slot never blocks (``slot_mesh_q``).

Allocation
~~~~~~~~~~

One request is allocated per cycle. AR and AW alternate when both are ready
(``prefer_write_q``), and the choice is made without the free slots, which
arrive late from the slot table. The lowest free slot is taken. A read or a
write is ready only while its engine's queue has room. The read queue can
fill, because a stopped read keeps its entry until the engine reaches it. At
allocation the request is
compared with the dead list. A request that does not decode, or whose
destination is listed, is allocated as a local answer with no chunks. The
request's attributes are written into per-slot copies in ``bk_ni_req``,
which the engines read to build chunk headers.

Read engine
~~~~~~~~~~~

``bk_ni_req_rd`` queues the allocated reads in AR order (``NI_SLOTS``
entries) and works on one read at a time. For each chunk it first reserves
one reorder block, then builds the chunk's header from the slot copies and
moves it into an output register, which cuts it into ``H`` flits. A chunk of
a non-modifiable INCR burst after the first waits until ``slot_done`` equals
its index. A read leaves the engine in the first cycle its slot shows
stopped, with its remaining chunks neither reserved nor sent. A reservation
on offer in that cycle is granted at once by ``bk_ni_rob``, which records no
block for a stopped slot. A read whose slot stops while it waits in the queue
is marked in its entry (``queue_stop_q``) and leaves the queue without
becoming the current read, because its slot may meanwhile have been answered,
freed and taken again. A head not yet offered when its slot stops is
discarded.

Write engine and write-data buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bk_ni_req_wr`` takes W beats only while accepted AWs still owe beats. The
credit counts ``AxLEN + 1`` per AW handshake and one down per W beat, and is
sized for ``NI_SLOTS + 4`` bursts of 256 beats. W enters two input registers
with ``WREADY`` from a flop. The allocated writes are queued in AW order, and
the current write moves its beats into the write-data buffer.

The buffer holds ``W_BLOCKS`` blocks of 16 beats, each beat the data and its
strobes (``DATA_W + DATA_W/8`` bits), filled and sent in ring order. A block
closes at its 16th beat or at the burst's last beat, and records its slot,
chunk and last beat. Beats of a locally answered or stopped write are taken
and dropped. A dropped beat abandons a partly filled block, which the next
write fills again from its first beat. A closed block whose slot has stopped
is skipped and freed.

The send side loads the header of the oldest closed block into an output
register. Header flits come from that register and beats from the buffer,
which is read one beat ahead as the current flit leaves, so its output
register holds the flit on offer. The block is freed with the read of its
last beat. ``wdone`` pulses at the burst's last beat, kept or dropped.

Head arbitration
~~~~~~~~~~~~~~~~

A new head of either engine is offered only after a grant that alternates
between the engines, so at most one chunk counts as sent per cycle. A chunk
counts as sent in the cycle its head is first offered on its engine's stream,
which can be before the injection arbiter passes it to the mesh. Once
offered, a head stays on offer until its packet has left.

The injection arbiter in ``bk_ni`` alternates between read and write
packets at packet boundaries and keeps its source from the first offered
flit to the tail, so an offer is never withdrawn and packets never
interleave. While a release is pending it offers no new head.

Latency
~~~~~~~

Counted from the RTL, with the slot table free and the injection port idle:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Read
     - Write (AW allocated before its last W beat)
   * - t
     - AR handshake
     - Last W beat taken
   * - t+1
     - Request moves into stage B, conflict vector written
     - Beat stored, block closed
   * - t+2
     - Allocation
     - Block loaded into the output register
   * - t+3
     - Engine holds the read, block reserved, header loaded
     - Head offered to the request mesh
   * - t+4
     - Head offered to the request mesh
     -

Response side
-------------

Slot table
~~~~~~~~~~

``bk_ni_rob`` holds one entry per slot. The generation, owed counts and
timers are kept in ``bk_ni_rob_timeout``.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``live_q``
     - The slot holds a transaction
   * - ``kind_q``, ``id_q``, ``dst_q``, ``len_q``, ``lock_q``
     - Read or write, ID, destination, ``AxLEN`` and ``AxLOCK``
   * - ``local_q``, ``local_resp_q``
     - Answered locally, with that response
   * - ``total_q``, ``sent_q``, ``done_q``, ``rsv_q``
     - Chunks of the burst, sent, completed and holding a reorder block
   * - ``open_q``
     - The head or the refusal echo of the read's first chunk has arrived as
       its own
   * - ``resp_q``
     - Merged ``BRESP`` of the completed write chunks, starting at
       ``EXOKAY`` for an exclusive access and ``OKAY`` otherwise
   * - ``timed_out_q``
     - The transaction has timed out
   * - ``picked_q``
     - The answer has been picked for delivery
   * - ``dep_q[s]``
     - One bit per slot holding an older answer of the same channel and ID
   * - ``wdone_q``
     - The write's last W beat has been taken
   * - ``early_q``
     - A chunk was sent while the tile was enabled in the request mesh
   * - ``gen_q``
     - Current generation
   * - ``owed_q[g]``, ``owed_dst_q[g]``
     - Completions still owed to generation ``g``, and the destination they
       are owed from
   * - ``timer_q``
     - Ticks since the last progress
   * - ``report_q``
     - A timeout waits to be reported to the dead list and the counter

Each of the ``ROB_BLOCKS`` reorder blocks has a record: valid, the slot and
chunk it holds, the beats arrived and a refused bit.

Completion intake
~~~~~~~~~~~~~~~~~

Refusal echoes from the request mesh's error channel are always taken, and
take priority over the response mesh's ejection port, whose ``tready`` falls
while an echo is offered. An echo or a response head is the slot's own when
the slot is live, has not timed out and the tag's generation is the slot's
(case CE2). Every other arrival is late and lowers ``owed_q`` of its tag's
generation. A chunk completes at an own write response, an own echo, or the
tail flit of an own read-data packet (case PICK-1). The beats of an own read
packet are written into the chunk's block at ``{block, beat}``, with
``EXOKAY`` turned into ``OKAY`` unless the read is exclusive. An echo of a
read chunk marks its block refused.

Reservation
~~~~~~~~~~~

A reservation takes the lowest free block and records the slot and chunk. A
reservation for a slot that has timed out is granted at once and recorded
nowhere, because the delivery may already have passed the chunk and waiting
for a block could outlast the slot.

Answer pick
~~~~~~~~~~~

A slot is a candidate when it is live, not yet picked, has no ``dep_q`` bit
set and is ready:

* a write is ready once its last W beat has been taken and it is local,
  timed out or has every chunk completed;
* a read is ready when it is local or timed out, or when the head of its
  first chunk has arrived and every chunk holds a block or the read engine
  is still reserving for it.

``dep_q`` is written at allocation with every live slot of the same channel
and ID, and a bit is cleared when its slot is freed. The pick runs in three
stages, for B and for R each in its own ``bk_ni_rob_pick``:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Candidates
     - ``cand`` is formed from the slot table and registered (``cand_q``)
   * - Pick
     - Round robin over ``cand_q``, first above the last pick, without the
       slot picked in the previous cycle (``mask_q``) and, for R, the slot in
       delivery (``busy``). The pick is held in the pick register until the
       delivery stage takes it, and sets ``picked_q``.
   * - Delivery
     - B is offered from the pick register, with ID and response registered
       at the pick. R is streamed by ``bk_ni_rob_rd``.

The pick register loads while it is empty or being taken, so for R the next
answer is picked while the previous burst is still being delivered.

The bypasses below keep a slot from waiting a cycle for a state that the
table has not yet written, or from being taken twice:

.. list-table::
   :header-rows: 1

   * - Bypass
     - Where
     - Case
   * - Same-cycle free
     - ``dep_q`` at allocation
     - A slot freed in the allocation cycle is not recorded as older.
       Without it a ``dep_q`` bit outlives its slot and the ID hangs.
   * - Leaving stage B
     - ``order_b`` of ``bk_ni_req_chan``
     - The request allocated in this cycle counts as a conflict for the one
       entering stage B
   * - Reservation in progress
     - ``rsv_active`` in the read ready
     - A read whose first chunk returned before its last block was reserved
       starts
   * - W done at allocation
     - ``wdone_q`` at allocation
     - The last W beat can arrive in the allocation cycle
   * - Stale candidate
     - ``mask_q`` of ``bk_ni_rob_pick``
     - ``cand_q`` of the slot picked last cycle is one cycle stale
   * - Completion over timeout
     - progress in ``bk_ni_rob_timeout``
     - A completion and a timeout of one slot in one cycle: the completion
       is taken and the timeout waits

R start and delivery
~~~~~~~~~~~~~~~~~~~~

A read starts toward the master as soon as it is picked, which can be at the
head of its first chunk. ``bk_ni_rob_rd`` then issues one beat per cycle once
the beat is available: data whose flit is in the block, or a zero beat with
the local response, ``DECERR`` for a refused chunk or ``SLVERR`` for a chunk
of a timed-out read that has no data. The RAM is read at the issue and the
beat leaves from an output register, so ``RVALID`` can fall between beats
when the data lags. A block is freed at the handshake of its chunk's last
beat, and the slot at ``RLAST``. A timed-out read can start at once even
while a chunk has no block, because such beats need no data (case CE3).

Latency
~~~~~~~

Counted from the RTL, from the response head taken at the ejection port in
cycle t: ``open_q`` or ``done_q`` is written at t+1, the candidate is
registered and picked at t+2, B is offered at t+3, and the first R beat is
issued at t+3 and offered at t+4.

Timeouts, dead list and release
-------------------------------

Each slot's timer counts ticks while the tile is paused in neither mesh and
the slot waits (live, not local, not timed out, chunks outstanding). It
restarts at allocation, at a chunk sent, at an own completion, and in every
cycle in which an own read packet of the slot is in the intake, so a timeout
never meets a chunk half written. The slot times out at the first counted
tick with the timer at ``INIT_TIMEOUT`` and no progress in that cycle.

At the timeout the sent chunks that have not completed are owed to the
current generation, with the slot's destination, and the generation flips.
The slot is stopped, and its answer is offered through the per-ID order. The
timeout is reported one per cycle, lowest slot first, as a dead-list insert
and a counted event, and the slot stays out of allocation until it is
reported. The dead list in ``bk_ni_regs`` enters a destination in the lowest
empty entry unless it is listed, and sets the overflow bit when all four
entries are taken.

A write of ``RELEASE`` is kept in one of four pending entries, and a tile
already pending is not entered twice, so the write joins that entry. The
pending releases are applied together, clearing every owed count whose
destination they name, once the release condition has held for three cycles
in a row::

   release_safe = req_inj_idle && !req_paused && !req_err_valid && !req_busy

The three cycles cover the ingress registers between an accepted head and its
refusal (case CE1). ``req_busy`` covers a head that the ingress holds for
longer, while its local input port has no credit, whose refusal could
otherwise come after the release (case CE4).

``bk_ni_regs`` refuses a ``RELEASE`` write of a tile that is not pending
while all four entries are taken. It decides in the first access cycle, from
``release_waiting`` and ``release_waiting_tile`` and the written tile, and
registers the decision as ``PSLVERR``. A refused write sends no
``release_valid`` pulse and is counted in ``RELEASE_REFUSALS``. The entries
seen in the first access cycle already hold the previous write's release,
because the APB setup cycle separates two accesses. Between the decision and
the pulse an entry can only be freed, so an accepted release always finds
room, which ``a_release_room`` checks in both units. A write decided as
refused stays refused even when the entries are applied in its wait state.

Target
------

Intake
~~~~~~

``bk_ni_tgt_in`` takes request packets in three states.

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - ``INTAKE_HEAD``
     - The first header flit is taken only with a free slot, or in
       isolation with room in the isolation answer queue (two entries). At
       the last header flit the request takes the lowest free slot, or
       enters the queue in isolation.
   * - ``INTAKE_DATA``
     - Write beats go into a two-entry W queue toward the slave, only while
       this write is the oldest that still owes W beats. Entering isolation
       here stops the write and moves to ``INTAKE_DROP``.
   * - ``INTAKE_DROP``
     - The rest of the packet is taken and dropped

A stopped write whose burst has started toward the slave is completed with
beats whose strobes and data are zero, as ``WREADY`` allows. Its beats still
queued behind the one on offer are cleared to zero as well, and the beat on
offer stays as it is. As isolation begins, the queued beats of the burst on
offer that follow the offered beat are also cleared, even when the packet of
that write has already been taken in full, and the slot of that write is
reported to the slot table. Every queued beat of the burst on offer belongs
to the write at the port. Beats of a later burst keep their data unless that
write is stopped.

Each entry of the W queue also holds the slot of its write, so the handshake
of a beat with ``WLAST`` names the slot whose last W beat the slave has taken.

Slots
~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid_q``, ``write_q``
     - The slot holds a request, and its channel
   * - ``older_q[s]``
     - Age matrix row: the slots that were valid when ``s`` was taken
   * - ``tag_q``, ``src_q``, ``id_q``, ``beats_q``, ``attr_q``
     - The request's tag, source tile, master ID, beats minus one and AXI4
       attributes
   * - ``issued_q``
     - AR or AW has been loaded toward the slave
   * - ``has_block_q``, ``block_q``
     - The read holds a staging block, and which
   * - ``rcount_q``
     - R beats received
   * - ``done_q``
     - The slave's last R beat or B has arrived
   * - ``due_q``
     - An answer waits for the packetizer
   * - ``answered_q``
     - The answer has been handed to the packetizer
   * - ``timed_out_q``
     - The slot has timed out
   * - ``taken_q``, ``w_taken_q``
     - The slave has taken the AR or AW, and the chunk's last W beat (set at
       intake for a read). The slot's timer runs once both are set.
   * - ``keep_q``
     - Beats of the answer that carry slave data, the rest ``SLVERR``
   * - ``bresp_q``
     - ``BRESP`` to send
   * - ``w_done_q``, ``w_zero_q``
     - The W burst has been passed on, and its remaining beats go with zero
       strobes
   * - ``w_cleared_q``
     - Isolation cleared queued beats of the burst at the W port as it began

A slot is freed once the slave has answered and its answer has been handed
over, in whichever order.

Issue and staging blocks
~~~~~~~~~~~~~~~~~~~~~~~~

AR and AW are issued independently, each to the oldest unissued slot of its
channel by the age matrix, from registers. An AR is issued only with a free
staging block, which it reserves at the issue. A read that timed out in
isolation before its issue still goes to the slave, without a block. The staging RAM holds
``TGT_READ_BLOCKS`` blocks of 16 beats of data and ``RRESP``.

Answer matching
~~~~~~~~~~~~~~~

``RREADY`` and ``BREADY`` are tied high, because every outstanding read holds
a staging block or has been answered. R and B are registered once, then
given to the oldest issued slot of the channel and extended ID that has not
received its last beat or B, whether it has been answered or not. An R beat
is written into the slot's block unless the slot has timed out. A B is
kept as the slot's ``BRESP`` unless ``w_zero_q`` or ``w_cleared_q`` is set,
in which case the write is answered ``SLVERR``, because bytes of it never
reached the slave. A write whose offered beat is its last has nothing
cleared and keeps the slave's answer. Both marks are reset when the slot is
taken again. A late answer to a timed-out slot completes the slot and is
counted as a late drop.
A last R beat and a B can both be late in one cycle, so the late drops pass
through a backlog counter and leave as one event per cycle. Each timed-out
slot drops one answer, so the backlog never exceeds ``TGT_SLOTS``.

Packetizer
~~~~~~~~~~

``bk_ni_tgt_pack`` picks one due answer at a packet boundary: round robin
among reads and among writes, the head of the isolation queue taking part as
one more requester of its class, and the two classes alternating. When the
generator is idle the header flit is formed and pushed in the pick cycle.
Beats up to ``keep_q`` are read from the staging RAM, which adds one stage in
front of a two-entry output FIFO, and the later beats are ``SLVERR`` with
zero data. The block is released with the read of the packet's last beat.

Latency
~~~~~~~

Counted from the RTL: AR or AW is valid at the slave two cycles after the
last header flit is taken (the slot is written, then the issue register). The
response head is offered three cycles after the slave's last R beat or B
(the answer register, the slot's ``due_q``, then the FIFO).

Timeout and isolation
~~~~~~~~~~~~~~~~~~~~~

A slot's timer runs once the slave has taken its request, which
``bk_ni_tgt`` records in ``taken_q`` and ``w_taken_q``. The AR and AW
handshakes are named by the issue registers' slot (``ar_held_q``,
``aw_held_q``) and the handshake of the last W beat by the slot held in the W
queue. The started bit of a slot is the AND of the two registered bits, so
the timer counts from the cycle after the later handshake. A request that
waits for a slot, a staging block, older requests or a ``READY`` has a timer
that is not running.

``bk_ni_tgt_time`` keeps one 16-bit tick counter per slot. A counter runs
while its slot has started or the target is isolated, counts ticks while the
tile is not paused in the response mesh and holds at ``TGT_TIMEOUT``. A
counter that does not run is held at zero, so it also restarts from zero a
slot that isolation counted but whose request the slave had not taken when
isolation ended. A slot times out when its counter runs and has reached the
limit while the slot waits for the slave (not timed out, not done, no answer
due or given, no answer this cycle), one slot per cycle. At the timeout the
beats received so far are kept and the answer becomes due.

Isolation runs every counter, so a slot whose request the slave has not
taken counts from the first cycle of isolation and is answered by its own
timeout. A slot that the slave takes during isolation keeps that count.

Three stall timers count ticks while AR, AW or W is held against a valid
transfer, and clear when the transfer is taken or withdrawn.

.. list-table::
   :header-rows: 1

   * - Cause
     - Trigger
   * - ``ISO_AWREADY``
     - AW held for ``TGT_TIMEOUT`` ticks
   * - ``ISO_WREADY``
     - W held for ``TGT_TIMEOUT`` ticks
   * - ``ISO_ARREADY``
     - AR held for ``TGT_TIMEOUT`` ticks
   * - ``ISO_FULL``
     - Every slot taken, the oldest slot timed out and a head waiting

A slot can no longer time out before its handshake outside isolation, so a
timeout never isolates by itself. A slave that takes requests and never
answers fills the table behind its timed-out slots and isolates with
``ISO_FULL``.

The first trigger is reported once as ``isolate`` with its cause, and
``bk_ni_regs`` holds the state until software writes ``ISOLATION``.

Registers
---------

``bk_ni_regs`` answers every access in its second access cycle from
registers, which gives one wait state. A write takes effect in that cycle.
The prescaler restarts its count when it reaches ``PRESCALE``, so a smaller
value written mid-period ends the period at once. A counter written in the
cycle of an event restarts from that event, and an interrupt status bit set in
the cycle of its clear stays set. ``irq_o`` is registered.

RAMs
----

``bk_ram`` has one write and one registered read port. A read of the word
written at the same edge returns the old word. Up to 4,096 bits it is built
from flops. Above that it is tiled from the 1R1W register files of the ASAP7
PDK, whose simulation models are in ``rtl/asap7``. The one-port RAMs are not
used, because a read and a write of one bank in one cycle would need a stall.
The 128-word register file is not used either: its abstract puts the supply
straps on M4 24 nm from the data pins, and a layout with ten of them kept
over 1,200 spacing violations at those pins.

.. list-table::
   :header-rows: 1

   * - ``DEPTH``
     - Macro
     - Tiling
   * - up to 32
     - ``fakeregfile_32x46`` (32 words of 46 bits)
     - ``ceil(WIDTH/46)`` macros side by side
   * - above 32
     - ``fakeregfile_64x64``
     - ``ceil(WIDTH/64)`` macros per row, ``ceil(DEPTH/64)`` rows

Unused columns are written with zero, and the read data of a row is selected
by the row of the last read, kept in a register. The macros hold their output
between reads, so no holding register follows them. Note that the macro
build's output is unknown after reset until the first read, while the flop
build's reads zero.

.. list-table:: RAMs of one interface at the default parameters
   :header-rows: 1

   * - RAM
     - ``WIDTH`` x ``DEPTH``
     - Macros
     - Bits used of the macros' bits
   * - Reorder RAM (``bk_ni_rob_rd``)
     - 258 x 256 (``DATA_W + 2``, ``ROB_BLOCKS * 16``)
     - 20 ``fakeregfile_64x64``, 5 per row, 4 rows
     - 66,048 of 81,920
   * - Write-data buffer (``bk_ni_req_wr``)
     - 288 x 32 (``DATA_W + DATA_W/8``, ``W_BLOCKS * 16``)
     - 7 ``fakeregfile_32x46``
     - 9,216 of 10,304
   * - Target staging (``bk_ni_tgt``)
     - 258 x 64 (``DATA_W + 2``, ``TGT_READ_BLOCKS * 16``)
     - 5 ``fakeregfile_64x64``
     - 16,512 of 20,480

One interface therefore holds 32 macros, and the default 12x8 block 3,072. At
``DATA_W`` 64 and ``FLIT_W`` 72, the width of most tests, the write-data
buffer (72 x 32) is built from flops, the reorder RAM (66 x 256) from eight
``fakeregfile_64x64`` and the staging RAM (66 x 64) from two.

Retirement sequencer
--------------------

``bk_retire_seq`` samples ``retire_req_i`` in the first cycle after reset as
the boot set, which both meshes see as their request two cycles later. It
then runs one retirement at a time, lowest tile index first.

.. list-table::
   :header-rows: 1

   * - State
     - Work
     - Leaves when
   * - ``SEQ_BOOT``
     - Marks the boot set served, and acknowledges each of its tiles once
       both meshes acknowledge it
     - Both meshes have opened
   * - ``SEQ_IDLE``
     - Takes the lowest pending request, raises it on the request mesh and
       records the request mesh's disabled set
     - A request is pending
   * - ``SEQ_REQ_MESH``
     - Waits for the request mesh
     - The request mesh acknowledges the tile
   * - ``SEQ_DRAIN``
     - Marks each newly disabled tile whose interface reads ``drained`` and
       ``tgt_idle``. A tile seen idle stays so, because every ingress now
       refuses packets to and from it.
     - No tile is paused in the request mesh and every newly disabled tile
       has been seen idle. Then raises the request on the response mesh.
   * - ``SEQ_RSP_MESH``
     - Waits for the response mesh
     - The response mesh acknowledges the tile
   * - ``SEQ_ACK``
     - Raises ``retire_ack_o`` of the tile
     - In the next cycle

Requests and acknowledges are held until reset. Without ``RUNTIME_RETIRE`` no
request is pending after boot.

Assertions
----------

Every unit carries concurrent assertions. Comparisons with the previous
cycle use registered copies instead of ``$past``, as in the mesh.

.. list-table::
   :header-rows: 1

   * - Unit
     - Assertion groups
   * - ``bk_ni``
     - Nothing accepted before both meshes open, injection stable until its
       handshake and never switching source inside a packet, read and write
       packet streams held, known injection control, no head offered while a
       release waits, event backlog bound
   * - ``bk_ni_req``
     - One allocation per cycle and only of a free slot, chunk count in
       range, one new head per cycle, no chunk of a stopped or idle slot,
       tag, source and generation of every sent head
   * - ``bk_ni_req_chan``
     - Request stable until ``AxREADY``, input register bound, allocation
       only of a valid unblocked request, no reserved burst type, FIXED,
       WRAP and exclusive bursts of at most 16 beats, INCR within 4 KB, WRAP
       lengths
   * - ``bk_ni_req_rd``
     - Packet stable until taken, reservation stable until granted and only
       for a busy slot, chunk in range, queue bound, no head of a stopped
       slot, read packet length, no reservation, chunk or head for a read
       whose slot has been idle since its allocation, no queued read freed
       without a stop
   * - ``bk_ni_req_wr``
     - Packet stable, packet length against its header, header beats against
       the block, ``WLAST`` on the burst's last beat, no W beat without an
       accepted AW, credit and queue bounds, blocks in use, no buffer read
       and write of one word in one cycle, no head of a stopped slot, W
       stable until ``WREADY``
   * - ``bk_ni_rob``
     - Allocation of a free slot with the right chunk count, sent chunk and
       reservation only for a live slot that needs one, reservation stable,
       echo codes, tag slot in range and of the right kind, an own read chunk
       has a block, write responses of one flit, read packet length, B stable,
       a read answered only with every chunk complete or timed out, blocks
       held only by live reads, slot counts in order, no live slot that owes
       in its own generation
   * - ``bk_ni_rob_pick``
     - One-hot pick, only of a candidate, no take without a held pick
   * - ``bk_ni_rob_rd``
     - R stable until taken, one block per chunk, no block for a local read,
       the slot in delivery never picked again
   * - ``bk_ni_rob_timeout``
     - Room for every release that arrives, a late completion only where
       one is owed, a timeout only of a waiting slot and never over owed
       completions
   * - ``bk_ni_tgt``
     - AR and AW stable, ``RREADY`` high with a read outstanding, an answer
       only after the slave's last beat or B or a timeout, kept beats within
       the block, staging block count, age order, one pick of a due slot, an
       owner for every R and B, ``RLAST`` and beat count, a timeout outside
       isolation only of a slot whose request the slave has taken, each
       handshake once and only for a live slot, late drop backlog bound,
       isolation queue room, no staging read and write of one word in one
       cycle, ``SLVERR`` at the pick of a write with cleared beats
   * - ``bk_ni_tgt_in``
     - W stable, write packet length against its burst, W in AW order, head
       for this tile, packet end after the header of a read, a slot for every
       request taken, no strobes after the offered beat of a burst under way
       as isolation begins, one slot for the queued beats of the burst at
       the port
   * - ``bk_ni_tgt_pack``
     - Response stable until taken, FIFO room, one grant per pick, kept
       beats within the chunk
   * - ``bk_ni_tgt_time``
     - One timeout per cycle, none while off, isolation with a cause
   * - ``bk_ni_regs``
     - APB4 handshake: ``PENABLE`` with ``PSEL``, setup then access, request
       held, ``PREADY`` only in an access, exactly one wait state,
       ``PSLVERR`` with ``PREADY``, a ``RELEASE`` write refused exactly when
       four other releases waited in its first access cycle, and no release
       pulse into a full queue
   * - ``bk_ram``
     - Known enables, addresses within ``DEPTH``
   * - ``bk_retire_seq``
     - Equal disabled sets when idle or acknowledging, one retirement at a
       time, the response mesh asked only after the request mesh
       acknowledged and the interfaces drained, acknowledge after both
       meshes, requests and acknowledges held, known state
   * - ``bk_axi_noc``
     - One interface window selected, read mux on the interface that
       answers, APB transfer held, error answer of an unmapped window

``bk_retire_seq`` also carries cover points of each step, and ``bk_ni`` and
``bk_axi_noc`` cover a contended injection port, a counted event backlog and
the three APB window outcomes.

Differences from the slot pipeline model
----------------------------------------

The cycle model of the slot pipelines (``ni_pick.m``, described in the
protocol models' README) keeps the rule of the specification for the answer
pick: it makes no pick while a delivery is busy, and it makes a read ready at
the tail of its first chunk. The RTL differs. It picks the next R answer while
the previous burst is still being delivered, and keeps the slot in delivery
and the slot picked in the previous cycle out of the pick with the masks
``busy`` and ``mask_q``. It also makes a read ready at the head of its first
chunk and lets each beat leave once its data flit is written. The model of
this RTL variant is in ``dv/protocol`` as the configuration ``ni_pick_rtl``,
and ``ni_pick_rtl_nomask`` removes ``mask_q`` and must fail with a slot
picked twice.

The other simplifications of that model still apply to the RTL: only slot 0
times out, the model picks the lowest eligible slot where the RTL picks by
round robin, its first chunk is sent in the allocation cycle where the RTL
offers the first head two cycles after allocation, and it lets a write response be
taken while a read-data packet is part way in, which the ejection stream of
the RTL does not allow.

Measured latency
----------------

``axi_perf_latency`` (``make test``) on 4x4 at ``DATA_W`` 64 and ``FLIT_W``
72 measured, as the worst of 12 transactions, 4 cycles from the AR handshake
or last W beat to the head offered, 3 from the head ejected to AR or AW at
the slave, 3 from the slave's last R beat or B to the response head offered,
and 4 from the response head ejected to the first R beat or B, against a
bound of 4. The target-side figure includes the second header flit of that
width.

Timing and layout
-----------------

The network interface is laid out twice: alone at its default parameters
(``syn/pnr/bk_ni``), and inside the AXI top at 2x2 with ``DATA_W`` 64 and
``FLIT_W`` 72 (``syn/pnr/bk_axi_noc_2x2``). Both are built for one clock of
480 MHz (2083 ps) at the slow corner and timed for setup, hold, recovery and
removal at the slow and the fast corner (``CORNERS = WC BC``), with the clock
uncertainty of the mesh (50 ps for setup, 20 ps for hold). Synthesis reads
the same constraints.

Both layouts count every port delay from the arrival of the clock at one
register of the block's own tree (``-reference_pin`` of the constraints),
because every neighbour hangs on a balanced tree like it. The reference is
the boot flag ``req_opened_q`` in ``bk_ni`` and the second stage of the
reset synchronizer in ``bk_axi_noc``. Its arrival is taken at each corner
with that corner's tree, so the fast corner is never judged against the
slow tree. Before the tree is built, the reference register sees the ideal
clock, and synthesis, which times with ideal clocks, reads the reference as
the clock edge itself. Counted from the ideal clock edge instead, the
minimum would leave hold at the register files short by the whole tree. A
virtual clock cannot stand in for the reference either: one latency judges
the fast corner against the slow tree, and the layout's timer takes separate
``-min`` and ``-max`` latencies as the early and the late side of every
check at both corners.

.. list-table:: Port budgets (ps, from the reference register)
   :header-rows: 1

   * - Ports
     - Input maximum
     - Input minimum
     - Output maximum
     - Output minimum
   * - ``bk_ni`` AXI and APB ports, ``irq_o``, ``idle_o``, ``coord_i`` and
       ``rst_ni``
     - 800
     - 100
     - 800
     - -100
   * - ``bk_ni`` ports that face a router (``req_*`` and ``rsp_*``
       injection, ejection and error ports, ``req_status_i``,
       ``rsp_status_i``)
     - 700
     - 100
     - 983
     - -100
   * - Every port of ``bk_axi_noc`` but the clock (AXI, APB, harvest and
       retirement)
     - 800
     - 100
     - 800
     - -100

The tile logic keeps 800 ps of the period on each side of the AXI and APB
ports, as on the tile ports of the mesh. The ports that face a router split
the period with the router's tile port, whose constraints count from a
register of the router's own tree in the same way. The sender's output
maximum and the receiver's input maximum add up to one period, and the
sender's output minimum is minus the receiver's input minimum:

.. list-table:: Split of the period between router and interface (ps)
   :header-rows: 1

   * - Direction
     - Sender's share
     - Receiver's share
   * - Router to interface
     - 700
     - 1383
   * - Interface to router
     - 1100
     - 983

The router's outputs leave registers, and its share holds the chain of hold
buffers that keeps them for the 100 ps minimum. The interface's longest
paths from the router run from the error-response and ejection inputs into
the reorder buffer and its time-out, and its injection flit and ready
signals pass multiplexers after its registers. The only path through the
interface from one mesh to the other, ``req_err_valid_i`` to
``rsp_ej_tready_o``, gets the difference of the two launches (400 ps). The
100 ps minimum is the neighbour's register (20 ps) and a reserve of 80 ps
for the skew between trees. Sign-off fails a layout whose tree skew over
every clock sink, the register files' clock pins included, exceeds 80 ps at
either corner. The tree builder of the interface and of the AXI top is
asked for 50 ps, because it holds its limit against the late latencies
alone and stops balancing once they meet it, which at 80 ps left the
register files some 45 ps ahead of the registers. Inside the AXI top the links between routers and interfaces
need no port budget, because they are timed in place.

Two paths are excepted from timing, and the constraints give the reason
beside each:

* ``coord_i`` of ``bk_ni`` is quasi-static. The AXI top ties it to
  constants, so it holds one value from power-up on and never changes while
  the clock runs.
* ``rst_ni`` of ``bk_axi_noc`` is asserted asynchronously and released
  through ``bk_rst_sync``, as in the mesh.

``rst_ni`` of ``bk_ni`` drives every asynchronous clear of the interface. In
the AXI top it comes from the second register of the reset synchronizer, on
the same tree, so its delays count from the reference register like those of
the other ports. It is excepted from timing in synthesis, floorplan and
placement only, because its net is one unbuffered net to every clear until
placement buffers it. The clock tree stage removes the exception before its
repair (``TIMED_RESET_PORTS`` in ``config.mk``), so repair and sign-off time
recovery and removal from ``rst_ni`` at both corners, and sign-off fails the
layout if it finds no such path at either corner. In the AXI top every clear
hangs on the second register of a reset synchronizer, the top's or a
mesh's, and recovery and removal are timed from there.

The register files are placed by the flow's macro placer with a halo of
5 um, because every data pin of these macros lies on M4 along one edge.
Their write-data pins have a hold time of 50 ps, and routing can take a few
picoseconds from the short paths into them. The AXI top's layout therefore
repairs hold to a margin of 20 ps before routing (``HOLD_SLACK_MARGIN``).

The APB decode of the AXI top runs combinationally from ``paddr_i`` to
``pready_o``, ``pslverr_o`` and ``prdata_o``, and the tile budgets on both
sides leave it 433 ps. Its pins are kept together in one group before the
pins are placed (``syn/pnr/bk_axi_noc_2x2/pins.tcl``), because a wire
across the die between scattered pins takes a large part of that.
