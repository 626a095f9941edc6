Network interface specification
===============================

``bk_axi_noc`` gives every tile of a Bukavu-NoC mesh an AXI4 slave port, where
the tile's master issues reads and writes to any tile, and an AXI4 master port,
where the tile's own slave receives the requests of every master. Between them
lie two ``bk_noc`` meshes of the same size and fault set: the request mesh
carries requests from initiator to target and the response mesh carries the
answers back. Each tile has one network interface, ``bk_ni``, which turns AXI4
requests into packets, answers its master in AXI4 order although the meshes
reorder packets, and recovers from targets that never answer.

Requests and responses travel on separate meshes because a wormhole mesh
without virtual channels cannot carry both without a message-dependent
deadlock. Every initiator reserves the room for its answers before it sends a
request, so the response mesh always drains, and a target takes requests as
fast as its own slave allows.

This document states what you see at the ports and registers of
``bk_axi_noc``. The mesh itself is specified in the interface specification
(``doc/interface.rst``), which holds for both meshes.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``COLS``, ``ROWS``, ``FIFO_DEPTH``, ``BEAD_MIGRATION``, ``RUNTIME_RETIRE``
     - as ``bk_noc``
     - 12, 8, 4, 1, 1
     - The same value for both meshes
   * - ``DATA_W``
     - 32, 64, 128, 256
     - 256
     - AXI4 data width
   * - ``FLIT_W``
     - ``DATA_W + DATA_W/8`` to 512, at least 64
     - 288
     - Flit width of both meshes
   * - ``ADDR_W``
     - 32 to 64
     - 40
     - AXI4 address width
   * - ``ID_W``
     - 1 to 8
     - 6
     - ID width of the slave ports. The master ports carry ``ID_W + 8``.
   * - ``TILE_SHIFT``
     - 12 to ``ADDR_W - 8``
     - 28
     - Size of one tile's address range (``2^TILE_SHIFT`` bytes)
   * - ``NI_SLOTS``
     - 4 to 32
     - 16
     - Outstanding transactions per initiator, reads and writes together
   * - ``ROB_BLOCKS``
     - 2 to 32
     - 16
     - Read-data blocks of 16 beats per initiator
   * - ``TGT_SLOTS``
     - 2 to 32
     - 16
     - Outstanding requests per target
   * - ``W_BLOCKS``
     - 2 to 8
     - 2
     - Write-data blocks of 16 beats per initiator
   * - ``TGT_READ_BLOCKS``
     - 2 to 16
     - 4
     - Read staging blocks of 16 beats per target

Both meshes are built with ``MAX_LEN`` equal to the longest request packet,
``H + 16`` flits, where ``H`` is the number of request header flits (section
Packets): 17 at the default, 18 at ``FLIT_W`` 72.

Ports
-----

Every per-tile port is a packed array indexed by the tile index
``t = y*COLS + x``.

.. list-table::
   :header-rows: 1

   * - Port group
     - Per
     - Description
   * - ``clk_i``, ``rst_ni``
     - block
     - One clock, active-low asynchronous reset, as ``bk_noc``.
   * - ``s_aw*``, ``s_w*``, ``s_b*``, ``s_ar*``, ``s_r*``
     - tile
     - AXI4 slave port toward the tile's master: every AXI4 signal with
       ``ID_W`` IDs, ``AxLOCK``, ``AxCACHE``, ``AxPROT``, ``AxQOS`` and
       ``AxREGION``. No user signals.
   * - ``m_aw*``, ``m_w*``, ``m_b*``, ``m_ar*``, ``m_r*``
     - tile
     - AXI4 master port toward the tile's slave, the same signals with IDs of
       ``ID_W + 8`` bits.
   * - ``harvest_i``
     - tile
     - Fuse bit, to both meshes.
   * - ``retire_req_i``, ``retire_ack_o``
     - tile
     - Retirement request and acknowledge, level, as ``bk_noc`` (section
       Boot and retirement).
   * - ``irq_o``
     - tile
     - Level interrupt of the tile's interface (section Registers).
   * - ``paddr_i`` (22 bits), ``psel_i``, ``penable_i``, ``pwrite_i``,
       ``pwdata_i``, ``pstrb_i``, ``pprot_i``, ``prdata_o``, ``pready_o``,
       ``pslverr_o``
     - block
     - APB4 port to both meshes' windows and every interface window.

Address map
-----------

Tile ``(x, y)`` owns the ``2^TILE_SHIFT`` bytes whose address bits
``[TILE_SHIFT +: 4]`` are ``x`` and ``[TILE_SHIFT+4 +: 4]`` are ``y``. An
address with any bit above ``TILE_SHIFT + 7`` set, or with ``x >= COLS`` or
``y >= ROWS``, does not decode. AXI4 bursts never cross 4 KB, so a burst never
spans two tiles. The target's slave sees the full address as the master gave
it, with the chunk address rule of section Chunks.

Chunks
------

A request travels as one or more chunks of at most 16 beats. An INCR burst of
``L`` beats (1 to 256) is split into ``ceil(L/16)`` chunks, chunk ``k`` holding
beats ``16k`` to ``16k + 15`` counted from the first beat of the burst, so a
burst has at most 16 chunks. Chunk 0 keeps the master's address. Chunk ``k >
0`` starts at the address of beat ``16k``, which is the master's address
aligned down to ``2^AxSIZE`` plus ``16k * 2^AxSIZE``. FIXED and WRAP bursts
(at most 16 beats in AXI4) and exclusive accesses (``AxLOCK`` high, at most 16
beats) travel as one chunk.

The target issues each chunk to its slave as an AXI4 burst of its own, with
``AxLEN`` one less than the chunk's beats and ``AxSIZE``, ``AxBURST``,
``AxLOCK``, ``AxCACHE``, ``AxPROT``, ``AxQOS`` and ``AxREGION`` as the master
gave them. Its ID is ``{y, x, ID}``: the source tile's row and column in the
top 8 bits and the master's ID below, so that the slave's per-ID order and its
exclusive monitor see each master's thread.

Packets
-------

Every packet begins with the 32-bit mesh header of the interface
specification (section Header). The interface writes its transaction tag into
the header's ``cls`` and ``reserved`` fields, so the header alone names the
chunk, also in a refusal echo, which returns only the header.

.. list-table::
   :header-rows: 1

   * - Header bits
     - Tag field
     - Meaning
   * - 16
     - ``kind``
     - 0 read, 1 write
   * - 26:25 and 19:17
     - ``slot``
     - The initiator's slot, bits 4:3 and 2:0
   * - 30:27
     - ``chunk``
     - Chunk index within the burst
   * - 31
     - ``gen``
     - The slot's generation when the chunk was sent

A request packet has ``H`` header flits, where ``H = ceil(129 / FLIT_W)`` (1 at
``FLIT_W`` 129 and above, 2 from 65 to 128, 3 at 64). Bits 31:0 of the first
flit are the mesh header, and the 97 bits above it, continuing into the next
flits from bit 0, are ``req_attr_t`` of ``bk_axi_pkg``: address (64 bits,
zero-extended), master ID (8 bits), chunk beats minus one (4), ``AxSIZE``,
``AxBURST``, ``AxLOCK``, ``AxCACHE``, ``AxPROT``, ``AxQOS`` and ``AxREGION``.
A write request adds one flit per beat, data in bits ``DATA_W-1:0`` and the
beat's strobes in the ``DATA_W/8`` bits above.

A read-data packet is one header flit and one flit per beat of the chunk, data
in bits ``DATA_W-1:0`` and the beat's ``RRESP`` in the two bits above. A write
response packet is one flit with ``BRESP`` in bits 33:32. Unused bits are
zero.

A packet is offered to a mesh only when every flit of it is held in the
interface, so no worm in a mesh ever waits for an AXI4 handshake.

Initiator
---------

Acceptance
~~~~~~~~~~

The interface takes AW and AR requests, and W beats in AW order. It takes a W
beat only for an AW that it has accepted. A request handshake only fills the
channel's input stages, which hold three requests (two input registers and the
ordering check), so a request can be taken before it has a slot. A request
needs a free slot (below) to go further, and a read also needs, for each chunk
before the chunk is sent, a free read-data block. A write chunk is sent once
its last W beat is held in one of the ``W_BLOCKS`` write-data blocks, and the
block is freed as its packet leaves. Reads and writes are sent by separate
engines, so a write whose W beats the master holds back never delays a read
(the master may, for example, wait for a read's data before it writes).

A request waits at its channel while an older transaction of the same channel
that still holds its slot has the same ID and the same destination tile, and
either of the two is non-modifiable (``AxCACHE[1]`` low) or their byte ranges
overlap. The byte range of an INCR burst runs from its address aligned down to
``2^AxSIZE`` to the last byte of its last beat, of a WRAP burst over its whole
wrap container, and of a FIXED burst over one beat. Requests with other IDs,
and modifiable requests to disjoint ranges, go ahead.

The chunks of a modifiable INCR burst are sent back to back. A non-modifiable
INCR burst longer than 16 beats sends each chunk after the previous chunk has
completed.

Slots
~~~~~

Every accepted request takes one of ``NI_SLOTS`` slots, the lowest free one.
A slot has a generation bit and, for each generation, a count of the
completions that are still owed to it. A slot is free when it holds no
transaction and its current generation owes nothing.

A chunk counts as sent when its request engine first offers its head flit,
which then enters the request mesh without being withdrawn, and from then on it gets exactly one completion: its response packet,
the request mesh's refusal echo (``ERR_DST_DISABLED`` or ``ERR_SRC_DISABLED``),
or the target's timeout answer, which is an ordinary response packet with
``SLVERR``. A completion belongs to the slot's transaction only when the slot
holds a transaction that has not timed out and the tag generation is the
slot's current one. Every other completion is late: it lowers the owed count
of its tag's generation and is dropped. Matching on the generation alone is
not enough, because a slot that has timed out twice is back at its first
generation while a completion of the first transaction can still come (section
Protocol model, case CE2).

Local answers
~~~~~~~~~~~~~

A request whose address does not decode is answered ``DECERR``, and a request
to a destination on the dead list (section Timeouts) is answered ``SLVERR``,
without entering a mesh. Such a request still takes a slot, uses no read-data
block and is answered through the same per-ID order, so it never overtakes an
older answer of its ID. A locally answered write takes all its W beats and
drops them. A locally answered read returns ``AxLEN + 1`` beats of zero data
with that response and ``RLAST`` on the last.

Answers
~~~~~~~

Answers to the master leave, for each ID, in the order in which the requests
were accepted, separately for reads and for writes. Answers of different IDs
leave in any order. A read burst's beats leave consecutively, in beat order,
with ``RLAST`` on the last, and no beat of another burst comes between them.
``RVALID`` may fall between beats of one burst while a beat is still on its
way, also within a chunk, because a read starts toward the master as soon as
the head of its first chunk has arrived. A write's B is never offered before
the master's last W beat of that write has been taken, also for a locally
answered or timed-out write.

``RRESP`` of each beat is the slave's, ``DECERR`` for every beat of a refused
chunk, and ``SLVERR`` with zero data for every beat of a chunk that the target
or the initiator timed out. ``BRESP`` is the worst response of the write's
chunks, ``DECERR`` over ``SLVERR`` over ``OKAY``. ``EXOKAY`` is returned only
for an exclusive access, which is one chunk, when its slave returns it.

Timeouts
~~~~~~~~

The prescaler ticks once every ``PRESCALE + 1`` cycles. A transaction that
is not yet complete, whether or not it has sent a chunk, times out when
``INIT_TIMEOUT`` ticks pass without progress, where progress is its allocation, a chunk sent
or a completion taken. ``INIT_TIMEOUT`` 0 turns the timeout off. The count
holds while the tile is paused in either mesh, because an epoch can stop a
mesh for thousands of cycles. A transaction times out no earlier than
``INIT_TIMEOUT * (PRESCALE + 1)`` cycles after its last progress and no later
than ``(INIT_TIMEOUT + 1) * (PRESCALE + 1) + 4`` cycles after it, not counting
paused cycles. Around a pause the bounds can be off by one tick period,
because a tick that falls in a paused cycle is not counted.

A timed-out transaction sends no further chunk and is answered in its ID
order: a write with ``BRESP`` ``SLVERR``, a read with the data of its chunks
that have completed and ``SLVERR`` with zero data for every other beat. A
timed-out read may start toward the master at once, ahead of chunks that never
got a read-data block (case CE3). Its slot moves to its other generation,
which owes the chunks sent but not completed (a chunk never sent owes
nothing), and its destination enters the dead list. The ``INIT_TIMEOUTS``
counter and the interrupt status record it.

The dead list holds four destinations. A destination already listed is not
entered twice. When the list is full a further destination is not entered
and the overflow bit is set. New requests to a listed destination are
answered ``SLVERR`` locally. Software clears an entry with ``DEAD_CLEAR``.
The completions owed by a destination are forgotten only by ``RELEASE``, which
you may write only once the destination is disabled in both meshes, because a
retired tile's completions can no longer arrive. The release waits, shown as
``STATE[2]``, until no refusal of a chunk to that destination can still come:
no packet is part way into the request mesh, the tile's request-mesh ingress
is not paused and not busy (it holds no beat that it has not yet forwarded
or refused and no error response, bit ``busy`` of the mesh's tile status),
and no refusal echo is waiting, for three cycles in a row. Meanwhile the
interface offers no request packet (case CE1). Without the ``busy`` condition
a head that the ingress holds while its local input port has no credit could
be refused after the release, and its echo could later be taken for a newer
transaction of the same slot (case CE4). A slot whose
current generation owes completions stays out of use until they arrive or are
released. A release is only needed for a destination that can lose
completions, such as a target that never answers while its own timeout is
off. You may also release any destination on the interface of a tile that is
itself disabled in both meshes, because answers to it can no longer arrive.
Up to four releases of different destinations wait at once. A release of a
destination that already waits joins that release. A release of another
destination written while four wait ends with ``pslverr_o``, changes no
state and is counted in ``RELEASE_REFUSALS``, so you should read
``STATE[2]`` first or write it again after an error.

Target
------

Requests arrive on the request mesh's ejection port and are taken in arrival
order into ``TGT_SLOTS`` slots. With no free slot the target stops taking
requests, which backs them up into the request mesh. AR and AW are issued
independently. W beats are offered in AW order, streamed from the request
packet, without waiting for ``AWREADY``, and ``WLAST`` marks the chunk's last
beat. An AR is issued only once a free staging block is reserved for it, so
``RREADY`` stays high.

A slave answer belongs to the oldest outstanding slot of its ID and channel,
because an AXI4 slave answers one ID in order. R beats of different IDs may
interleave. A read chunk's response packet is offered once its last beat is
in its staging block, and the block is freed as the packet leaves. A B answer
leaves as a one-flit packet. Read-data packets and B packets share the
response mesh's injection port by round robin at packet boundaries. The ready
read-data packets of different slots also take turns by round robin, and so
do the ready B packets, so a ready packet waits for at most ``TGT_SLOTS - 1``
packets of its own kind from other slots. Refusal
echoes of the target's own answers (the initiator has been disabled) are
counted and dropped.

Target timeout
~~~~~~~~~~~~~~

A slot's target timer starts when the slave takes its request: at the
``AR`` handshake for a read, and for a write at the later of the ``AW``
handshake and the handshake of the chunk's last W beat. A slot whose slave has
not completed its answer (the beat with ``RLAST``, or B) ``TGT_TIMEOUT``
ticks after its timer started is answered ``SLVERR`` toward the initiator: a
write with a B packet, a read with a full read-data packet in which the beats
already received keep their data and response and the others are ``SLVERR``
with zero data. The slot stays in use until the slave answers, and that late
answer is taken and dropped. A slave answer always pairs with the oldest
outstanding slot of its channel and extended ID, answered or not, so the
slave's own order decides which request an answer belongs to.
``TGT_TIMEOUT`` 0 turns the timeout and isolation off, so a slave that stops
answering then holds its requests in the request mesh and any epoch in its
drain. The count holds while the tile is paused in the response mesh. The
bounds of the initiator timer apply with ``TGT_TIMEOUT`` in place of
``INIT_TIMEOUT``. A request that waits inside the target (behind a full
table, for a staging block, behind older requests, or for ``AWREADY``,
``WREADY`` or ``ARREADY``) does not count toward its timeout, so a healthy
slave whose answers take less than ``TGT_TIMEOUT`` ticks is never answered
``SLVERR``, however long its requests queue. That wait is bounded by the
isolation triggers below.

The target enters isolation when its slave holds ``AWREADY``, ``WREADY`` or
``ARREADY`` low against a valid transfer for ``TGT_TIMEOUT`` ticks, or when no
slot is free and the oldest slot has timed out. In isolation every further request is answered ``SLVERR``
without a slot and without reaching the slave, while the slots taken before
are answered by their own timeout and never a second time (in isolation the
timer of a slot whose request the slave has not taken runs as well, from the
first cycle of isolation, and returns to zero when isolation ends, to
start again at the handshake; a slot whose request the slave took during
isolation keeps the count that isolation started, so it can time out less than
``TGT_TIMEOUT`` ticks after its handshake),
the rest of a write packet that was being streamed is taken and dropped, and a
W burst already started toward the slave is completed with beats whose
``WSTRB`` is zero, when the slave takes them. Only the beat already offered
when isolation begins keeps its data, because AXI4 does not allow it to
change. A write of which a beat reached the slave with its strobes cleared in
this way is answered ``SLVERR``, whatever the slave answers. So the request
mesh keeps
draining, and a retirement of the tile can finish. The ``ISOLATION`` register
shows the state and its cause, and a write to it ends isolation.

Boot and retirement
-------------------

Both meshes take the same fuses and retirement requests at the end of reset,
form the same regions and open together. A tile whose ``retire_req_i`` is high
at the end of reset is acknowledged when both meshes acknowledge it.

Afterwards the top runs one retirement at a time, lowest tile index first:

1. It raises the tile's request on the request mesh and waits for that mesh's
   acknowledge. The tile and every tile that formation disables with it are
   now disabled there, so requests to them are refused (answered ``DECERR``)
   and their own requests are refused at their ingress.
2. It waits until the epoch has ended at every tile and the interface of
   every newly disabled tile has drained: its target has answered every
   request it took, and no chunk that its initiator sent while the tile was
   still enabled in the request mesh is owed a completion (chunks of
   transactions that have timed out are not counted). Chunks sent later are
   refused at the tile's own ingress, so a master that keeps issuing
   requests cannot hold the retirement off (case RETIRE-1).
3. It raises the request on the response mesh and waits for its acknowledge.
   Both meshes have then seen the same faults, so their disabled sets are
   equal, which an assertion checks.
4. It raises the tile's ``retire_ack_o``.

A graceful retirement loses no transaction and needs no timeout. A disabled
tile's interface keeps taking packets from both meshes, and its master's new
requests are refused by the request mesh and answered ``DECERR``.

Registers
---------

APB4 accesses use ``paddr_i[21:20]`` to select a window. An NI window access
completes with one wait state. A mesh window access behaves as in the
interface specification.

.. list-table::
   :header-rows: 1

   * - ``paddr_i[21:20]``
     - Window
   * - 0
     - Request mesh, ``paddr_i[19:0]`` as the mesh's own map
   * - 1
     - Response mesh, likewise
   * - 2
     - Interface of tile ``x = paddr_i[13:10]``, ``y = paddr_i[17:14]``,
       offset ``paddr_i[9:0]``, with ``paddr_i[19:18]`` zero, otherwise the
       access ends with ``pslverr_o``. A tile outside the mesh ends the access
       with ``pslverr_o``.
   * - 3
     - Unmapped, ``pslverr_o``

Interface window (offsets in ``bk_axi_pkg``). Any other offset ends the access
with ``pslverr_o``. Writes take all four bytes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``BUILD``
     - RO
     - build
     - [5:0] ``NI_SLOTS``, [11:6] ``ROB_BLOCKS``, [17:12] ``TGT_SLOTS``,
       [21:18] ``W_BLOCKS``, [26:22] ``TGT_READ_BLOCKS``, [30:27] ``ID_W``
   * - 0x004
     - ``INIT_TIMEOUT``
     - RW
     - 0
     - [15:0] initiator timeout in ticks, 0 off
   * - 0x008
     - ``TGT_TIMEOUT``
     - RW
     - 0
     - [15:0] target timeout in ticks, 0 off, isolation included
   * - 0x00C
     - ``PRESCALE``
     - RW
     - 0
     - [15:0] cycles per tick minus one
   * - 0x010
     - ``DEAD``
     - RO
     - 0
     - Entry ``i`` in bits ``[8i+7:8i]`` as ``{y, x}``
   * - 0x014
     - ``DEAD_CLEAR``
     - RW
     - 0
     - Read: [3:0] entry valid, [4] overflow. Write: a one in bit ``i`` of
       [3:0] clears entry ``i``, a one in [4] clears the overflow.
   * - 0x018
     - ``RELEASE``
     - WO
     - 0
     - Write ``{y, x}`` in [7:0]: forget the completions owed by that
       destination. Reads 0. A write of a new destination while four
       releases wait ends with ``pslverr_o`` (section Timeouts).
   * - 0x01C
     - ``ISOLATION``
     - RW
     - 0
     - Read: [0] isolated, [3:1] cause (1 ``AWREADY``, 2 ``WREADY``, 3
       ``ARREADY``, 4 full table). Write a one to [0]: end isolation.
   * - 0x020
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] initiator timeout, [1] target timeout, [2] isolation entered, [3]
       dead list overflow, [4] late completion or late slave answer dropped
       (an event that ``LATE_DROPS`` counts)
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - One enable per status bit. ``irq_o`` is high while a status bit and
       its enable are both one.
   * - 0x028
     - ``STATE``
     - RO
     - 0xB
     - [0] initiator idle (no slot holds a transaction), [1] target idle
       (every request taken has been answered), [2] a release is waiting,
       [3] drained (no chunk sent while the tile was enabled in the request
       mesh is owed a completion, and chunks of transactions that have timed
       out are not counted)
   * - 0x040
     - ``REQUESTS``
     - RW
     - 0
     - AW and AR requests accepted from the master, counted as each takes its
       slot
   * - 0x044
     - ``RESPONSES``
     - RW
     - 0
     - B answers and R bursts (at ``RLAST``) given to the master
   * - 0x048
     - ``REFUSALS``
     - RW
     - 0
     - Refusal echoes taken from either mesh
   * - 0x04C
     - ``INIT_TIMEOUTS``
     - RW
     - 0
     - Initiator transactions timed out
   * - 0x050
     - ``TGT_TIMEOUTS``
     - RW
     - 0
     - Target slots timed out
   * - 0x054
     - ``LATE_DROPS``
     - RW
     - 0
     - Late completions dropped by the initiator and late slave answers
       dropped by the target
   * - 0x058
     - ``ISOLATED_REQS``
     - RW
     - 0
     - Request packets (chunks) answered ``SLVERR`` in isolation without a
       slot
   * - 0x05C
     - ``RELEASE_REFUSALS``
     - RW
     - 0
     - ``RELEASE`` writes refused with ``pslverr_o`` because four other
       releases were waiting

Counters are 32 bits, wrap, and are cleared by any write.

Reset
-----

The block has one clock domain and one reset. While ``rst_ni`` is low and
until both meshes have finished boot, no AXI4 slave port accepts a request or
a W beat (``AWREADY``, ``WREADY`` and ``ARREADY`` low), no answer is offered
(``BVALID``, ``RVALID`` low) and no master port offers a transfer. The tile's
master and slave must be reset with the block, as AXI4 gives both ends of an
interface one reset. An APB access in the first cycle after reset completes
as in the interface specification.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - Shared resource
     - Outcome
   * - Answers of one ID and channel
     - In request acceptance order.
   * - Answers of different IDs, or of reads and writes
     - Order free.
   * - Two requests of one ID and channel to one destination, overlapping or
       non-modifiable
     - The younger waits until the older has been answered.
   * - Slave answers of one extended ID
     - Taken by the oldest outstanding slot of that ID and channel.
   * - Request injection, reads against writes
     - Round robin at packet boundaries.
   * - Response injection, read data against B
     - Round robin at packet boundaries.
   * - Slot allocation, AW against AR in one cycle
     - Round robin.
   * - A completion and a timeout of one slot in one cycle
     - The completion is taken and the timeout waits.
   * - A counter written in the cycle of its event
     - The write clears it and the event counts after it, so it reads 1.
   * - An ``IRQ_STATUS`` bit written with a one in the cycle of its event
     - It stays set.
   * - An ``ISOLATION`` write that ends isolation in the cycle of a trigger
     - The target stays isolated.
   * - ``DEAD_CLEAR`` in the cycle of a new dead-list entry
     - The clear acts first, then the destination is entered. An overflow in
       the cycle of a write that clears the overflow bit leaves it set.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Latency at zero load, each crossing
     - At most 4 cycles from the AR handshake, or the chunk's last W beat, to
       its head flit offered; from the head ejected to AR or AW at the slave;
       from the chunk's last R beat, or B, at the slave to the response head
       offered; from the response head ejected to the first R beat or B at the
       master.
   * - One initiator to one target, 16-beat INCR, 4 IDs, no other load
     - At least 0.85 beats per cycle, for reads and for writes. At
       ``FLIT_W`` 64 a write chunk needs three header flits, so the request
       link carries at most 16/19 = 0.842 write beats per cycle.
   * - Retirement at 40 % load
     - At most 8,000 cycles from request to acknowledge, with no transaction
       lost and no timeout

Protocol model
--------------

The ordering, completion and timeout rules above were model-checked in Murphi
before their RTL was written (``make model``, outside ``make ci``; the models,
their sizes and what each leaves out are described in
``dv/protocol/README.rst``). A message model of one initiator, two targets and
a mesh that reorders, a cycle model of the initiator's slot-state pipelines
and a model of the retirement over the two meshes found the faults below in
the first rules. Each is fixed in this document and kept as a directed case in
``dv/protocol/counterexamples.rst``.

.. list-table::
   :header-rows: 1

   * - Case
     - Fault in the first rules
     - Rule now
   * - CE1
     - A refusal echo still in the error channel when software released its
       destination found nothing owed, and after one more timeout would have
       been taken by a newer transaction.
     - The release waits until no refusal can still come (section Timeouts).
   * - CE2
     - A slot that timed out twice was back at its first generation and took
       a late completion of its first transaction as its own.
     - A completion is the slot's own only while the slot holds a live
       transaction that has not timed out (section Slots).
   * - CE3
     - A read that timed out before it got a read-data block could never start
       toward the master, and a younger read of its ID waited behind it for
       ever.
     - A timed-out or locally answered read starts at once (section
       Timeouts).
   * - CE4
     - A head held in the request mesh's ingress register, out of sight of
       the interface, was refused after the release of its destination, and
       its echo could later be taken by a newer transaction of its slot.
     - The release also waits until the mesh's ``busy`` bit of the tile is
       low (section Timeouts).
   * - PICK-1
     - With the slot written at the head flit of a completion, a read's
       chunk counted as complete before its data was in the reorder block.
     - A read chunk completes at its last flit, and the slot does not time
       out between head and tail.
   * - RETIRE-1
     - The retirement waited for the retiring tile's initiator to hold no
       transaction, which its own master could prevent for ever by issuing
       requests that are refused one after another.
     - The retirement waits only for chunks sent while the tile was enabled
       (section Boot and retirement).

The writer of the model also had to decide where the rules were silent: a
request whose ``READY`` never comes is answered too, by its timeout in
isolation; the slots taken before isolation are answered by their own
timeouts only; a slave answer pairs with the oldest outstanding slot of its ID
whether or not that slot was already answered; and an initiator timeout owes
only the chunks that were sent.

