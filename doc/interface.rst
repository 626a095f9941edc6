Interface specification
=======================

Bukavu-NoC connects ``COLS x ROWS`` tiles through a 2D mesh of five-port
wormhole routers without virtual channels. Each tile injects packets through an
AXI4-Stream slave port and receives packets through an AXI4-Stream master port.
A packet is a worm of 1 to ``MAX_LEN`` flits of ``FLIT_W`` bits. Its first
flit (the head) carries the header in its low 32 bits. The network delivers
every accepted packet exactly once, with its flits in order and never
interleaved with another packet on one port. Packets may overtake each other,
also between one source and one destination, because routing is adaptive.

This document states what you see at the ports of ``bk_noc`` and of one
``bk_router``. It is the reference for the testbench and the reference model.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``COLS``
     - 2 to 16
     - 12
     - Mesh columns (``x``, 0 at the west edge)
   * - ``ROWS``
     - 2 to 16
     - 8
     - Mesh rows (``y``, 0 at the south edge, north is larger ``y``)
   * - ``FLIT_W``
     - 64 to 512
     - 256
     - Flit and stream data width in bits
   * - ``FIFO_DEPTH``
     - 2 to 16
     - 4
     - Input FIFO entries per router port
   * - ``MAX_LEN``
     - 16 to 31
     - 16
     - Longest packet in flits, head included
   * - ``RUNTIME_RETIRE``
     - 0 or 1
     - 1
     - Retirement while the block runs (section Retirement). With 0,
       ``retire_req_i`` is sampled at the end of reset only.
   * - ``BEAD_MIGRATION``
     - 0 or 1
     - 1
     - Beads move under traffic. With 0 they stay where each formation
       places them.
   * - ``BEAD_REQUEST_HOLD``
     - 0 to 1024
     - 256
     - Cycles a request for a bead must stand before the move starts
   * - ``BEAD_REST``
     - 0 to 1024
     - 256
     - Cycles a bead starts no move after it arrives at a node or aborts a
       move
   * - ``BEAD_FENCE_LIMIT``
     - 0 to 1024
     - 1024
     - Cycles after which a move that has not committed (the feeding
       neighbor's ack and the drain of its turn) is abandoned. A limit of 1
       acts as 2, and 0 never abandons.

Tile ``t`` sits at ``x = t % COLS``, ``y = t / COLS``. Every per-tile port of
``bk_noc`` is a packed array indexed by ``t``.

Ports of bk_noc
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - The only clock.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset. Deassertion is synchronized inside.
   * - ``inj_tvalid_i``, ``inj_tready_o``, ``inj_tlast_i``
     - in, out, in
     - per tile
     - Injection AXI4-Stream handshake and packet end.
   * - ``inj_tdata_i``
     - in
     - per tile x ``FLIT_W``
     - Injection data. The first beat of a packet is the head.
   * - ``ej_tvalid_o``, ``ej_tready_i``, ``ej_tlast_o``
     - out, in, out
     - per tile
     - Ejection AXI4-Stream handshake and packet end.
   * - ``ej_tdata_o``
     - out
     - per tile x ``FLIT_W``
     - Ejection data. The first beat of a packet is the head.
   * - ``err_valid_o``, ``err_ready_i``
     - out, in
     - per tile
     - Error response handshake.
   * - ``err_data_o``
     - out
     - per tile x 35
     - ``err_resp_t``: error code and the header as received.
   * - ``harvest_i``
     - in
     - per tile
     - Fuse bit. The tile is disabled when it is high at the end of reset.
   * - ``retire_req_i``
     - in
     - per tile
     - Retirement request, level. Hold it high until ``retire_ack_o`` rises.
   * - ``retire_ack_o``
     - out
     - per tile
     - Retirement acknowledge, level, low until reset once raised.
   * - ``tile_status_o``
     - out
     - per tile x 3
     - ``tile_status_t``, all three bits from registers. Bit 0 ``disabled``:
       the tile is disabled in this mesh (harvested, retired, sacrificed or
       absorbed), the state that the ``STATUS`` register of its router window
       shows. Bit 1 ``paused``: the tile's ingress is closed by boot or by an
       epoch. The cycles in which they change are given in sections Reset and
       Retirement. Bit 2 ``busy``: the ingress holds a beat that it has taken
       from the tile and not yet passed to the router or dropped, or an error
       response that the tile has not yet taken. ``busy`` is high in exactly
       the cycles in which this holds, from the cycle after the beat's
       handshake on the injection port, so a refusal of a packet whose beats
       the ingress has taken can still come only while ``busy`` is high.
   * - ``paddr_i``
     - in
     - 20
     - APB4 address.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 controls.
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes and protection (ignored).
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 read data, ready and error.

Header
------

The header is ``head_t`` in bits 31:0 of the head flit. Bits ``FLIT_W-1:32``
of the head flit and every bit of the other flits are payload and are carried
unchanged.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``dst.x``
     - Destination column
   * - 7:4
     - ``dst.y``
     - Destination row
   * - 11:8
     - ``src.x``
     - Source column, written by the network
   * - 15:12
     - ``src.y``
     - Source row, written by the network
   * - 19:16
     - ``cls``
     - Traffic class, carried unchanged
   * - 24:20
     - ``len``
     - Packet length in flits, head included, 1 to ``MAX_LEN``
   * - 31:25
     - ``reserved``
     - Carried unchanged

Injection
---------

The ingress of each tile registers the head beat before it checks it, so
``inj_tready_o`` never depends on ``inj_tdata_i`` in the same cycle. A beat is
transferred in a cycle where ``inj_tvalid_i`` and ``inj_tready_o`` are both
high. The first beat after reset, and the first beat after each ``tlast``, is a
head. ``inj_tready_o`` is low during reset and boot.

The header's ``len`` field is authoritative. The ingress checks each head in
the following order and refuses the packet with the first code that applies.

.. list-table::
   :header-rows: 1

   * - Condition
     - Code
   * - The source tile is disabled
     - ``ERR_SRC_DISABLED`` (3)
   * - ``len`` is 0 or above ``MAX_LEN``
     - ``ERR_LEN_INVALID`` (4)
   * - ``dst.x >= COLS`` or ``dst.y >= ROWS``
     - ``ERR_DST_OUTSIDE`` (1)
   * - The destination tile is disabled
     - ``ERR_DST_DISABLED`` (2)

A refused packet is accepted from the stream in full, through the beat with
``tlast``, and dropped. It is answered with exactly one error response.

An accepted packet enters the network with ``src`` replaced by the
coordinates of the injecting tile. The worm ends at beat ``len`` or at the
beat with ``tlast``, whichever comes first.

* ``tlast`` on beat ``len``: the normal case.
* ``tlast`` on beat ``k < len``: the worm has ``k`` flits and beat ``k`` is its
  tail. One error response with ``ERR_LEN_MISMATCH`` (5) follows.
* No ``tlast`` by beat ``len``: beat ``len`` is the tail. The beats after it,
  through the beat with ``tlast``, are accepted and dropped. One error
  response with ``ERR_LEN_MISMATCH`` follows.

So no worm in the network is longer than ``MAX_LEN`` flits. The header
delivered at the destination keeps the ``len`` field as injected, so on a
length mismatch it differs from the number of delivered flits.

A head whose beat has been accepted but which has not yet entered the network
is held while the ingress is closed, and it is checked against the node state
in force when the ingress opens again.

A packet may pause between beats. The ingress forwards beats as they arrive.
A paused packet holds the links that its worm has reserved, so tiles should
send each packet without gaps.

Ejection
--------

Each packet addressed to a tile leaves on its ejection port as consecutive
beats: the head first, the tail with ``ej_tlast_o`` high. Beats of different
packets never interleave on one port. Packets from different sources, and
packets from one source, arrive in any order. ``ej_tdata_o`` and
``ej_tlast_o`` are stable while ``ej_tvalid_o`` is high and ``ej_tready_i`` is
low. A tile that holds ``ej_tready_i`` low backs its packets up into the
network and can stall other traffic that shares their links.

A tile must accept ejected packets, and finish a packet it has started to
inject, without waiting for a new packet to be injected. A tile that answers
requests must be able to take the next request while its response waits to be
injected. Retirement drains the network with injection paused, so a tile that
breaks this rule can hold a retirement forever.

Error responses
---------------

``err_data_o`` is ``err_resp_t``: bits 31:0 are the header of the refused or
mismatched packet as it arrived at the ingress (before ``src`` is replaced),
bits 34:32 are the code.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 1
     - ``ERR_DST_OUTSIDE``
     - Destination outside the mesh, packet dropped
   * - 2
     - ``ERR_DST_DISABLED``
     - Destination disabled, packet dropped
   * - 3
     - ``ERR_SRC_DISABLED``
     - The injecting tile is disabled, packet dropped
   * - 4
     - ``ERR_LEN_INVALID``
     - ``len`` is 0 or above ``MAX_LEN``, packet dropped
   * - 5
     - ``ERR_LEN_MISMATCH``
     - ``tlast`` disagreed with ``len``, packet delivered as described above

Error responses of one tile come in the order of the packets that caused them.
The channel holds one response. When another response falls due while it is
full, the ingress accepts at most one further beat and then holds
``inj_tready_o`` low until the tile takes the waiting response. The one beat
comes from the registered ``inj_tready_o``, which is decided a cycle before the
head that needs the response is checked. ``err_data_o`` is stable while ``err_valid_o`` is high and
``err_ready_i`` is low.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - Shared resource
     - Outcome
   * - One router output requested by several heads in one cycle
     - One is granted by a round-robin arbiter per output, in which the local
       input yields to mesh inputs. A mesh input that keeps requesting one
       output is granted within four grants of that output to other inputs.
       The local input that keeps requesting one output waits at most 32
       cycles in which the output is free and granted to another input, and
       is then granted within four more grants of that output to other
       inputs, so within 36 in all. Grants made while the head still waits
       behind the tail of its input's previous worm are not counted.
   * - A waiting head and the output it has chosen
     - The head keeps its output while that output is legal and not locked
       by another worm. When another worm holds it, the head chooses again
       among its legal outputs: unlocked outputs first, then the one with more
       credits, then the tie-break bit. A head that has waited 8 cycles keeps
       its output while it stays legal, locked or not, so the bounds of the
       row above apply from then on.
   * - A router output and its next worm
     - A new worm can be granted an output in the cycle the previous worm's
       tail leaves, with no idle cycle.
   * - One ejection port, packets from several inputs
     - Order free. Each packet is contiguous.
   * - Packets of one source to one destination
     - Order free.
   * - Error responses of one tile
     - In packet order.
   * - APB accesses
     - One at a time, as APB4 requires. A read after a write to the same
       register returns the written value.

Latency and throughput
----------------------

A hop takes three cycles: route and allocation, switch traversal into the link
register, and link traversal into the next input FIFO. With no other traffic a
head accepted by the ingress in cycle ``c`` is offered on the destination's
ejection port (``ej_tvalid_o`` high) in cycle ``c + 5 + 3h``, where ``h`` is
the number of router-to-router hops, and each following flit of a gapless
packet one cycle after the one before it. At ``FIFO_DEPTH`` 4 a link carries
back-to-back 4-flit worms at one flit per cycle. At ``FIFO_DEPTH`` 2 it
carries half of that.

Away from fault regions routing is minimal. Each hop moves the head closer
to its destination, and among the productive directions that the turn
restrictions allow, an output that no other worm holds is preferred, and
among those the one with more free downstream buffer space. Around fault
regions packets follow the detour table of "Routing around fault regions"
(section Routing). The turn restrictions (beads) start at the ends of each
column segment, which in a mesh without faults permits the east-to-south turn
only in row 0 and the east-to-north turn only in the top row, so a packet
bound south-east or north-east first travels vertically. The beads then move
under traffic toward the rows where packets wait to turn, one row per move.
A move permits its new turn four cycles after the bead's node decides on it
at the earliest, and later while a head that could still need the turn it
forbids is waiting or a worm holds that turn. Only heads that have waited
with every legal output held ask for a turn. A request must stand for
``BEAD_REQUEST_HOLD`` cycles before a move starts, a bead rests for
``BEAD_REST`` cycles after it moves, and a move that has not committed
within ``BEAD_FENCE_LIMIT`` cycles is abandoned, with the turn exported again
and the bead in place. Built with ``BEAD_MIGRATION`` at 0, ``bk_noc`` keeps
the beads at their initial positions.

Throughput is the peak accepted throughput of a load sweep: every tile
injects 4-flit packets to uniformly drawn destinations with a Bernoulli
process, and the offered load rises until the accepted throughput falls
behind it. The default build (12x8, 256 bits, ``FIFO_DEPTH`` 4) must accept
0.30 flits per node per cycle without faults, and 0.20 flits per enabled tile
per cycle with ten harvested tiles.

Reset
-----

The block has one clock domain and one reset. Asserting ``rst_ni`` resets the
whole block at once. Its deassertion reaches the logic two clock edges later
through a synchronizer. AXI4-Stream gives both ends of a stream one reset, so
the tile side of every injection, ejection and error port must be reset
together with the block: a beat offered before the reset, or a packet begun
before it, must not be offered again after it.

.. list-table::
   :header-rows: 1

   * - Port
     - During reset and boot
     - First cycles after ``rst_ni`` rises
   * - ``inj_tready_o``
     - Low
     - Low until boot ends
   * - ``ej_tvalid_o``
     - Low
     - Low until a packet arrives
   * - ``err_valid_o``
     - Low
     - Low until a packet is refused
   * - ``retire_ack_o``
     - Low
     - Rises one cycle before the tile's ``inj_tready_o`` at the end of boot
       for a tile whose ``retire_req_i`` was high at the end of reset
   * - ``tile_status_o``
     - ``paused`` high, ``disabled`` and ``busy`` low until the fault set is
       sampled
     - ``disabled`` is high from the fourth rising edge of ``clk_i`` after
       ``rst_ni`` rises for a tile whose ``harvest_i`` or ``retire_req_i`` is
       high at the end of reset. ``paused`` falls in the cycle in which
       ``inj_tready_o`` rises at the end of boot.
   * - ``pready_o``, ``prdata_o``, ``pslverr_o``
     - Low
     - An access started in the first cycle after ``rst_ni`` rises is
       extended by wait states until the synchronized reset releases, then
       completes normally.
   * - ``harvest_i``, ``retire_req_i``
     - Sampled once
     - Sampled in the first cycle after the synchronized reset releases. A
       tile whose fuse or request is then high stays disabled until the next
       reset. With ``RUNTIME_RETIRE`` 1 a request that rises later retires
       the tile in an epoch (section Retirement).

During boot the block forms its fault regions from the tiles whose
``harvest_i`` or ``retire_req_i`` was high at the end of reset. The epoch
register shows the phases in turn: boot, then formation and cut once or twice,
classification, join and cut, then extension, map and resume. Formation
disables further tiles by the rules of ``routing.rst``, the cut phase gives up
one side of a region that cuts the mesh in two, and the join phase with the
cut after it joins a west-edge region with the regions on one side. When a
join disables tiles, the phases from formation to the cut after the join
repeat. A disabled tile refuses its own packets with
``ERR_SRC_DISABLED``, every ingress refuses packets addressed to it with
``ERR_DST_DISABLED``, and the disabled map used for that check is in force
from the end of boot. With ``D = (ROWS-1) + (COLS-1)`` and
``W = ceil(COLS*ROWS/32)`` the epoch register reads the run phase at most
``6*COLS*ROWS + 45*(2*D + 4) + W*(2*D + 3)`` cycles after ``rst_ni`` rises
(2,493 cycles at the default size), plus ``6*COLS*ROWS + 35*(2*D + 4)`` for
each join round that disables tiles, as soon as the root has sent the resume
command. The bound allows two formation and cut pairs per round, each pass
ending within four polls of ``2*D + 4`` cycles after its last change, and the
pass bounds of the Region phases section of the microarchitecture document.
There are fewer join rounds than twice the number of regions. The command
then travels one router a cycle, so a tile's boot ends, its ingress opens and
its ``retire_ack_o`` rises (if it was requested) within ``D + 2`` cycles after
the epoch register first reads the run phase. No beat is accepted while the
epoch register reads the boot phase.

A command that the root sends as it enters a phase in cycle ``E``, the first
cycle in which the epoch register holds that phase, reaches the router of tile
``(x, y)`` in cycle ``E + x + y``, and the router takes the phase in the next
cycle. The resume command leaves in the first cycle of the run phase. With
``E`` that cycle at the end of boot, ``retire_ack_o`` of a tile that requested
at reset rises in cycle ``E + x + y + 1``, and ``paused`` of ``tile_status_o``
falls and ``inj_tready_o`` rises in cycle ``E + x + y + 2``. The ``disabled``
bit of a tile that formation disables rises in a form or cut phase, one cycle
after the ``STATUS`` register of its router window shows the tile disabled.

Retirement
----------

With ``RUNTIME_RETIRE`` 1 a tile can be taken out of service while the block
runs. You raise the tile's ``retire_req_i`` and hold it. The block pauses
injection everywhere, drains the network, forms the fault regions again with
the tile disabled, loads the new disabled map into every ingress, reopens
injection and raises the tile's ``retire_ack_o``. This sequence is an epoch.
The retired tile then refuses its own packets with ``ERR_SRC_DISABLED``, and
every ingress refuses packets addressed to it with ``ERR_DST_DISABLED``. The
retirement lasts until reset.

An epoch runs in the following steps. The epoch register shows the phase of
each step (values in the table of epoch phases).

.. list-table::
   :header-rows: 1

   * - Step
     - Phase
     - What happens
   * - Request
     - Run
     - The OR of the requests of enabled tiles reaches the root over the
       control tree. The root starts an epoch when it reads a request in the
       run phase.
   * - Pause
     - Pause
     - The pause command crosses the tree. Each ingress it passes closes at
       the next packet boundary: a packet whose head has entered the network
       is completed, and no further head enters. The requests that are high
       when the command passes a tile join this epoch. Requests that rise
       later wait for the next epoch.
   * - Drain
     - Drain
     - Packets already in the network are delivered, those addressed to a
       retiring tile included, whose ejection port keeps delivering. The root
       sends a drain poll every ``2*D + 4`` cycles and ends the step after
       two consecutive polls that find every router idle.
   * - Recompute
     - Form, cut, class, join, extend
     - The fault regions are formed again from the previous disabled set
       plus the tiles that joined, as at boot (``routing.rst``, Formation),
       and the beads are placed again at their initial positions.
   * - Map and resume
     - Map, resume
     - The new disabled map reaches every ingress, then the resume command
       reopens injection. ``retire_ack_o`` of each joined tile rises as the
       command passes it and stays high until reset.

A router is idle when its input FIFOs, link registers and ejection buffer
are empty, every output credit is home, and its ingress has no packet part
way into the local input port. A head that the ingress has taken but not
sent into the network does not count. It is held and checked against the
disabled map in force when the ingress opens again, so it is refused if its
destination has been retired. A disabled router always counts as idle, and a
refusal in progress is not network activity, so a disabled or stuck tile
cannot hold the drain.

When a further request is waiting as an epoch resumes, the next epoch
begins right away, and the epoch register then reads the run phase for a
single cycle. ``COUNT`` tells the two epochs apart.

A request from a tile that is already disabled (harvested, absorbed,
sacrificed or retired) starts no epoch. Its ``retire_ack_o`` rises in the
next run phase, within two cycles when the block is running. A request that
falls before the pause command passes is dropped, and the epoch may then
run with nothing to retire. Retirement can disable further tiles by the
formation rules, as at boot. Those tiles are not acknowledged, because they
did not request it.

Packets that the ingress accepts are never lost by an epoch. Packets
offered while the ingress is closed wait on the stream (``inj_tready_o``
low).

``tile_status_o`` follows the epoch at each tile ``(x, y)`` in the cycles of
the table below, where ``P``, ``F`` and ``R`` are the first cycles in which
the epoch register holds the pause phase, the first form phase of the epoch
and the run phase that ends it.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ``paused`` rises
     - ``P + x + y + 2``. The ingress can take the head of a new packet up to
       the cycle before. While ``paused`` is high, ``inj_tready_o`` is high
       only for the remaining beats of a packet whose head it took earlier.
   * - ``disabled`` rises for a tile that joins the epoch
     - ``F + x + y + 3``
   * - ``disabled`` rises for a tile that formation disables
     - As at boot (section Reset)
   * - ``retire_ack_o`` rises for a joined tile
     - ``R + x + y + 1``
   * - ``paused`` falls
     - ``R + x + y + 2``. ``inj_tready_o`` is high in this cycle, unless the
       ingress still holds a head that has not entered the network together
       with the beat after it, in which case it rises later.

``disabled`` changes only while ``paused`` is high and falls only in reset.
While ``paused`` is low, ``disabled`` is exactly the state by which the
ingress refuses the tile's own packets with ``ERR_SRC_DISABLED``. Between two
back-to-back epochs ``paused`` is low for one cycle. A tile that is already
disabled, whose request starts no epoch, sees ``retire_ack_o`` rise while
``paused`` is low, or in cycle ``R + x + y + 1`` of an epoch under way.

An epoch can only finish its drain when every enabled tile, the retiring
tiles included, keeps to the following rules from the rise of any
``retire_req_i`` until the ``retire_ack_o`` of every joined tile is high.

.. list-table::
   :header-rows: 1

   * - Rule for every enabled tile
     - What the block shows when a tile breaks it
   * - Finish the packet it has started to inject, beat after beat, without
       waiting for anything else
     - The pause does not reach that ingress and the epoch stays in the
       pause or drain phase.
   * - Keep taking ejected beats (``ej_tready_i`` high within a bounded time)
       until the epoch resumes, also for packets addressed to itself after it
       raised ``retire_req_i``
     - Its worms back up, the network never drains and the epoch stays in
       the drain phase.

The block does not abandon an epoch. A tile that breaks a rule holds the
epoch, and every ingress stays closed until reset. The epoch register sets
``TIMEOUT`` when a phase outlasts its bound, and the ``DRAIN`` register
names the lowest tile index whose router was busy at the last drain poll, so
that software can find the tile and reset the block. A harvested or disabled
tile is exempt, because its router counts as idle whatever the tile does.

With ``D = (ROWS-1) + (COLS-1)`` the steps take at most the following
cycles, apart from the drain, which depends on the traffic. The target is
3,000 cycles from the rise of ``retire_req_i`` to the first beat that a tile
can inject again, at 40 % offered load on the default mesh with nothing lost.
The bounds leave 287 cycles of it to the drain, and none when a join round
disables tiles, so the target rests on the region phases ending well inside
their bounds, as they do for a single retired tile.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Default 12x8
   * - Request to the root
     - ``D + 2``
     - 20
   * - Pause wave to the far corner
     - ``D + 2``
     - 20
   * - Drain of the packets in the network
     - traffic
     - 287 left of the target
   * - Two idle polls after the drain, each within four poll spacings
     - ``4*(2*D + 4)``
     - 160
   * - Formation, cut, classification, join, extension and map
     - the boot bound of section Reset
     - 2,493, and 1,976 more for each join round that disables tiles
   * - Resume wave to the far corner
     - ``D + 2``
     - 20

Register map
------------

APB4 accesses use ``paddr_i[19:18]`` to select a window. ``paddr_i[1:0]`` are
ignored. Accesses to the global window complete with no wait state.

.. list-table::
   :header-rows: 1

   * - ``paddr_i[19:18]``
     - Window
   * - 0
     - Global window, offset ``paddr_i[11:0]``, with ``paddr_i[17:12]`` zero,
       otherwise the access ends with ``pslverr_o``
   * - 1
     - Router windows, router ``x = paddr_i[13:10]``, ``y = paddr_i[17:14]``,
       offset ``paddr_i[9:0]``
   * - 2, 3
     - Unmapped, ``pslverr_o``

Global window:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x424B0100
     - Block identity and version
   * - 0x004
     - ``BUILD0``
     - RO
     - build
     - [4:0] ``COLS``, [12:8] ``ROWS``, [20:16] ``DEPTH`` (``FIFO_DEPTH``)
   * - 0x008
     - ``BUILD1``
     - RO
     - build
     - [9:0] ``FLIT_W``, [20:16] ``MAX_LEN``, [27:24] ``RECORDS``
       (region records per node)
   * - 0x00C
     - ``EPOCH``
     - RO
     - 0
     - [3:0] ``PHASE``, [8:8] ``TIMEOUT`` (a phase outlasted its bound, sticky
       until reset), [31:16] ``COUNT`` (epochs since reset)
   * - 0x010
     - ``SCRATCH``
     - RW
     - 0
     - Free for software, written per byte with ``pstrb_i``
   * - 0x014
     - ``DRAIN``
     - RO
     - 0
     - [7:0] ``TILE`` (lowest index of a busy tile at the last drain poll),
       [8:8] ``BUSY`` (that poll found a busy router)

Any other offset ends the access with ``pslverr_o``. A write to a read-only
register completes without error and changes nothing. ``prdata_o`` is zero
except in the completing cycle of a read. The C header ``sw/bk_regs.h`` gives
these offsets and fields, and the router windows below.

``COUNT`` counts the retirement epochs since reset, incremented as each one
begins. ``DRAIN`` is updated at every drain poll and keeps its value until
the next one.

Epoch phases (``EPOCH[3:0]``):

.. list-table::
   :header-rows: 1

   * - Value
     - Phase
   * - 0
     - Boot (node state settling)
   * - 1
     - Form (formation rules and region boxes)
   * - 2
     - Class (region types and ring positions)
   * - 3
     - Extend (extensions to the reference nodes)
   * - 4
     - Map (distribution of the disabled map)
   * - 5
     - Resume (one cycle, in which the root sends the resume command; the
       register reads run while the command crosses the tree)
   * - 6
     - Run (injection open)
   * - 7
     - Pause (the pause command crosses the tree)
   * - 8
     - Drain (the network empties)
   * - 9
     - Cut (partition of the mesh by a region from edge to edge, and the
       columns of a join)
   * - 10
     - Join (shadow join of west-edge regions)

In an epoch the phases run from pause and drain through the region phases as
at boot (form, cut, class, join, extend, each as often as at boot) and map to
resume and run.

If formation disables every tile (for example the two diagonal tiles of a
2x2 mesh), boot still ends and every ingress refuses its packets with
``ERR_SRC_DISABLED``.

A phase other than run that lasts more than ``(4*COLS*ROWS + 8)*(2*D + 4)``
cycles sets ``TIMEOUT``. The block stays in that phase until it completes.

Router windows
~~~~~~~~~~~~~~

Every router has a window of 1 KiB at address
``0x40000 + y*0x4000 + x*0x400``. The access travels down the control tree to
the router and its answer comes back up. An access has ``2*(x + y) + 3``
wait states in the run phase, and at most ``2*(x + y) + 5`` in the other
phases, except that an access made while the root distributes the disabled
map (the map phase of boot or of an epoch) waits until the map phase has
ended. This includes an access that arrives in the cycle in which the root
sends the command that starts the map phase. Writes to a router window take all four bytes (``pstrb_i`` is
ignored there). A router coordinate
outside the mesh, or an offset that the table below does not list, ends the
access with ``pslverr_o``. A write to a read-only register completes without
error and changes nothing.

Accesses complete in every phase, during boot and epochs included, and show
the router's state in that cycle. Before the fault set is sampled the status
reads 0, the region records and turn masks fill during formation and
extension, and the beads and permissions take their values in the map phase.

.. list-table::
   :header-rows: 1

   * - ``paddr_i[19:18]``
     - ``paddr_i[17:14]``
     - ``paddr_i[13:10]``
     - ``paddr_i[9:0]``
   * - 1
     - ``y``
     - ``x``
     - Register offset

Direction vectors are indexed north 0, east 1, south 2, west 3, and turn
vectors ES 0, SW 1, EN 2, NW 3. Bead positions read below 0, here 1 and
above 2, region types and ring positions as in ``routing.rst``.

Router window:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``STATUS``
     - RO
     - 0
     - [0:0] ``ENABLED``, [1:1] ``HARVESTED``, [2:2] ``RETIRED``, [3:3]
       ``SACRIFICED``, [7:4] ``CONN`` (neighbor connected), [19:16] ``X``,
       [23:20] ``Y`` (the router's coordinates)
   * - 0x004
     - ``TURN``
     - RO
     - 0
     - [3:0] ``MASK`` (turn masks), [7:4] ``PERM`` (own turn permissions),
       [11:8] ``LBDR_LEFT``, [15:12] ``LBDR_RIGHT`` (LBDR bits received from
       each neighbor). The bits of a direction whose neighbor is not
       connected (the mesh edge or a disabled neighbor, ``CONN`` bit 0) read
       0.
   * - 0x008
     - ``BEAD``
     - RO
     - 0
     - [1:0] ``CW``, [5:4] ``CCW`` (bead positions), [8:8] ``CW_STOP_UP``,
       [9:9] ``CW_STOP_DOWN``, [10:10] ``CCW_STOP_UP``, [11:11]
       ``CCW_STOP_DOWN`` (bead limits)
   * - 0x010
     - ``REC0``
     - RO
     - 0
     - [3:0] ``TYPE``, [7:4] ``POS`` (ring position), [8:8] ``EXT_SOUTH``,
       [9:9] ``EXT_NORTH`` (extension flags), [15:12] ``REF_ROW`` (row of M
       or m), [31:31] ``VALID``
   * - 0x014
     - ``BOX0``
     - RO
     - 0
     - [3:0] ``LOW_X``, [7:4] ``LOW_Y``, [11:8] ``HIGH_X``, [15:12]
       ``HIGH_Y`` (region corners)
   * - 0x018
     - ``REC1``
     - RO
     - 0
     - Second region record, fields as ``REC0``
   * - 0x01C
     - ``BOX1``
     - RO
     - 0
     - Corners of the second record, fields as ``BOX0``
   * - 0x040
     - ``CTRL``
     - RW
     - 0
     - [0:0] ``CLEAR`` (writing 1 clears every counter, reads 0), [1:1]
       ``FREEZE`` (the counters hold while it is set)
   * - 0x080
     - ``FLITS_NORTH``
     - RO
     - 0
     - Flits sent on the north output
   * - 0x084
     - ``FLITS_EAST``
     - RO
     - 0
     - Flits sent on the east output
   * - 0x088
     - ``FLITS_SOUTH``
     - RO
     - 0
     - Flits sent on the south output
   * - 0x08C
     - ``FLITS_WEST``
     - RO
     - 0
     - Flits sent on the west output
   * - 0x090
     - ``FLITS_LOCAL``
     - RO
     - 0
     - Flits written into the ejection buffer
   * - 0x094
     - ``INJECTED``
     - RO
     - 0
     - Packets whose head entered the network at this tile
   * - 0x098
     - ``EJECTED``
     - RO
     - 0
     - Packets whose tail left the ejection port
   * - 0x09C
     - ``REFUSED``
     - RO
     - 0
     - Packets refused by the ingress
   * - 0x0A0
     - ``MISMATCH``
     - RO
     - 0
     - Length mismatches
   * - 0x0A4
     - ``BEAD_MOVES``
     - RO
     - 0
     - Bead moves at this router

The counters are 32 bits wide and wrap. They count from reset. An event
reaches its counter two cycles after it happens, so a read that completes
right after the event may not show it yet. A write of ``CLEAR`` with
``FREEZE`` also set clears the counters and keeps them frozen.

Router ports
------------

``bk_router`` is the unit that is placed and routed. Its coordinates are the
``coord_i`` port, tied to constants in the mesh. Mesh-side ports are indexed by
direction (north 0, east 1, south 2, west 3). Every output is driven from a
register.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``coord_i``
     - in
     - ``coord_t``
     - Router position
   * - ``link_in_ctl_i``, ``link_in_data_i``
     - in
     - ``link_ctl_t``, ``FLIT_W`` per direction
     - Flit from the neighbor's link register (valid, head, tail)
   * - ``credit_out_o``
     - out
     - 1 per direction
     - One pulse per flit that leaves this input FIFO
   * - ``link_out_ctl_o``, ``link_out_data_o``
     - out
     - ``link_ctl_t``, ``FLIT_W`` per direction
     - Flit toward the neighbor
   * - ``credit_in_i``
     - in
     - 1 per direction
     - Credit pulse from the neighbor
   * - ``side_i``, ``side_o``
     - in, out
     - ``side_t`` per direction
     - Neighbor enabled bit and the two turn permissions for packets that
       arrive from that neighbor
   * - ``tree_down_i``, ``tree_down_o``
     - in, out
     - ``tree_down_t``
     - Control tree commands
   * - ``tree_up_east_i``, ``tree_up_north_i``, ``tree_up_o``
     - in, in, out
     - ``tree_up_t``
     - Control tree reductions
   * - tile ports
     - 
     - 
     - The per-tile ports of ``bk_noc`` for this tile

A sender may launch a flit only when it holds a credit. The receiver's FIFO
therefore never overflows. A credit pulse reaches the sender one cycle after
the pop, and the sender may spend it in that same cycle.
