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

Each egress port has a posted, a non-posted and a completion list. A
descriptor (``desc_t``, 60 bits) lives in a descriptor RAM of four banks
indexed by head cell. Each list keeps its head descriptor in flops, and the
RAM entry of the tail TLP's head cell holds the next descriptor, so an enqueue
is one RAM write and a dequeue one RAM read. When a list is empty after this
cycle's dequeue, an enqueue loads the head flops directly. Each list accepts at
most one enqueue per cycle. Enqueue ready may depend on valid, and an
enqueuer holds its request stable until ready.

For each egress port e and source s the queue counts posted TLPs enqueued
(``P_enq[e][s]``) and posted TLPs that have left the posted list
(``P_deq[e][s]``, launched or flushed), modulo 2^11. A non-posted or
completion descriptor enqueued to e with ``stamp_src`` s takes ``P_enq[e][s]``
as its stamp. It is eligible when
``(P_enq - stamp) mod 2^11 >= (P_enq - P_deq) mod 2^11`` for its source, or
when it is a completion with ``ro`` set. Posted heads are always eligible. The
compare is exact because fewer than 2^11 posted TLPs from one source to one
egress can be stored, and a test for equality of ``P_deq`` and the stamp is
wrong, because ``P_deq`` moves past the stamp while the head waits for
credits. Eligibility is computed in the cycle of use from the head flops.

A list is empty after this cycle's dequeue when it holds no head, is not
loading one, and either is not dequeued or its dequeued head is its tail. A
list holds one descriptor when its head cell equals its tail cell, and its
dequeue then reads nothing. A dequeue reads the next descriptor in the cycle
of the dequeue and has the descriptor bank first. An enqueue that needs the
bank in a cycle with a read is not ready and holds its request. An enqueue
that loads the head flops needs no bank.

A head is valid the cycle after the enqueue that made it head (empty-list
bypass), and the next head is valid two cycles after a dequeue when its bank
is free. One list therefore launches at most every second cycle, except
through the bypass. When two ports dequeue into one descriptor bank in the same
cycle, the losing read is retried, and every enqueue write to that bank waits
until it is served, so the slot it reads cannot change. Under heavy contention
the next head can take up to about ten cycles. A head stays eligible once it
has become eligible, because the modular compare could otherwise flicker after
more than 2^11 posted TLPs have passed a request held back by credits.

These rules were model-checked before the RTL was written (ordering model
document). The same document fixes the flush rules for the containment unit:
the UR completion of a flushed request has ``stamp_src`` equal to the flushed
port, its stamp taken from ``P_enq`` of the requester's port when it is
enqueued, ``ret_src`` equal to the requester, ``ret_cls`` non-posted and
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

6.1 Launch
----------

Each egress chooses among its three list heads by weighted round robin
(posted 2, non-posted 1, completion 2 launches per turn), skipping a class
whose head is not valid, not eligible, or lacks partner credits. Weights are
one or two, so one flop records that the class holding the turn has launched
once. A TLP needs at most 32 data credits, so the data credit check compares
the low six bits of the available count and treats any higher bit as enough.
A launch dequeues the head, reports the credits consumed (``o_tx_cons_*``) and hands
the TLP to the chain reader. Apart from the heads and the partner credits, the
decision uses only flops of the egress (link-up, the pending slot and the TLP
slot count), so neither a port input nor the read grant reaches ``o_deq``.

6.2 Chain reading
-----------------

The reader requests one cell per cycle, the head cell with ``RD_READ`` and
every other cell with ``RD_READ_FREE``. The first two cells come from the
descriptor, and cell k+2 comes from the link of cell k, which is requested
straight from ``i_rd_link`` when it arrives. A TLP launched while the reader
is busy waits in a pending slot and is loaded in the cycle in which the last
read of the TLP ahead is granted, so consecutive TLPs are read without a gap.
The last flag and dword count of each cell come from its link entry and give
the end marker and the dword enables.

6.3 Skid cells and output register
----------------------------------

``o_tx_data``, ``o_tx_dwen``, ``o_tx_sop`` and ``o_tx_eop`` are driven by an
output register of one beat. A returning cell goes straight into it when no
earlier cell waits and the register moves, and waits in a skid cell
otherwise. Ports 1 to 4 send the lower half of a cell first, and a last cell
of at most four dwords goes out in one beat. The start flag is not stored with
a cell: a beat loaded into the output register starts a TLP when the beat
loaded before it ended one, which also holds for the beats of a dropped TLP.
The output register moves when it is empty, when ``i_tx_ready`` is high, or
while a cut TLP is drained, and ``i_tx_ready`` reaches nothing else.

Reads are paced from flops only. A cell counts from the cycle after its grant
until its last beat has entered the output register, and a read is requested
only while fewer cells count than there are skid cells. If the output
register stalls, every counted cell lands in a skid cell, so the skid cells
never overflow. A cell counts for ``RD_LAT`` cycles on port 0 and one cycle
more on ports 1 to 4, for its upper half. When the next read of a TLP sent
at the full stream rate is due, two cells count on port 0 and one on ports 1
to 4, which sets the sizes in the following table.

================================ ============== ==============
Item                             Port 0         Ports 1 to 4
================================ ============== ==============
Cells per cycle at stream rate   1              1/2
Cycles a cell counts             2              3
Skid cells of 256 bits           3              2
Output register                  256 bits       128 bits
TLP slots                        4              3
================================ ============== ==============

One skid cell fewer would pace port 0 at two cells in three cycles and ports
1 to 4 at one cell in three, both below the link rates (0.82 and 0.41 cells
per cycle).

No pacing from flops does better with less storage, counting the output
register as storage too. A cell holds storage from its grant until the cycle
after its last beat has been accepted, because ``i_tx_ready`` can stall every
beat in between. On port 0 that is four cycles for one entry, so three
entries of 256 bits allow at most 0.75 cells per cycle. On ports 1 to 4 a
cell holds both halves for four cycles and its upper half for a fifth. With
four halves of 128 bits a read then needs two free halves, which limits reads
to two in every five cycles (0.40 cells per cycle). Five halves (two skid
cells and the output register) and four entries on port 0 are therefore the
least storage that meets the link rates.

A head free takes the request port for one cycle, so a TLP sent at the full
stream rate may be followed by one idle cycle. That is within the link rates
(126 Gb/s of 153.6 Gb/s on port 0, 63 Gb/s of 76.8 Gb/s on ports 1 to 4).

6.4 Head free and credit return
-------------------------------

Each launched TLP holds a TLP slot (head cell and the credits to return) until
its head cell is freed. Slots are freed in launch order, so the oldest slot
always names the next head to free. When the end beat has left the output
register, the head cell is freed with ``RD_FREE`` from the next cycle on,
ahead of the reader's requests. The descriptor's credits are presented on
``o_ret_*`` from the cycle after that free is granted and are held until
``i_ret_ready`` is high. The next head free waits while ``o_ret_valid`` is
high, even in the cycle in which the return is taken, so ``i_ret_ready``
reaches only flops. Because a head free and a read share the request port, a
one-cell TLP needs two request cycles anyway, and the wait costs little
throughput. No TLP is launched while every TLP slot is held. A slot is held for
about 7 cycles by a one-cell or two-cell TLP. Four slots keep two-cell TLPs
back to back on port 0, and three let ports 1 to 4 send one-cell TLPs at the
link rate.

6.5 Link-down
-------------

``i_link_up`` is registered before the launch decision, and ``o_tx_valid`` is
the output register's valid gated by ``i_link_up``. Every TLP launched up to
and including the cycle in which ``i_link_up`` falls is dropped whole: its
remaining beats are drained with ``o_tx_valid`` low, and its cells are freed
and its credits returned as for a TLP that was sent. The consumption of a TLP
launched in the cycle in which the link falls is not reported, because
``csw_fc`` clears the partner credits at the end of that cycle. The first
launch after ``i_link_up`` rises is in the following cycle at the earliest.

6.6 Latency
-----------

On an idle port a head valid in cycle h is launched in cycle h, its head cell
is requested in cycle h+1, its data returns in cycle h+3 and ``o_tx_valid``
is high in cycle h+4.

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
