=====================================
Clarkia-PSW Design Specification
=====================================

.. contents::
   :local:
   :depth: 1

1. Structure
============

The core contains eight units. Shared constants and types are in
``csw_pkg``. RAMs sit behind ``csw_ram_sp``, which instantiates an ASAP7
fakeram macro when ``CSW_ASAP7_MACROS`` is defined and a behavioural model
otherwise. ``csw_rr_arb`` and ``csw_fifo`` are the common arbiter and FIFO.

The units are listed in the following table.

=============== ========= ======================================================
Unit            Instances Job
=============== ========= ======================================================
``csw_ingress`` 5         Receive pipeline, header parse, malformed checks,
                          routing, cell writing, decision and enqueue
``csw_store``   1         Cell and link RAM banks, free map, preallocation,
                          bank scheduling, chain discard
``csw_queue``   1         Fifteen ordering lists, descriptor RAM, posted stamps
``csw_fc``      1         Credit windows and accounting, UpdateFC scheduling,
                          partner credits
``csw_egress``  5         Class arbitration, credit check, chained cell reads,
                          width conversion, TX stream
``csw_cfg``     1         Five Type 1 configuration spaces
``csw_err``     1         Local TLP writer, link enables, error events
``csw_svc``     1         Hot-plug and INTx services (not built yet)
=============== ========= ======================================================

Ports are numbered 0 (upstream) to 4. Sources of TLPs are the five ingress
ports and the local writer (source 5). Classes are posted (0), non-posted (1)
and completion (2).

2. Cells and Chains
===================

A cell holds 8 dwords. A TLP is stored as received: its header starts dword 0
of its first cell and the payload and digest follow packed, so a TLP of N
dwords takes ceil(N/8) cells (17 at most). One upstream beat fills one cell and
two downstream beats fill one cell.

Cell ids are 10 bits at every store size. The bank of a cell is its id modulo
the number of banks and its row is the id divided by the number of banks.
Each bank holds a cell RAM (256 x 256) and a link RAM (256 x 32) accessed
together. A link entry (``link_t``) names the next two cells of the chain, a
last-cell flag and the count of valid dwords.

Every writer holds three preallocated cells (``o_pre_cell``), valid together
(``o_pre_valid``). A writer appending to a chain writes cell ``pre_cell[0]``
with link ``{pre_cell[1], pre_cell[2]}`` and ``wr_pop`` set, which consumes
``pre_cell[0]`` when granted. A rewrite of a cell already owned (head rewrite,
completion in place) has ``wr_pop`` clear. Write requests are granted in the
same cycle (``o_wr_gnt``), and a writer holds its request until granted.
Writes of one writer are granted in the order requested.

A cell may be read only after its last write has been granted. Readers request
a cell (``i_rd_req``, ``i_rd_cell``) and are granted in the same cycle. Data and
link arrive with ``o_rd_valid`` exactly two cycles after the grant
(``RD_LAT``). Because a link names two cells ahead and a descriptor carries the
first two cells, a reader can request one cell per cycle along a chain. Each
bank serves one access per cycle. Writers (five ingress ports and the local
writer) go first, round robin among themselves, because an ingress has only a
few cells of buffering while a reader has its prefetch buffer. When a writer
wins over a waiting reader, the readers (five egress ports and the discard
engine) take the bank in the next cycle, round robin among themselves, so
under full contention the two groups alternate and no reader waits without
bound.

Cells are freed through the bank arbiter. Each read request carries an
operation (``i_rd_op``, type ``rd_op_e``), and the operations are listed in the
following table.

================== ============ ============= ==============
Operation          RAM access   Data returned Cell freed
================== ============ ============= ==============
``RD_READ``        yes          yes           no
``RD_READ_FREE``   yes          yes           at the grant
``RD_FREE``        no           no            at the grant
================== ============ ============= ==============

An ``RD_FREE`` still takes its bank's grant for the cycle. Each bank therefore
frees at most one cell per cycle, and the free map has one write port per
bank. A cell freed at its grant is marked free at the next clock edge and
reaches a writer's preallocation four cycles after the grant at the earliest,
so it cannot be rewritten before its read data has been registered. An
assertion checks that no cell is written within ``RD_LAT`` cycles of its free.

The egress reads the head cell with ``RD_READ`` and every other cell with
``RD_READ_FREE``. The head cell stays owned until the TLP's last beat has been
accepted and is then freed with ``RD_FREE``. The head free waits in a
two-entry queue and goes ahead of the egress's reads. The descriptor's credits
are returned (``o_ret_*``) in the cycle after the head free is granted. While
the queue is full the egress launches no TLP and holds back any end beat.

A chain that is dropped is given to the discard engine (``i_disc_*``: head
cell, second cell, number of cells). The engine reads cells 1, 3, 5 and so on
with ``RD_READ_FREE`` to follow the links, and frees the other cells with
``RD_FREE``, one operation per cycle. The last cell of the chain needs no link
and is always freed with ``RD_FREE``.

The free map is one flop per cell, reset to all free, so the store is usable in
the first cycle after reset. Allocation never finds the free map empty,
because every stored cell is backed by credits (section 5).

3. Ingress
==========

The ingress is a pipeline holding up to one TLP per stage and accepts one beat
per cycle while TLPs arrive back to back. Its budget from the transfer of a
one-beat TLP in cycle 0 to ``o_enq_valid`` is 4 cycles:

===== ===========================================================
Cycle Step
===== ===========================================================
1     Beat registered, header parse, snapshot, head cell write
2     Window compare, first stage
3     Window compare, second stage, route, end checks, decision
4     Head rewrite granted where needed, enqueue
===== ===========================================================

The first four header dwords of each TLP travel down the decode stages. All
cells are written as they fill. A Type 1 configuration request for device 0 on
a downstream bridge's secondary bus is converted to Type 0 as its head cell is
written, because the bus compare is done in the parse cycle and the request
fits one cell. Only a UR completion (3 dwords) rewrites the head cell at the
decision, and the rewrite is granted before the enqueue. The digest needs no
change in either case, because bit 0 of the Type field is a variant bit. No more cells are stored than the Length field implies, and none for
a TLP that exceeds the credits available. Further beats are accepted and
discarded.

The decision of each TLP is one of the following:

* forward: enqueue one descriptor on one egress list,
* local: hand a configuration request to ``csw_cfg`` (port 0 only),
* unsupported non-posted: rewrite the head cell as a UR completion and
  enqueue it on the ingress port's own completion list,
* drop: give the chain to the discard engine (unless no cell was stored) and
  return the credits through ``o_ret_*``. The data credit return is 9 bits
  wide, because a malformed header can claim up to 256 data credits.

The ingress keeps its own count of credits received per class
(``o_cr_hdr``, ``o_cr_data``) and checks each header against the limits of
``csw_fc`` (``i_cl_*``). A configuration write handed to ``csw_cfg`` is a
barrier: the next header is not parsed until ``csw_cfg`` has accepted the
write. ``csw_cfg`` applies a write accepted in cycle t so that a snapshot taken
in cycle t+1 sees it.

A descriptor written by the ingress carries, for a forwarded TLP, its first two
cells, its dword count, its data credits (``tx_data`` and ``ret_data``), the
Relaxed Ordering bit for completions, ``stamp_src`` and ``ret_src`` equal to
the ingress port and ``ret_cls`` equal to the TLP's class. For a UR completion
``tx_data`` is 0, ``ret_cls`` is the request's class and ``ret_data`` its data
credits.

4. Ordering Queues
==================

4.1 Structure
-------------

Each egress port has a posted, a non-posted and a completion list. Each list
keeps its whole head descriptor (``desc_t``, 60 bits) in flops, with a valid
flag, an eligibility flag and its tail cell. The other descriptors of a list
live in a descriptor RAM of four banks of 256 entries, indexed by cell like
the store: the entry of a queued TLP's head cell holds the descriptor queued
behind it. An enqueue behind a non-empty list is one RAM write, at the entry of
the tail cell, and a dequeue is one RAM read, at the entry of the head cell.

One enqueue is taken per cycle for the whole queue. A taken enqueue that
finds its list empty loads the head flops in the same cycle, and everything
that needs the posted counts (the stamp, the eligibility and the RAM write
behind a non-empty list) is done one cycle later by the stamp stage, from
registered state. The posted-count multiplexers are used by the stamp stage
alone. A dequeue (``i_deq``) only gates register loads, so the egress's launch
decision is followed by no queue logic in the same cycle.

4.2 Enqueue
-----------

The six enqueuers are served by round robin, at most one per cycle. Whether
the queue takes an enqueue in a cycle is decided from registered state only,
and ``o_enq_ready`` is that decision gated by the round-robin choice among the
valid enqueuers, so the only path from ``i_enq_valid`` to ``o_enq_ready`` is the
six-way choice. A chosen enqueuer that is not taken stays chosen, and an
enqueuer waiting is taken before any other enqueuer is taken twice.

In the cycle it is taken, an enqueue to a list that is empty after this
cycle's dequeue loads the head flops without a stamp, so the head is valid in
the next cycle. Any other enqueue moves the tail and registers its descriptor
and the old tail cell for the RAM write. In the cycle after, the stamp stage
takes ``P_enq`` of the port and source as the stamp, advances ``P_enq`` for a
posted TLP, writes the stamp into the head flops or into the RAM write, and
sets the head's eligibility. A posted head is eligible without a stamp, so
the idle path is unchanged. A request or completion loaded by an enqueue is
eligible one cycle later than its head is valid.

An enqueue is not taken in the following cycles:

* a cycle in which a read head is loaded, because that load holds the head
  path and the stamp stage,
* a cycle in which the pending RAM write still waits (section 4.3),
* the cycle after a read gave way to a RAM write of its bank.

Each next-head read therefore costs one enqueue cycle, and enqueues keep at
least every second cycle while reads are waiting.

4.3 Dequeue and Next Head
-------------------------

A dequeue clears the head's valid flag. A list holds one descriptor when its
head cell equals its tail cell, and a dequeue then empties it. Otherwise the
dequeue registers a read request for the list. One request per cycle is read,
by round robin over the fifteen lists. The old head stays in the flops as the
read address until the next head is loaded. The macro output is registered,
the head is loaded in the cycle after, and the stamp stage sets its
eligibility one cycle later. The next head is therefore valid four cycles
after the dequeue, and a request or completion head is eligible five cycles
after, when no other read is ahead of it. A posted list launches at most
every fourth cycle, and the other lists every fifth, except through the
bypass. Reads skip a cycle after an enqueue waited for a read head.

The macros have one port. A read gives way to a RAM write of its bank in the
same cycle, and the enqueues then skip one cycle so the read is issued next.
A cell can be freed after its TLP has been dequeued and reused for a new TLP
while the read of its entry is still waiting, so the new TLP's successor could
overwrite that entry. A RAM write therefore waits for a read of its own entry
that was pending when it was stamped. A read of the same entry requested
later waits for the write, because it belongs to the old tail after it has
become a head and left, and must return the written descriptor.

4.4 Posted Stamps and Eligibility
---------------------------------

For each egress port e and source s the queue counts posted TLPs enqueued
(``P_enq[e][s]``) and posted TLPs that have left the posted list
(``P_deq[e][s]``, launched or flushed), modulo 2^11. A posted head's stamp
equals ``P_deq`` of its source, and its departure sets ``P_deq`` to its stamp
plus one. A non-posted or completion descriptor with stamp S is eligible when
``(P_deq - S) mod 2^11 <= (P_enq - S) mod 2^11`` for its ``stamp_src``, or
when it is a completion with ``ro`` set. This is the same condition as
``(P_enq - S) >= (P_enq - P_deq)``, and it is exact because fewer than 2^11
posted TLPs from one source to one egress can be stored. Posted heads are
always eligible. A test for equality of ``P_deq`` and the stamp alone is
wrong, because ``P_deq`` moves past the stamp while the head waits for
credits.

The stamp stage evaluates the condition once for each head, in the cycle
after the head is loaded, including a posted departure of that cycle. For an
enqueue the stamp is ``P_enq`` itself, so the condition reduces to ``P_deq``
equal to the stamp. While the head waits, it becomes eligible in the cycle
after the departure that brings ``P_deq`` of its source and port to its own
stamp. That is the only step at which the condition can turn true, because
``P_deq`` advances by one per departure and enqueues move both sides of the
condition together. A head once eligible stays eligible, which also covers a
request held back by its own credits while more than 2^11 posted TLPs pass
it.

A posted head loaded by an enqueue can leave in its first cycle, before its
stamp is in the flops. Its departure then takes the stamp from the stamp
stage, which equals ``P_deq`` because its list was empty, and it reaches no
waiting head. The stamp field of ``o_head_desc`` is valid from the second
cycle of a head.

4.5 Timing
----------

The cycle counts that verification relies on are listed in the following
table, for a queue with no other enqueue or read in progress.

================================================ =============================
Event in cycle t                                 Result
================================================ =============================
Enqueue taken, list empty after the dequeue of t Head valid in t+1, eligible
                                                 in t+1 if posted, else in
                                                 t+2 if reached
Dequeue, list holds more than one descriptor     Next head valid in t+4,
                                                 eligible in t+5 if reached
Dequeue of a posted head                         Waiting heads of its source
                                                 and port eligible in t+1
================================================ =============================

The idle path of the budget in section 3 is unchanged: the head is valid in
cycle 5 and the first egress beat in cycle 9.

4.6 Flush Rules
---------------

The ordering rules were model-checked before the RTL was written (ordering
model document). The same document fixes the flush rules for the containment
unit: the UR completion of a flushed request has ``stamp_src`` equal to the
flushed port, its stamp taken from ``P_enq`` of the requester's port when it
is enqueued, ``ret_src`` equal to the requester, ``ret_cls`` non-posted and
``ro`` 0, and the flush makes no UR completion until the flushed port's
ingress has enqueued everything it received before link-down.

5. Flow Control and Cell Accounting
===================================

Cells are accounted per source and class by whole credit windows. For each
port and class, ``G_H`` and ``G_D`` are the header and data credits granted to
the partner in total: the initial advertisement plus every growth step.
Returning a departed TLP's credits raises the limit without changing the
window, because those credits were counted in the window all along. A window
of H header and D data credits reserves R(H, D) = H + floor((D + min(H, D)) / 2)
cells, which covers every way a partner can spend them, including the credits
of TLPs still stored. Stored cells are not added separately.

The reservation of a class never falls below its floor, and the part above
the floor is drawn from the shared pool. The budget is listed in the following
table.

======================================== ========= =========
Item                                     Credits   Cells
======================================== ========= =========
Port 0 posted                            29 / 464  275
Port 0 completion                        17 / 544  297
Non-posted, every port                   4 / 2     6 each
Ports 1 to 4 posted and completion       1 / 32    17 each
Local writer                                       8
Replication reserve (broadcast copies)             51
Preallocated cells, 3 per writer                   18
Shared pool                                        209
Total                                              1024
======================================== ========= =========

A posted or completion class grows by one header and 32 data credits while the
partner's available credits (limit minus received) stay below one header or 32
data credits, if the pool has room and the class stays within its cap (160
cells for ports 1 to 4, 300 cells for port 0). A class that goes idle keeps
its credits.

The completion window of port 0 is 17 headers and 544 data credits, two
completions more than first planned. The loop of a 512-byte completion,
measured by the second-target test, is about 322 cycles rather than 313,
because the credits return only when the completion has left its downstream
port at 63 Gb/s. With 15 headers the completions filled 94.95% of the
upstream rate. Growth could not close the gap, because the partner is
starved while the limits it has not yet heard of are already above its needs
(section 10).

``o_upd_req`` for a class rises when its limit differs from the value last
acknowledged and at least 16 cycles have passed since that class's last
acknowledge, and every 18,000 cycles regardless. Partner limits are taken from
``i_pfc_*``, with zero in an InitFC meaning infinite, and the credits consumed
are counted from ``i_tx_cons_*``. A consumption reported in cycle t is
reflected in ``o_tx_*_avail`` in cycle t+1.

6. Egress
=========

The egress chooses among its three list heads by weighted round robin
(posted 2, non-posted 1, completion 2 launches per round), skipping a class
whose head is not valid, not eligible, or lacks partner credits. At launch it
dequeues the head, reports the credits consumed and starts reading the chain:
one cell per cycle into a prefetch buffer, converted from 256 to 128 bits on
ports 1 to 4. Dword enables come from the descriptor's dword count. The next
TLP's first two cells come from its descriptor, so TLPs follow each other
without a gap.

The head cell is freed through the store once the last beat has been
accepted, and the descriptor's credits are returned (``o_ret_*``) in the cycle
after that free is granted (section 2). The prefetch buffer holds 4 cells on
port 0 and 3 cells on ports 1 to 4, and up to four launched TLPs are tracked.
Budget: a head valid in cycle h gives ``o_tx_valid`` in cycle h+4 at the
latest on an idle port.

7. Configuration Space
======================

``csw_cfg`` holds the Type 1 headers of the five bridges and presents the
routing fields of each (``bridge_cfg_t``). It serves one request at a time.
Type 0 requests go to the upstream bridge, which captures its bus number from
every Type 0 write. Type 1 requests on the internal bus reach downstream bridge
device+1 for function 0, and get UR otherwise. The completion is handed to the
local writer, which writes it into the request's head cell and enqueues it on
port 0's completion list with ``stamp_src`` 5 and the request's credits to
return (non-posted, data credits of the request).

8. Local Writer and Link Enables
================================

``csw_err`` writes completions into the request's cell (3 header dwords and
one data dword for a configuration read) and enqueues them. It drives each
port's ``link_enable``, low in reset and high from the first cycle after it.

9. Resets
=========

There is one clock domain and one reset. Every control flop is reset; RAM
contents and data registers are not, and nothing reads them before writing.
The behaviour seen at the ports is given in the interface specification,
section 5.

10. Limitations
===============

The following limitations of the design as built are known.

* Credit growth is decided from the limit the core has reached, not from the
  limit the partner has heard of. When the loop is dominated by the link's
  latency, the returned credits raise the limit well before the partner
  learns of them, so a starved partner rarely looks starved and the class
  seldom grows.
* A credit return that arrives in the last cycle a link is down is counted
  into the new link's limit.
* The next head of a list can take up to about ten cycles under heavy
  descriptor bank contention (section 4).
* The link-down flush, error messages, error counters, the PCI Power
  Management and PCI Express capabilities, and the port services (hot-plug,
  INTx, broadcast and PM messages) are not built. Max_Payload_Size is fixed at
  512 bytes until the PCI Express capability exists.
