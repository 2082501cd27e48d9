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
otherwise.

The units are listed in the following table.

=============== ========= ======================================================
Unit            Instances Job
=============== ========= ======================================================
``csw_ingress`` 3         Receive pipeline of port 0 or of a pair of ports 1
                          to 4 with one shared header decoder, malformed
                          checks, routing, cell writing, broadcast copies
                          (port 0), decision and enqueue
``csw_store``   1         Cell and link RAM banks, free lists, preallocation,
                          bank scheduling, chain discard
``csw_queue``   1         Fifteen ordering lists, descriptor RAM, posted stamps
``csw_fc``      1         Credit windows and accounting, UpdateFC scheduling,
                          partner credits
``csw_egress``  5         Class arbitration, credit check, chained cell reads,
                          width conversion, TX stream
``csw_cfg``     1         Five Type 1 configuration spaces
``csw_err``     1         Local TLP writer, link enables, error events
``csw_svc``     1         Hot-plug slots, INTx wires, PME_TO_Ack gathering,
                          captured slot power
=============== ========= ======================================================

Ports are numbered 0 (upstream) to 4. Sources of TLPs are the five ingress
ports and the local writer (source 5). A broadcast copy returns its cells
to the replication reserve as source 6. Classes are posted (0), non-posted (1)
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

2.1 Writers and Readers
-----------------------

Every writer holds three preallocated cells (``o_pre_cell``), valid together
(``o_pre_valid``). A writer appending to a chain writes cell ``pre_cell[0]``
with link ``{pre_cell[1], pre_cell[2]}`` and ``wr_pop`` set, which consumes
``pre_cell[0]`` when granted. A rewrite of a cell already owned (head rewrite,
completion in place) has ``wr_pop`` clear. Write requests are granted in the
same cycle (``o_wr_gnt``), and a writer holds its request until granted.
Writes of one writer are granted in the order requested.

A cell may be read only after its last write has been granted. Readers request
a cell (``i_rd_req``, ``i_rd_cell``) and are granted in the same cycle. Data and
link are on ``o_rd_data`` and ``o_rd_link`` with ``o_rd_valid`` in the cycle
after the grant (``RD_LAT`` = 1), and in that cycle only, so the reader must
take them into its own registers then. Because a link names two cells ahead
and a descriptor carries the first two cells, a reader can request one cell
per cycle along a chain, and it keeps the cell named by each link in its own
next-cell register.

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

An ``RD_FREE`` still takes its bank's grant for the cycle, so each bank frees
at most one cell per cycle.

The egress reads the head cell with ``RD_READ`` and every other cell with
``RD_READ_FREE``. The head cell stays owned until the TLP's last beat has been
accepted and is then freed through the egress's head-free request
(``i_head_free``, ``i_head_cell``, ``o_head_gnt``), which is served as an
``RD_FREE`` on the last reader slot (section 2.2) and never takes a cycle of
the egress's own reader slot (section 6.4).

2.2 Bank Slots
--------------

Each bank serves one access per cycle among four writer slots and four reader
slots. A downstream port needs at most half a cell per cycle in each
direction, so ports 1 and 2 share one slot of each kind and ports 3 and 4
another. The slots are listed in the following table.

==== ======================= =======================
Slot Writer slot             Reader slot
==== ======================= =======================
0    ingress 0               egress 0
1    ingress 1 and 2         egress 1 and 2
2    ingress 3 and 4         egress 3 and 4
3    local writer (source 5) discard engine, head frees
                             of egress 0 to 4
==== ======================= =======================

Within a pair the two members take turns: when both request, the member that
was not granted last goes first, and the turn passes only when the slot is
granted. The preferred member is passed over when a writer takes its bank in
that cycle and the other member's bank is free of writers. The preferred
member would have lost the cycle anyway, and its bank owes the readers the
next cycle as if it had requested, so its bound does not grow. Which banks a
writer takes is known from the writers' cell numbers, egress 0's cell number
and each bank's two owed flags before any pair member is picked, so the grant
stays in the request cycle.
The slot's cell, data and link come from the chosen member through one 2:1
multiplexer, and every bank has one 4:1 write multiplexer over the four
writer slots.

Each grant must fit between the input and output delays of the layout
(section 13.2), so the scheduler is built to keep the pair skips off most of
the grant path. A member's bank is found busy by comparing it with the bank
of each writer picked in its slot, not through the banks' own flags. Every
bank arbitrates its readers once for each of the four combinations of the two
pair skips, from the request vector that combination gives, and the real
skips select the grants of the ports as the last step. The state and the
macro access of a bank follow the real requests. The round robins of the
writer slots, the reader slots and the last reader slot give one-hot grants,
and each keeps a mask of the slots at or above its priority position.

At 95% of both links of a pair, the pick avoids about a third of the slot
cycles that were lost to writers. It costs about 90 cells in the store.

The last reader slot is shared by the discard engine and the head frees of
the five egress ports. One of the six requests is picked by round robin
before the bank arbiters, and the turn passes only when the slot is granted.
A head free needs no macro access, and the discard engine is idle except for
dropped and flushed chains, so the slot is mostly free. Moving the head frees
here takes one cycle in ten from each egress reader slot for 256-byte writes,
which a pair needs at its full link rate (section 6.3).

Writers go first, round robin among the writer slots, because an ingress has
only a few cells of buffering while a reader has its prefetch buffer. Egress 0
is the exception: on a bank that only the pair writer slots want, it goes
ahead of them. Each bank keeps two owed flags. When a writer wins over a
waiting reader, the reader slots take the bank in the next cycle, round robin
among themselves, and when a reader wins over a waiting writer, the writer
slots take the next cycle. Egress 0 goes ahead only on a bank that owes
neither group, so under full contention the two groups alternate.

Egress 0 must go ahead because it has no slack. It reads 17 cells per 20.4
cycles for 512-byte writes at 126 Gb/s, 0.83 of its slot, while four
downstream ports writing upstream take each bank in about one cycle in five.
With writers first, about one read in five lost a cycle, the slot was asked
for nearly every cycle, and the upstream link carried about 91% of its rate
in ``test_dma_write_four_ports``. With egress 0 ahead it meets the 95%
target, with the share measured in the README, section 4. In
that traffic each downstream port carries a quarter of the upstream rate,
about half of its link, so the cycle its writer waits costs it no rate. Egress
0 never goes ahead of ingress 0, which needs 0.84 of its own slot at the same
rate, nor of the local writer. A grant that goes ahead moves the reader round
robin past egress 0 like any other grant of egress 0. The rule puts a 2-bit
bank compare of egress 0's cell in front of the pair picks. That cell can come
straight from the macro output of the grant before (section 6.2), as the pair
members' cells can, so the path from the macro to the bank grant grows by the
compare and two gates.

The worst-case wait, counted in cycles from the first cycle of a request to
its grant (0 when granted at once), follows from three other slots of the same
kind, each followed by a cycle of the other kind, plus, for a pair member, the
whole wait of its partner ahead of it. A grant of egress 0 ahead of the pair
writers counts as one such cycle of the other kind, because the writers are
owed the next cycle, and as the turn of egress 0 among the readers, so no
bound grows. The bounds are listed in the following table.

========================= ==================== ==================
Slot member               Worst-case wait      Measured worst
========================= ==================== ==================
Ingress 0                 7 cycles             7
Ingress 1 to 4            15 cycles            13
Local writer              7 cycles             7
Egress 0                  7 cycles             7
Egress 1 to 4             15 cycles            13
Discard engine            47 cycles            not measured
Head free                 47 cycles            19
========================= ==================== ==================

A head free or the discard engine can find the five other requests of the
last reader slot granted ahead of it, each after its own worst wait, which
gives 5 x 8 + 7 cycles. The measured figures are the largest seen in the store unit tests
``test_bank_contention`` and ``test_pair_contention``, in which all six
writers and five readers run at full rate, and every store unit test checks
the bounds. ``test_egress0_ahead_of_pairs`` has the pair members write chains
that egress 0 alone reads, and checks that egress 0 is granted whenever only
pair writers want its bank and no request was refused there in the cycle
before. A bound is reached only when all slots of one kind meet on one
bank in consecutive cycles. The allocator spreads each writer's cells over
the banks (section 2.4), so the mean wait in those tests stays under 3 cycles.

Read data is not registered in the store. For each reader slot the store
registers the bank of the granted read (2 bits), the pair member (1 bit) and
whether the grant read the macro (1 bit). In the next cycle these select the
slot's cell and link through a 4:1 bank multiplexer. The path is the macro's
clock to output (0.22 ns), the 4:1 multiplexer and the reader's register
enable, so the reader takes the cell at the end of the cycle after the grant.
Both members of a pair see the same ``o_rd_data`` and ``o_rd_link`` wires, and
``o_rd_valid`` is raised only for the member that was granted. The discard
engine takes the link only, into its own link registers (section 2.5).

2.3 Free Lists
--------------

Free cells are held per bank as row numbers. A bank's free rows are found in
the places listed in the following table.

================== ===========================================================
Place              Contents
================== ===========================================================
Fresh counter      Rows not yet handed out since reset, from the counter up
Free register      The row freed by the last grant, registered
Out stage          Up to two rows ready for allocation
In stage           One row waiting for a second to make a list word
List RAM           Words of two rows, used as a stack
================== ===========================================================

The counter starts past the rows taken by the writers' preallocation at reset
and hands out rows until it reaches the end of the bank. It is never reused,
so the list RAM needs no initialization and the store is usable in the first
cycle after reset. The allocator takes the lowest out-stage row first, and a
fresh row when the out stage is empty.

A freed row is registered in the cycle after its grant. It then fills an
empty lane of the out stage. When the out stage is full, or is being refilled
from the RAM, the row goes to the in stage, and a second row completes a word
that is written to the list RAM. An empty out stage is refilled from the in
stage and the free register, or, when nothing is staged, by a read of the top
word of the list RAM. The word is loaded into the out stage from the macro
output, so two cycles pass between an empty out stage and its refill from
the RAM. The RAM is never read and written in the same cycle, because a write
needs a full out stage and a read an empty one, so one single-port macro
serves both. Every RAM control signal comes from registers.

The list RAM is a ``fakeram7_256x32`` macro per bank, of which 128 words of
16 bits are used. A freed cell reaches a writer's preallocation three cycles
after its grant at the earliest, so it cannot be rewritten before its read
data has left the macro. An assertion checks that no cell is written within
``RD_LAT`` cycles of its free.

2.4 Allocation
--------------

Each writer prefers one bank at a time and moves to the next bank after each
cell it receives, so consecutive cells of a chain usually fall in
consecutive banks and two writers that meet on a bank drift apart. A writer whose preferred bank
has no row to give moves on in the next cycle. A writer asks when it holds
fewer than three cells or requests a pop. A bank picks one writer per cycle,
and priority among the writers rotates every cycle, the same for every bank,
so a waiting writer is first within six cycles. A writer holding three cells
takes the row only if its pop is granted in that cycle. The pick does not
depend on the write grants, which keeps the bank arbitration and the
allocation in separate logic cones. A store too small to fill every writer
(the four-cell build) serves only the lowest writer that needs a cell.

The write grants come out of the bank scheduler late in the cycle. Each update
that a pop changes (a writer's cells and their valid flags, a bank's out stage
and its fresh counter) is formed both with and without the pop, and the grant
only selects between the two. The free count, the number of cells not owned,
is held as the count before the last cycle's pops and frees, and those pops
and frees are registered beside it. The output adds them back from registers,
so it has the value of a count updated at the grant in every cycle, and no
grant reaches an adder.

Allocation never finds the free lists empty while a writer is short, because
every stored cell is backed by credits (section 5). An assertion checks this.

2.5 Chain Discard
-----------------

A chain that is dropped is given to the discard engine (``i_disc_*``: head
cell, second cell, number of cells written). The engine frees exactly that
number of cells. It reads cells 1, 3, 5 and so on with ``RD_READ_FREE`` to
follow the links, and frees the other cells with ``RD_FREE``, at most one
operation per cycle, sharing its slot with the head frees (section 2.2). The last written cell needs no link and is always freed with
``RD_FREE``, and a cell's link is used only for the cells within the count.
A chain cut by link-down, or a payload shorter than its Length field, ends
without a last flag, and its last written cell names two preallocated cells
that were never written and are still held by the writer. The engine never
reads that link, so those cells stay with the writer.

The link of a walk read is on the macro output for one cycle. The engine
takes ``next1`` into its walk register, or requests it at once, and
``next0`` into its two-entry free queue. A walk read is issued only while the
queue has room for ``next0`` and the walk register is empty, and assertions
check both when the link returns.

2.6 Cell Conservation
---------------------

Every cell is in exactly one state: free (in one of the places of section
2.3), held in a writer's preallocation, or owned (written into a chain and not
yet freed). A simulation-only shadow of each cell's state and a copy of each
list RAM are checked every cycle by concurrent assertions. They find each free
row in exactly one place and each held cell in exactly one writer slot, and
check that allocation takes only free cells, a pop only held cells and a free
only owned cells. The checks hold at every size the store is built for,
including two ports, four cells and two banks.

3. Ingress
==========

The ingress is a pipeline holding up to one TLP per stage and accepts one beat
per cycle while TLPs arrive back to back. Port 0 has one ``csw_ingress``
instance of its own. Ports 1 and 2 share a second instance, and ports 3 and 4
a third, in which the two ports keep all their per-port state and share one
header decoder. The budget from the transfer of a one-beat TLP in cycle 0 to
``o_enq_valid`` is 4 cycles:

===== ===========================================================
Cycle Step
===== ===========================================================
1     Beat registered, header parse, snapshot, window compare first
      stage, credit check
2     Head cell write, window compare second stage, route
3     End checks, decision
4     Head rewrite granted where needed, enqueue
===== ===========================================================

On an idle pair the decoder is granted to a header in the cycle it is parsed,
so the budget holds for every port. A header that meets its partner's header
waits at most one cycle for the decoder (section 3.2).

The instance is split into the modules listed in the following table.

====================== ========= =============================================
Module                 Instances Contents
====================== ========= =============================================
``csw_ingress``        3         Decoder arbitration, the ports of the instance
``csw_ingress_decode`` 3         Header parse, malformed checks, window
                                 compares, route
``csw_ingress_port``   5         Intake and beat stage, receive credits, TLP
                                 tracking, slot table, pipeline occupancy
``csw_ingress_wbuf``   5         Cell buffer and store write port
``csw_ingress_decide`` 5         Decision, output stage, UR completion header,
                                 configuration request fields (port 0)
``csw_ingress_bcast``  1         Replication reserve and broadcast copies
                                 (port 0)
====================== ========= =============================================

The ports of ``csw_ingress`` are vectors with one element per port of the
instance (``MEMBERS`` is 1 for port 0 and 2 for a pair). The configuration
request and broadcast ports exist for port 0 only.

3.1 Intake and cell buffer
--------------------------

``o_rx_ready`` is a flop gated only by reset and the port's live link
(section 9.1). It is computed from the next state of the buffer and of the
parse stage, so a beat offered while ready is high always has a place. A beat is resolved (kept or skipped)
in the cycle after its transfer, when its TLP's header has been checked, and a
cell is requested from the store in the cycle after its last beat is resolved.
Cells of one TLP are requested in order, each carrying the two preallocated
cells after it.

On port 0 a beat is a whole cell. It is held in the beat register, from which
the header is parsed, and moves into the cell buffer as it is resolved. The
beat register waits while the buffer is full. On ports 1 to 4 a beat is
written into the cell buffer as it is transferred, and the header is parsed
from the newest entry of the lead lane. No beat is taken while a header waits
for its parse, so that entry still holds it.

The buffer has a lead lane, holding the first beat of each cell and the cell's
state, and on 128-bit ports a tail lane for second beats. The lead lane shifts
on every push, so its newest entry is always entry 0 and a cell is resolved
in entry 0, or in entry 1 when a push moves it in the same cycle.

Each place in the buffer is held from the transfer of its beat to the grant of
its cell. Because ``o_rx_ready`` for cycle t+1 is set at the end of cycle t,
before the store has answered the request of cycle t+1, every lane holds one
entry more than the cells in flight, so that a beat taken in cycle t+1 has a
place even if nothing is granted. The places are counted by cycle in the
following table, for a beat transferred in cycle t and its cell granted at
once.

============ ===== ========== ============================= ==================
Place        Depth Entry bits Held in cycles                Entries needed
============ ===== ========== ============================= ==================
Beat         1     256        t+1 (parse, resolve)          1
register,
port 0
Lead lane,   2     256        t+2 (request and grant)       1 in flight, 1 for
port 0                                                      the registered
                                                            ready
Lead lane,   3     128        t+1 (parse, resolve) and t+2  2 in flight, 1 for
ports 1 to 4                  (request and grant)           the registered
                                                            ready
Tail lane,   2     128        t+1 and t+2 for a second beat 1 in flight (second
ports 1 to 4                  taken in cycle t, because a   beats come every
                              cell has one second beat in   other cycle), 1 for
                              two cycles                    the registered
                                                            ready
============ ===== ========== ============================= ==================

With one place fewer, port 0 would take a beat every second cycle (77 Gb/s
against 126), a downstream port alone would take two one-beat TLPs in three
cycles, and two-beat cells would come in at two beats in three cycles,
against the 0.82 of the stream that a Gen4 x4 link uses. The buffer therefore
has no entry to remove, and it holds 3,328 flops of beats over the five ports.
A pair's write slot takes at most one cell per cycle, so the lanes of the two
ports of a pair could be pooled into about four lead and three tail entries,
which this build does not do.

A longer grant wait lowers ``o_rx_ready`` until the buffer drains, so the
ingress stays correct for any wait. Port 0 needs 0.84 cells per cycle at
126 Gb/s against one per cycle offered by the stream, and ports 1 to 4 need
0.41 against 0.5, which leaves room for occasional waits.

3.2 Shared decoder
------------------

The decoder of a pair takes one header per cycle. This costs no rate, because
every TLP writes at least one cell and the pair's single write slot of the
store already limits the pair to one TLP per cycle. The two ports together
take one-beat TLPs at one per cycle, and a port alone takes them at its
stream rate.

The decoder is granted one cycle ahead. A port asks for it (``o_dec_req_nxt``)
when a header will be in its beat stage in the next cycle and will not wait
there for a reason of its own (all slots full, the configuration barrier, the
replication reserve). The grant is registered and used in the parse cycle,
and the loser's ``o_rx_ready`` for that cycle is already low, because it is
computed from the same grant. When both ports ask, the port that was not
granted last goes first, so a header waits at most one cycle for the
decoder and neither port can starve. A header that waits for its own
reasons does not ask, so no grant is spent on it. Every later beat of a TLP
that starts with a TLP prefix asks as well (section 3.4).

The granted port's header, its link-up vector (section 3.5) and its slot
number go to the decoder through a 2:1 multiplexer whose select is the
registered grant. The decoder's first-stage results (class, credits, checks,
Type 1 conversion, configuration fields) return to both ports and are used
only by the port that parses. The route comes out one cycle later with the
member that holds it, and only that port writes it into its slot.

Each header samples the configuration (windows, bus numbers, enables, link
state and power state) in its own parse cycle, so the snapshot rule of
section 3.3 is unchanged. A header that waits for the decoder takes its
snapshot one cycle later than it would on an idle pair.

3.3 Decode and routing
----------------------

All configuration inputs of a TLP's decode are sampled in the cycle its
header is parsed. Each bridge that a TLP from the decoder's ports can reach has
one comparator set, whose operands are chosen from the Type field as the
following table shows. Port 0's decoder has no set for bridge 0 and compares
only the downstream bridges and the internal bus number. A pair's decoder has
the sets of all five bridges, because port 1 can reach bridge 2 and port 2
bridge 1. A port never routes back to itself, so the claim of the parsing
port's own bridge is masked in the second stage by the member that was
granted, and the Max_Payload_Size, Bus Master Enable, power state and SERR#
Enables of the ingress bridge are picked by the same member.

================ ============================= ===============================
Routing kind     Wide pair (32 bits)           Narrow pairs (12 bits)
================ ============================= ===============================
Memory, message  Address 63:32 against the     Address 31:20 against the
by address       prefetchable base and limit   prefetchable low bits and the
                 63:32                         memory window
I/O              Address 31:12 against the I/O Unused
                 window in bits 19:0
ID, config       Bus against the secondary and Unused
                 subordinate bus in bits 7:0
================ ============================= ===============================

The first stage registers, per bridge, the compare of the upper 32 bits
(above, equal) and of the low bits, so no 64-bit compare is done in one cycle.
The second stage finishes the prefetchable compare, lets the lowest
downstream bridge claim, applies the enables of the snapshot and writes the
route into the TLP's slot. A request at port k that hits bridge k's own window
is unsupported because that window lies within the upstream bridge's windows,
and a request in the upstream bridge's windows but in no downstream window is
unsupported. With windows programmed outside the upstream bridge's windows, a
request for bridge k's own window from port k is sent upstream.

Up to three TLPs per port are held in slots between the parse and the
decision (class, credits, dword count, route, cells, and the completion fields
needed for a UR completion). A slot is taken in the parse cycle (cycle 1) and
given back when the decision is taken (cycle 3). The parse of cycle t checks
the slot count registered at the end of cycle t-1, which still counts the
TLP decided in cycle t, so one-beat TLPs back to back on one port need three
slots. Section 3.6 lists what each slot holds.

A Type 1 configuration request for device 0 on a downstream bridge's
secondary bus is converted to Type 0 in the parse cycle, before its head cell
is written. Only a UR completion (3 dwords) rewrites the head cell at the
decision, and the rewrite is granted before the enqueue. The macro has no
write mask, so the rewrite writes the whole cell. The rest of the first beat
after the completion's three dwords is written as zero, so the held request
stays stable while the cell buffer changes, and on ports 1 to 4 the second
half carries whatever the buffer holds, which is never read. The digest needs no change in either case, because bit 0 of the Type field is a variant bit. No
more cells are stored than the Length field implies, and none for a TLP that
exceeds the credits available. Further beats are accepted and discarded. A
header above the ingress bridge's Max_Payload_Size (at most 512 bytes) is
malformed and stores nothing, so no TLP stores more than 17 cells.

3.4 Decision
------------

The decision of each TLP is one of the following:

* forward: enqueue one descriptor on one egress list,
* local: hand a configuration request to ``csw_cfg`` (port 0 only),
* unsupported non-posted: rewrite the head cell as a UR completion and
  enqueue it on the ingress port's own completion list,
* drop: give the chain to the discard engine (unless no cell was stored) and
  return the credits through ``o_ret_*`` if the TLP consumed any. The data
  credit return is 9 bits wide, because a malformed header can claim up to
  256 data credits. A return is taken when ``o_ret_valid`` and
  ``i_ret_ready`` are both high.

The ingress keeps its own count of credits received per class
(``o_cr_hdr``, ``o_cr_data``) and checks each header against the limits of
``csw_fc`` (``i_cl_*``) in the parse cycle. A configuration request at port 0
is a barrier: the next header is not parsed until the request's decision has
completed, which for a configuration write handed to ``csw_cfg`` means the
write has been accepted. ``csw_cfg`` applies a write accepted in cycle t so
that a snapshot taken in cycle t+1 sees it. Because only one configuration
request is in flight, its fields are held in one register of port 0, and
ports 1 to 4 have none.

The class and credits checked come from the first enabled dword of the header
beat that is not a TLP prefix (Fmt 100b), which is dword 0 of any TLP without
prefixes. A prefixed TLP is malformed and stores nothing, but it carries the
credits of the header behind its prefixes, which can start in a later beat.
Each beat of such a TLP is a cell of its own, so on ports 1 to 4 the newest
lead entry always holds the beat in the beat stage, and each later beat takes
the decoder for one cycle without a parse until the header is found. The
credits are checked and charged in that beat, and the TLP's slot takes its
class, credits and overflow then. A TLP that ends first is charged nothing.

A descriptor written by the ingress carries, for a forwarded TLP, its first two
cells, its dword count, its data credits (``tx_data`` and ``ret_data``), the
Relaxed Ordering bit for completions, ``stamp_src`` and ``ret_src`` equal to
the ingress port and ``ret_cls`` equal to the TLP's class. For a UR completion
``tx_data`` is 0, ``ret_cls`` is the request's class and ``ret_data`` its data
credits.

3.5 Cut and short TLPs
----------------------

A TLP whose end beat was transferred while the link was up is received whole
and decided as usual, even when its header is parsed after the link falls.
Only a TLP still open when the link falls is cut. A cut TLP is abandoned and a
TLP whose payload is shorter than its Length is malformed. Both are dropped
once every cell already requested has been granted, and ``o_disc_cells`` is
exactly the number of cells written. The last written cell's link names two
preallocated cells that were never written and stay with the writer, and a
first beat of a 128-bit port whose second beat never came is not written. On
port 0 a beat of an open TLP still waiting in the beat register when the link
drops is not written either. A cut TLP whose header was parsed while the link
was up has consumed credits, and they are returned. The header of an open TLP
still in the beat register when the link drops consumes nothing and stores
nothing, even if it is parsed after the link has come back.

The same rules hold on every port for a header that waits in the beat stage,
whether for a full slot table, the configuration barrier, the replication
reserve or the shared decoder. A waiting header keeps ``o_busy`` high, so a
one-beat TLP whose header loses the decoder to the partner port in the cycle
its link falls is parsed in the next cycle, decided on the old link and
counted as received by ``csw_fc``, which counts a change of a received count
while the link was up or the ingress busy in the cycle before.

The receive counts (``o_cr_hdr``, ``o_cr_data``) are cleared once the link is
down and the pipeline is empty (``o_busy`` low), so a TLP received whole and
parsed after the fall is still counted against the old link. The link state
of the other ports is sampled with each header beat and used by that TLP's
routing, so a header held before its parse keeps the state it was received
under, and ``o_route_up`` includes it while it waits.

3.6 Registers
-------------

Every register array and every copy of a beat in the ingress covers a cycle of
the budget or a handshake that may wait. They are listed per port in the
following table, and the cell buffer is sized by cycle in section 3.1.

===================== ============= ================================================
Register              Flops         Cycle or wait it covers
===================== ============= ================================================
Beat register, port 0 256           The parse cycle (cycle 1), in which the header is
                                    checked before its cell is resolved. It is one
                                    of the three places that port 0 needs
Beat stage control    about 20      The same cycle on every port (markers, enables,
                                    link-up vector of the header beat)
Cell buffer           see 3.1       From the transfer to the grant of each cell
Slot table, 3 slots   about 118     From the parse (cycle 1) to the decision (cycle
                      per slot      3) of one-beat TLPs back to back. A slot keeps the
                                    header fields of the decision and of a UR
                                    completion (64), the route, the first
                                    three cells (the third names the discard walk
                                    of a UR completion's payload), the cells
                                    written and pending, the end flags and the
                                    link-up vector of the snapshot
Received counts       60            The base specification's received counters of
                                    three classes (8-bit header, 12-bit data),
                                    which ``csw_fc`` reads for its advertisement
                                    and the receipts of ``o_rx_idle``
TLP being received    36            Cells, dwords and limits of the open TLP, which
                                    its later beats need after the parse
Output stage          about 130     Cycle 4 and every cycle that an enqueue,
                                    configuration request, discard or credit return
                                    waits for its ready. It holds the descriptor and
                                    the UR completion fields after the slot has
                                    been freed, and its outputs leave from flops
Decoder, second stage 50 on port 0, The window compare split over cycles 1 and 2
                      58 per pair
Configuration request 65, port 0    From the parse to the acceptance by ``csw_cfg``,
                      only          one request at a time behind the barrier
Broadcast copies      about 150,    The first two cells of each copy and the
                      port 0 only   replication reserve, one broadcast at a time
===================== ============= ================================================

Like the cell buffer, the slot tables of a pair could be pooled, because the
two ports parse one header per cycle together. Each port keeps its own table
in this build, because its TLPs are decided in their own order and a port
alone still takes one-beat TLPs in every cycle.

4. Ordering Queues
==================

4.1 Structure
-------------

Each egress port has a posted, a non-posted and a completion list. Each list
keeps its whole head descriptor (``desc_t``, 60 bits) in flops, with a valid
flag and its tail cell, and a non-posted or completion list also keeps an
eligibility flag. The other descriptors of a list live in a descriptor RAM of
four banks of 256 entries, indexed by cell like the store: the entry of a
queued TLP's head cell holds the descriptor queued behind it. An enqueue
behind a non-empty list is one RAM write, at the entry of the tail cell, and a
dequeue is one RAM read, at the entry of the head cell.

One enqueue is taken per cycle for the whole queue. A taken enqueue that
finds its list empty loads the head flops in the same cycle, and everything
that needs the posted counts (the stamp, the eligibility and the RAM write
behind a non-empty list) is done one cycle later by the stamp stage, from
registered state. The posted-count multiplexers are used by the stamp stage
alone. A dequeue (``i_deq``) only gates register loads, so the egress's launch
decision is followed by no queue logic in the same cycle.

The unit is split along its stages into the modules listed in the following
table. Each module is one file, and ``csw_queue`` connects the others by name.

===================== ========================================================
Module                Contents
===================== ========================================================
``csw_queue``         Head and tail flops, list flags, head loads and the
                      enqueue bypass, outputs, port occupancy, the shadow
                      lists that check order and stamps in simulation
``csw_queue_enq``     Round-robin choice of one enqueuer per cycle
``csw_queue_stamp``   Stamp stage, posted counts, eligibility flags of the
                      non-posted and completion heads
``csw_queue_ram``     Descriptor RAM banks, the pending tail write, next-head
                      read arbitration and the read data register
===================== ========================================================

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

The idle path of the budget in section 3 is unchanged in the queue: the head is valid in
cycle 5 and the first egress beat in cycle 8.

4.6 Flush Rules
---------------

The ordering rules were model-checked before the RTL was written (ordering
model document). The same document fixes the flush rules for the containment
unit: the UR completion of a flushed request has ``stamp_src`` equal to the
flushed port, its stamp taken from ``P_enq`` of the requester's port when it
is enqueued, ``ret_src`` equal to the requester, ``ret_cls`` non-posted and
``ro`` 0, and the flush makes no UR completion until the flushed port's
ingress has enqueued everything it received before link-down.

4.7 Port Occupancy
------------------

``o_port_empty[e]`` is high when none of the three lists of egress port e
holds a descriptor and no enqueue to port e is in the stamp stage. A list
whose next head is still on its way from the descriptor RAM counts as holding
it. The flag is decoded from flops, so it describes the lists as they stand
at the start of the cycle. An enqueue taken in cycle t is listed from cycle
t+1, and in cycle t its enqueuer still holds it and reports itself busy, so
no cycle exists in which a TLP accepted for port e is seen by neither.

4.8 Registers
-------------

Every register array of the queue is kept for the cycle it covers, as listed
in the following table. The figures are register bits of the RTL for the
default build, where a descriptor (``desc_t``) has 60 bits, a posted count 11,
and there are 15 lists, 5 egress ports and 6 sources. ``make size`` counts the
unit's flops after synthesis (section 10).

====================== ===== =====================================================
Register               Flops Cycle it covers
====================== ===== =====================================================
Head descriptors       900   The launch. The egress chooses and launches from
                             the head flops in the cycle a head is eligible,
                             with its cells and credits, so the idle path reads
                             no RAM. A head fetched at launch from the slot of
                             the previous head cell can find that cell reused
                             after a long credit stall (AR-01) and costs two to
                             three cycles of the idle path (AR-02).
Posted counts          550   The stamp stage and the departure. ``P_enq`` gives
                             the stamp and ``P_deq`` the eligibility in the
                             cycle after an enqueue or a read head, and a posted
                             departure advances ``P_deq`` in its own cycle.
                             Eleven bits keep the modular compare exact
                             (section 4.4).
Tail cells             150   The enqueue. An enqueue behind a non-empty list
                             writes the RAM entry of the list's last cell, which
                             no other state holds.
Pending tail write     71    The stamp stage. The descriptor is taken in one
                             cycle and its stamp is known in the next. The write
                             then waits while a read of its own entry is pending
                             (section 4.3).
Read data              60    The head load. The macro output is valid for one
                             cycle, and the head load, the one-entry compare and
                             the stamp stage start from this register.
Stamp stage            27    The posted-count multiplexers, which are kept off the
                             enqueue path (list, port, class, source, Relaxed
                             Ordering, the stamp of a read head).
List flags             75    Valid, one entry, next head on its way, read not yet
                             issued, and the blockers of the pending write, per
                             list.
Read pipeline          22    The read issue, the macro cycle and the head load
                             (list and bank of the read in flight, the read and
                             enqueue pointers, the cycle skips of section 4.2).
Eligibility            10    A non-posted or completion head that has been
                             reached stays eligible. Posted heads keep no flag.
====================== ===== =====================================================

The posted counts of a port for its own source would never change, because
no TLP goes back out of its ingress port, so they are constant zero and keep
no flops. That leaves 550 of the 660 count flops of a full table. An assertion
checks that no posted enqueue names its own egress port as ``stamp_src``. An
ingress UR completion queued to its own port therefore compares against zero
counts and is eligible at once, which is correct because no posted TLP of that
source can be listed there.

5. Flow Control and Cell Accounting
===================================

Cells are accounted per source and class by whole credit windows. For each
port and class, ``G_H`` and ``G_D`` are the header and data credits granted to
the partner in total: the initial advertisement plus every growth step.
Returning a departed TLP's credits raises the limit without changing the
window, because those credits were counted in the window all along. A window
of H header and D data credits reserves

   W(H, D) = min(R(H, D), 17 H), with R(H, D) = H + floor((D + min(H, D)) / 2)

cells. R covers every way a partner can spend the credits (design review
record, DR-08). The second bound holds because the ingress keeps no cell of a
TLP above Max_Payload_Size (512 bytes), so no stored TLP holds more than 17
cells, a 4-dword header with 512 bytes of payload and a digest
(``a_cells_bounded`` in ``csw_ingress``). It is the tighter one for windows of
32 data credits per header. Stored cells are not added separately. The rule
is ``window_cells`` in ``csw_pkg``, and ``csw_fc`` derives the pool from it.

The reservation of a class never falls below its floor, and the part above
the floor is drawn from the shared pool. The budget is listed in the following
table.

============================================ ========= ======= =======================================
Item                                         Credits   Cells   Reason
============================================ ========= ======= =======================================
Port 0 posted                                29 / 464  275     First target (R, below 17 H = 493)
Port 0 completion                            17 / 544  289     Second target (17 H, below R = 297)
Non-posted, every port                       4 / 2     6 each  12 reads in flight for the second
                                                               target, 30 in all
Ports 1 to 4 posted and completion floors    1 / 32    17 each Base specification minimum at a
                                                               Max_Payload_Size of 512 bytes, 136
Local writer                                           8       Generated messages in flight
Replication reserve                                    51      Three extra copies of a 512-byte
                                                               broadcast
Preallocated cells                                     24      Three per writer, nine for port 0
                                                               (copy lookahead)
Shared pool                                            211     The rest, 12 steps of 17 cells
Total                                                  1024
============================================ ========= ======= =======================================

A growth step is one header and 32 data credits, and every growable class
starts from a floor of 1 / 32, so each step reserves exactly 17 cells. The
pool therefore holds 12 steps (204 cells), and 7 cells stay unassigned.

Credit returns are serialized. Each of the ten returners (the five ingress
ports for dropped TLPs and the five egress ports for departed TLPs) holds its
return on ``o_ret_*`` until ``i_ret_ready``, so its own output register is its
pending entry. One round robin arbiter over the ten returners and the growth
request picks one return per cycle for the whole switch, and one adder adds
it to the limit of its port and class. The ready of the winner is a register
set in the cycle after it was picked, so it never depends on that cycle's
valid, and the fields captured at the pick are the fields held at the
transfer. The timing of one return is given in the following table.

===== =====================================================================
Cycle Step
===== =====================================================================
t     Return valid, picked by the arbiter, fields registered
t+1   ``i_ret_ready`` high, transfer, limit read, added and written back
t+2   Limit visible on ``o_cl_*``, ``o_upd_req`` may rise after its spacing
===== =====================================================================

A returner can therefore transfer at most every second cycle, and a return
is taken within 11 cycles of being offered. Two egress ports that finish TLPs
of one source and class in the same cycle are both held and both counted, so
no return is ever dropped. The whole switch returns at most one TLP per
cycle, which is well above the rate the credit windows allow (together about
0.5 headers per cycle over a 300-cycle loop). A return counts whatever the
state of its port's link, because the limits of a port are reloaded only by
its restart (section 5.1). Returns to the local writer (source 5) are taken
and dropped. An assertion checks, per port and class, that the credits
accepted at the handshakes equal the credits added to the limits.

The completion window of port 0 is 17 headers and 544 data credits, two
completions more than first planned. The loop of a 512-byte completion,
measured by the second-target test, is about 322 cycles rather than 313,
because the credits return only when the completion has left its downstream
port at 63 Gb/s. With 15 headers the completions filled 94.95% of the
upstream rate.

``o_upd_req`` for a class rises when its limit differs from the value last
acknowledged and at least 16 cycles have passed since that class's last
acknowledge (4 cycles for the posted class of port 0), and every 18,000
cycles regardless. ``o_cl_*`` and ``o_upd_req`` are driven from registers. Partner limits are taken from ``i_pfc_*``, with
zero in an InitFC meaning infinite, and the credits consumed are counted from
``i_tx_cons_*``. A consumption reported in cycle t is reflected in
``o_tx_*_avail`` in cycle t+1. The consumed and available counts of one port
share one consumption path and one UpdateFC path, because only one class
launches and one class is updated per cycle. An UpdateFC is reduced by the
consumed count from registers, and a launch of the same class in the same
cycle is taken off through the consumption subtractor, so no adder follows
another behind the egress decision.

The posted window of port 0 has the least margin in the switch. A 256-byte
write with a 4-dword header is 280 bytes on the wire, 10.7 cycles at the
upstream rate of 26.25 bytes per cycle, so the 29 headers cover 309 cycles of
the partner's credit loop. With a spacing of 16 cycles the second of two
returns that arrive close together waited up to 19 cycles for its UpdateFC.
Writes from port 0 to both ports of one pair at their full link rate end
together often, and their longest loop reached 313 cycles. The posted class
of port 0 therefore uses a spacing of 4 cycles, so its request rises 5 cycles
after an acknowledge at the earliest, against 17 for every other class. The
window and its reservation are unchanged.

An UpdateFC DLLP is 8 bytes, 0.3 cycles of the upstream link. At the shortest
spacing it takes at most 6.1% of the transmit direction of port 0, against
1.8% with 16 cycles. A request also needs a changed limit, so for 256-byte
writes at the upstream rate there is at most one UpdateFC per write, 2.9% of
the link. The 6.1% bound is reached only while the root complex sends posted
TLPs of under 131 bytes back to back. The other classes keep 16 cycles,
because the growable windows are judged on the timing of their acknowledges
(section 5.2) and the completion window of port 0 was sized with the longer
spacing in its measured loop.

A larger posted window was the other choice. One more write (30 / 480) needs
10 more cells, against the 7 left unassigned, so the completion window of
port 0 would have to drop to 16 / 512 to free 17 cells, one header above the
15 that filled only 94.95% of the upstream rate. Thirty headers would also
cover only 320 cycles, 7 cycles above the longest loop. The shorter spacing
leaves the loop 10 cycles inside the 309 that 29 headers cover, costs no cell
and saves two flops. The figures measured by ``make test`` over 30,000
cycles at seed 1 in ``test_returns_within_pair`` (plain) and
``test_returns_within_pair_with_drops`` (every sixteenth write unroutable)
are listed in the following table, with waits and loops as mean / maximum
cycles.

============================================ ============ ============
Figure                                       Spacing 16   Spacing 4
============================================ ============ ============
UpdateFC wait after a return, plain          2.6 / 19     3.0 / 7
Partner's credit loop, plain                 291.6 / 313  292.9 / 299
UpdateFC wait after a return, with drops     6.4 / 19     2.7 / 7
Partner's credit loop, with drops            290.5 / 311  286.9 / 298
Posted credit stall cycles of port 0, plain  14           0
Posted credit stall cycles, with drops       41           0
============================================ ============ ============

5.1 Receive Idle and Restart
----------------------------

A port's receive state is restarted only by ``i_restart``, which the flush
pulses when everything received on the old link has left the store. The
restart loads the initial limits and clears the growth steps and the partner
credits. No UpdateFC is requested while the link is down. Partner credits are also
cleared when ``link_up`` falls, as before, because the egress stops launching
then. The ingress clears its own received counts while its link is down.

``o_rx_idle`` of a port is high when every TLP received on the port has been
returned. A counter per port (6 bits, enough for the 50 headers of port 0)
counts TLPs received and not yet returned. The ingress raises one header
count per TLP and at most one per cycle, so a change of bit 0 of any class's
received count is one receipt. The ingress clears its counts once its link
is down and ``o_busy`` is low (section 3), so a change counts when the link
was up or the ingress busy in the cycle before. This also counts a TLP taken
in the last cycle of the link, and a header of a pair that waited for the
shared decoder while the link fell. Every return, from an ingress drop or an egress departure, gives
back one header and lowers the counter when it reaches the adder. A return
held at a returner, one in the adder stage, and a growth step on its way to
the port's limits keep ``o_rx_idle`` low. The adder stage keeps its port
decoded in one flop per port for this output. Synthesis would otherwise share
the decode with the limit enables and put the growth judgement on the path to
``o_rx_idle``.

Because every credit of the port is back before its restart, the limits equal
the initial window plus the growth steps at that moment, so reloading them
loses nothing that a partner holds, and no return of the old link reaches the
new limits. Assertions check that a restart comes only while the link is
down, with no return or growth request of the port in flight, and that the
limits hold their initial values after it. ``csw_top`` checks that
``o_rx_idle`` is high at every restart. The counters, the 15 flops of
received bits and the compares add about 260 cells to the unit.

5.2 Growth
----------

Growth is decided per class from a snapshot, a limit the partner has been
sent. At link-up the snapshot is the InitFC value. After each judgement, or
after the step it granted has reached the limit, the snapshot is the limit of
the next acknowledged UpdateFC. A class is stalled when one of the following
holds.

* Its received header count reaches the snapshot within 288 cycles of the
  acknowledge, which covers the 240-cycle link loop and the reception of one
  or two TLPs. An acknowledged UpdateFC with a higher limit cuts what is left
  to 232 cycles, shorter than any link loop, so the partner cannot reach the
  snapshot with credits that were sent after it. Both deadlines are counted
  in ticks of 8 cycles and may end up to 7 cycles early. The judgement reads
  the received count one cycle late, so a count that reaches the snapshot
  within 280 cycles of the acknowledge (224 after a cut) is always seen, and
  one that reaches it up to 8 cycles later may be. A snapshot that
  outlives its deadline unspent shows a partner with credits to spare, and
  the class is no longer counted as stalled.
* Its received header count equals its limit and no changed limit waits for
  an UpdateFC. The partner then holds no credit at all and none is on its
  way, so the class is stalled at once, whatever its snapshot.

Header credits suffice for both tests, because the floors of ports 1 to 4
carry 32 data credits per header, so data never runs out before headers. The
growth rules are listed in the following table.

========================== ===================================================
Rule                       Value
========================== ===================================================
Growable classes           Posted and completion of ports 1 to 4
Step                       One header and 32 data credits, 17 cells
Growth when stalled        Doubles the header window (1, 2, 4, 8, 9 headers),
                           within the cap, the pool and the share
Share                      12 steps divided by the number of classes stalled
                           lately (12, 6, 4, 3, 2, 2, 1 and 1 steps for 1 to
                           8 classes)
Past the share             One step per judgement, and only while no stalled
                           class is below the share
Reclaim                    With the pool empty and a stalled class below the
                           share, a class above the share gives back one step
                           for each of its departing TLPs of 32 data credits,
                           whose return is withheld from the limit
Cap                        160 cells, 9 headers and 288 data credits (153
                           cells)
Release                    Steps return to the pool at the port's restart
========================== ===================================================

Stalled classes are judged one at a time in round robin order, and a new
judgement waits until the growth request before it has been taken. A step is
taken from the pool when it is decided and reaches the limit through the
return adder within a few cycles. A step decided before a link-down still
reaches the limit, and no step is decided while the link is down. The
judgement sees each class's link state and received header count registered
one cycle earlier, because the ``link_up`` and ``i_cr_hdr`` inputs arrive too
late for its depth. The grant checks the ``link_up`` input itself, so a class
whose link falls in the cycle it is picked takes no step and the next
judgement picks again. A step is therefore never taken for a count whose link
falls in the cycle after the count rises.

A judgement on a count one cycle old is the judgement on the current count
made one cycle later, apart from the end of a deadline, for the following
reasons.

* A received count only rises, and never passes the current limit. A count
  that has reached the snapshot or the limit one cycle ago has reached it
  now, so the old count never shows a stall that the current one does not.
* The limit and its pending UpdateFC are read as they are now. A return
  that raised the limit in the meantime makes the class not spent, which is
  the current view.
* A deadline ends one cycle earlier for the count, which the tick of slack
  it already has covers.
* The snapshot state is reset while the link is down, and the judgement
  resumes only in the second cycle of the link, when the registered count
  was taken with the link up. The ingress clears its counts while the link
  is down and its pipeline empty, so a count of the old link never reaches
  a judgement of the new one, also when it clears them in the last cycle
  before link-up.

A withheld return still counts as returned for the receive idle counter
(section 5.1), and the return assertion counts it as taken. Reclaim needs the
class's partner to keep spending, because advertised credits are never taken
back, so a class whose credits lie unspent (for example completion credits
grown for reads that have ended) keeps its steps until its port restarts.
Port 0 does not grow. Its windows are sized for the targets, and its cap of
300 cells would allow at most one posted step. The non-posted class never
grows. A class that goes idle keeps its credits.

A spent window is grown within a bounded time when the pool, the cap and the
share allow a step. The cycle the ingress takes the header beat of the TLP
that spends the last header credit is cycle 0. The steps to the UpdateFC
request are listed in the following table.

=========== ===================================================================
Cycle       Step
=========== ===================================================================
1 to 3      Header parsed (the shared decoder of a pair may add a cycle), the
            received count rises
4 to 108    Judged on the count registered in the cycle before, after at
            most seven other stalled classes whose requests are each taken
            within 13 cycles
5 to 119    Growth request taken by the return arbiter (at most 11 cycles)
7 to 121    Limit written, ``o_upd_req`` may rise
7 to 138    ``o_upd_req`` high, after at most 16 cycles of spacing from the
            previous acknowledge of the class
=========== ===================================================================

The bound is therefore 138 cycles to the request, well inside the 1,500
cycles from the spend to an UpdateFC with a grown limit that the
specification sets. The flow control unit test ``test_spent_window_grows``
(``make test``) measured 5 cycles for every growable class, with the limit
left standing from 40 to 3,001 cycles before the spend. The unit test
``test_spent_count_seen_late`` checks that a spent floor's limit rises in the
fourth cycle after its count, that no step is taken when the link falls in
the cycle after the spend, and that counts of the old link still present at
the restart and in the last cycle before link-up grow nothing. A class whose TLPs cannot leave is
grown like any other, within its share, because its partner is stalled.

The 288-cycle deadline sets the longest loop that the first rule sees. A
partner whose TLPs reach the core more than about 280 cycles after the
acknowledge of a limit it waits for is not found stalled by that rule, and
grows only when it has spent its whole limit and no return is pending. The
deadline is not made longer, because a partner that keeps credits in hand
would then reach a snapshot with credits of a later UpdateFC and grow without
need. A link loop shorter than 232 cycles can grow a class that is not
stalled, which costs pool steps but never a credit.

The rate a single downstream port is designed to reach for 512-byte posted
writes upstream is its link rate, 63 Gb/s including framing. One such write
is 536 bytes on the wire, 41 cycles at 63 Gb/s. The credit loop seen by the
partner is about 320 cycles: 41 cycles of reception, 4 cycles to the
decision, 21 cycles of transmission at 126 Gb/s upstream, 5 cycles for the
head free and the return, about 10 cycles of UpdateFC spacing on average and
the 240-cycle link loop. The link rate therefore needs 8 headers, and the cap
gives 9. Four ports writing upstream together share the floors and the pool,
4 + 12 = 16 headers (4 each), against about 16 to 17 needed to keep the
upstream egress at 126 Gb/s with the longer loop of a shared egress.

The measured rates are listed in the following table.

=============================================== ============================= =====================
Case                                            Measured                      Run (``make test``)
=============================================== ============================= =====================
One endpoint writing 512-byte writes upstream   63.0 Gb/s, window 9 / 288     Flow control rate run
Four endpoints writing together                 109.8 Gb/s, 27.5 Gb/s each    Flow control rate run
Four endpoints after port 1 alone at its cap    110.2 Gb/s, 27.5 to 27.7 Gb/s Flow control rate run
Four endpoints, ``test_dma_write_four_ports``   Windows 4 / 128 each; the     Top level
                                                rates are in the README,
                                                section 4
Spend of a whole window to the grown request    5 cycles, every growable      Flow control unit
                                                class                         test
=============================================== ============================= =====================

With four endpoints the upstream egress, not the credits, sets the rate. It
meets the upstream link target (README, section 4) because egress 0 goes
ahead of the pair writers on its banks (section 2.2).

5.3 Registers
-------------

Every register array of ``csw_fc`` is listed in the following table with the
cycle that needs it. The figures are flops of the default build.

================================= ===== ======================================
Array                             Flops Cycle that needs it
================================= ===== ======================================
Advertised limits, 8 + 12 bits    300   Every cycle: the link layer samples
per class                               ``o_cl_*`` in the acknowledge cycle,
                                        and the ingress credit check reads
                                        them in each parse cycle
Partner consumed counts, 8 + 12   300   The UpdateFC cycle: a partner limit
bits per class                          is absolute and modular, and the
                                        consumed count rebases it
Partner available counts, 8 + 12  300   The egress launch decision, which
bits per class                          must start from a register
Infinite flags and link-up        35    The launch decision and each UpdateFC
UpdateFC state (dirty, request,   88    The acknowledge cycle and the
4-bit spacing, 2-bit for port 0         spacing after it
posted) per class
Refresh counter                   15    The 18,000-cycle UpdateFC
Return arbiter and stage          47    The transfer cycle after the pick
                                        (pending flags, pointer) and the adder
                                        cycle (port, class, header, data, and
                                        the port decoded again for
                                        ``o_rx_idle``)
Growth state per growable class   208   From a snapshot to its deadline, and
(6-bit snapshot, live, wait,            from a decided step until it reaches
stalled, 6-bit deadline in ticks,       the limit. The received count and
4-bit steps, 6-bit received             link are the inputs of the cycle
count, link)                            before, taken for the judgement
Growth pointer, tick, request     19    The judgement cycle and the arbiter
Receive idle (received bits,      50    Each receipt and return until the
link, 6-bit counters)                   restart of the port
================================= ===== ======================================

In the 8 growable classes the received bit of the receive idle logic and
bit 0 of the growth state's received count load the same input with the
same reset, so a flattening synthesis can keep one flop for both.

The partner counters take 40 bits per class, 600 flops in all, and none can
go. The base specification's limits are modular 8-bit and 12-bit counts, so
each UpdateFC needs the credits consumed to the same width, and the launch
needs the credits available from a register. Keeping the limit in place of
either count takes the same bits. Every class of every port needs its own
count, because any partner can advertise any finite window. The advertised
limits are read by the link layer and the ingress at any cycle, so they
cannot move to a RAM.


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
the TLP to the chain reader. Apart from the heads, the partner credits and
``i_flush``, the decision uses only flops of the egress (link-up, the pending
slot and the TLP slot count), so neither the link-up input nor the read grant
reaches ``o_deq``. ``i_flush`` is expected straight from a flop of the
containment unit.

While ``i_flush`` is high the credit check and the link-up condition are
skipped, so every valid and eligible head is launched in weighted round-robin
order. The ordering eligibility still applies, because a request or completion
must not be flushed ahead of an earlier posted TLP whose UR or drop it could
pass. No consumption is reported for such a launch.

6.2 Chain reading
-----------------

The egress is built of three modules: ``csw_egress_launch`` (section 6.1),
``csw_egress_reader`` (chain reader, skid cells and output register) and
``csw_egress_slots`` (TLP slots, head free, credit return and flush
handover). ``csw_egress`` connects them and drives the TX stream.

The reader requests one cell per cycle, the head cell with ``RD_READ`` and
every other cell with ``RD_READ_FREE``. The first two cells come from the
descriptor, and cell k+2 comes from the link of cell k. That link is on the
macro output only in the cycle after cell k's grant, so ``next1`` is either
requested straight from ``i_rd_link`` in that cycle or kept in the reader's
two-entry next-cell queue. A TLP launched while the reader is busy waits in a
pending slot and is loaded in the cycle in which the last read of the TLP
ahead is granted, so consecutive TLPs are read without a gap. The last flag
and dword count of each cell come from its link entry and give the end marker
and the dword enables.

6.3 Skid cells and output register
----------------------------------

``o_tx_data``, ``o_tx_dwen``, ``o_tx_sop`` and ``o_tx_eop`` are driven by an
output register of one beat. A cell read in cycle g is on ``i_rd_data`` in
cycle g+1 and is taken at the end of that cycle. It goes straight into the
output register when no earlier cell waits and the register moves, and into
a skid cell otherwise. Ports 1 to 4 send the lower half of a cell first. A
cell whose lower half goes straight into the output register is written into
a skid cell as well, and its upper half is sent from there. A last cell of at
most four dwords goes out in one beat. The start flag is not stored with a
cell: a beat loaded into the output register starts a TLP when the beat
loaded before it ended one, which also holds for the beats of a dropped TLP.
The output register moves when it is empty, when ``i_tx_ready`` is high, or
while a cut TLP is drained, and ``i_tx_ready`` reaches nothing else.

Reads are paced from flops only. A cell counts from the cycle after its grant
until its skid cell is released, which is when the cell enters the output
register on port 0, and on ports 1 to 4 when its upper half has entered the
output register, or its lower half for a last cell of at most four dwords. A
cell that goes straight into the output register counts for its return cycle
only. A read is requested only while fewer cells count than there are skid
cells. Every counted cell therefore finds a free skid cell if the output
register stalls, and an assertion checks that a returning cell never finds
the skid cells full.

Two skid cells are enough on every port. The sizing by cycle, for a read
granted in cycle g with the stream ready, is given in the following table.

============================ =================== =============================
Cycle                        Port 0              Ports 1 to 4
============================ =================== =============================
g                            Read granted        Read granted
g+1                          Cell on the macro   Cell on the macro output,
                             output, counted,    counted, lower half into the
                             into the output     output register, cell into a
                             register            skid cell
g+2                          Next cell's turn    Upper half into the output
                                                 register, skid cell released
g+3                                              Next cell's lower half due
============================ =================== =============================

On port 0 a cell counts for one cycle, so with two skid cells a read is
requested in every cycle and the port reads one cell per cycle, against 0.82
for its link. If the output register stalls in the return cycle of cell A,
cell A and the cell granted in that cycle are the two counted cells, and both
find a skid cell. With one skid cell port 0 would read one cell every two
cycles.

On ports 1 to 4 a cell counts for two cycles at the stream rate. In cycle g+1
one cell counts, so the next read may be requested in g+1 and is due by g+2,
which leaves one cycle of grant wait at the full stream rate of half a cell
per cycle. The link rate of 63 Gb/s is 0.82 of the stream, so on average the
link pauses for one cycle in five and each pause adds a cycle of slack. With
one skid cell a port would read one cell every three cycles, 0.33 cells per
cycle against the link's 0.41.

The ports of a pair share one reader slot. Two links at 63 Gb/s carrying
256-byte writes need 2 x 9 reads per 21.3 cycles, 0.84 of the slot's cycles.
When the head frees also took the slot, the demand was 2 x 10 per 21.3
cycles, 0.94, and port 0's writes of the same traffic take each bank in about
one cycle in five ahead of the readers. The pair then fell behind its links
by a fraction of a beat at each lost cycle, and port 0 stalled for posted
credits (``test_returns_within_pair``). The head frees are therefore served
on the store's last reader slot (section 2.2), which adds no storage. A third
skid cell on ports 1 to 4 (256 flops each) removes most of the remaining
cycles without a beat, but port 0 still stalls for a few cycles in that test,
because its posted window of 29 headers covers 309 cycles and the credit loop
reaches 312. The third skid cell is therefore not built.

The storage of the egress is listed in the following table. Every entry is
needed by the cycle given.

======================== =============== ======= =================================
Register                 Port 0          Ports   Cycle it covers
                                         1 to 4
======================== =============== ======= =================================
Output register          256             128     A beat held while ``i_tx_ready``
                                                 is low
Skid cells               2 x 256         2 x 256 The counted cells above
Next-cell queue          2 x 10          2 x 10  The link of cell k, on the macro
                                                 output one cycle only
Pending slot             25              25      A launch during the last reads of
                                                 the TLP ahead
TLP slots                4 x 21          3 x 24  From launch to head free
Credit return            11              11      Until ``i_ret_ready``
Request header fields    none            32      From a request's first beat to
                                                 its handover
======================== =============== ======= =================================

6.4 Head free and credit return
-------------------------------

Each launched TLP holds a TLP slot (head cell, the credits to return and, on
ports 1 to 4, its class and a drop flag) until its head cell is freed or
handed over. Slots end and are freed in launch order. Three pointers walk
them: the write pointer at launch, the end pointer at each end beat, which
therefore names the TLP whose beats are in the output register, and the read
pointer, which names the next head to serve. When the end beat has left the
output register, the head cell is presented on ``o_head_free`` and
``o_head_cell`` from the next cycle on, and held until ``i_head_gnt``. The
store serves it on its last reader slot, so the chain reads of the next TLP
go on meanwhile. The descriptor's credits are presented on ``o_ret_*`` from
the cycle after the head free is granted and are held until ``i_ret_ready``
is high. The next head free waits while ``o_ret_valid`` is high, even in the
cycle in which the return is taken, so ``i_ret_ready`` reaches only flops. No
TLP is launched while every TLP slot is held. A slot is held for about 6
cycles by a one-cell or two-cell TLP on an idle store. Four slots keep
two-cell TLPs back to back on port 0, and three let ports 1 to 4 send
one-cell TLPs at the link rate.

6.5 Link-down and flush
-----------------------

``i_link_up`` is registered before the launch decision, and ``o_tx_valid`` is
the output register's valid gated by ``i_link_up`` and ``i_flush``. A flush
counts as the link falling, because Link Disable starts it while the link is
still up. Every TLP launched up to and including the cycle in which the link
falls or the flush starts is dropped whole, and so is every TLP launched
during the flush. The remaining beats of a dropped TLP are drained with
``o_tx_valid`` low, and its cells are still read in chain order, so every cell
but the head is freed by its ``RD_READ_FREE``. The consumption of a TLP
launched in the cycle in which the link falls is not reported, because
``csw_fc`` clears the partner credits at the end of that cycle. The first
launch after ``i_link_up`` rises, or after the flush ends with the link up, is
in the following cycle at the earliest.

A TLP counts as sent when its end beat leaves the output register with the
stream open (the registered keep flag set, ``i_link_up`` high and ``i_flush``
low), and as dropped otherwise, including a TLP whose earlier beats went out.
The outcome at the head is given in the following table. Port 0 keeps the
first row for every class, because its link-down resets the core and its
``i_flush`` is tied low. The flush logic is absent from port 0's build.

==================== ============================ ==================================
TLP                  Head cell                    Reported
==================== ============================ ==================================
Sent, any class      Freed by the head free       Credits on ``o_ret_*``
Dropped, posted or   Freed by the head free       Credits on ``o_ret_*``, and one
completion                                        ``o_drop_valid`` pulse with
                                                  ``o_drop_cls`` in the same cycle
Dropped, non-posted  Kept, handed over            ``o_ur_valid`` with ``o_ur``, no
                                                  credit return
==================== ============================ ==================================

``o_ur`` carries the head cell and ``ret_src``, ``ret_cls`` and ``ret_data``
of the TLP slot, and the Requester ID, Tag, TC and attributes {IDO, RO, NS}
of the request's header. The header dwords sit in the cell in wire order
(Interface specification, section 3.2), so byte k of the header is taken
from bits 8k+7 to 8k of the cell. The fields are captured from the first
beat of every non-posted TLP as it leaves the output register, sent or not,
because the link can fall after that beat has gone out. One request at a
time is held for its handover: while a dropped request waits, the first beat
of the next non-posted TLP stays in the output register. ``o_ur_valid`` and
``o_ur`` come from flops and are held until ``i_ur_ready`` is high, and the
slot is freed in the cycle of that handshake.

``o_idle`` is high when no TLP slot is held and no credit return is
presented. The reader, the skid cells and the output register hold only
beats of TLPs that hold slots, and a drop pulse never comes without its
return, so the flag covers them too.

6.6 Latency
-----------

On an idle port a head valid in cycle h is launched in cycle h, its head cell
is requested in cycle h+1, its data is on the macro output in cycle h+2 and
enters the output register at the end of that cycle, and ``o_tx_valid`` is
high in cycle h+3.

7. Configuration Space
======================

``csw_cfg`` holds the configuration spaces of the five bridges and presents
the routing fields of each (``bridge_cfg_t``) and its error controls
(``bridge_err_cfg_t``). It serves one request at a time. Type 0 requests go to
the upstream bridge, which captures its bus number from every Type 0 write to
function 0.
Type 1 requests on the internal bus reach downstream bridge device+1 for
function 0, and get UR otherwise. The completion is offered to the local
writer, which writes it into the request's head cell and enqueues it on port
0's completion list with ``stamp_src`` 5 and the request's credits to return
(non-posted, data credits of the request). The completion stays on offer
until the writer has enqueued it, so the writer keeps no copy of it.

A request takes three cycles, as the following table shows.

===== ============ ==========================================================
Cycle State        Work
===== ============ ==========================================================
0     ``S_IDLE``   Request accepted, offset decoded to a slot, write performed
1     ``S_READ``   Read multiplexers of the five bridges, read data registered
2     ``S_CPL``    Completion presented until the local writer enqueues it
===== ============ ==========================================================

The 10-bit dword index is decoded once, in ``csw_cfg``, into one of 32 slots
(``csw_cfg_pkg``): one per dword that can read other than zero, and slot 0
for every other dword. The decode splits the index into a region and two
3-bit fields, so each slot hit is a single AND of predecoded lines. Writes use
the hits as one-hot selects in the accept cycle, and reads use the registered
slot number, so the five bridges share one decoder and each bridge reads
through a 32-way multiplexer on registered selects. The slot numbers place
registers with the same live bits on common branches of that multiplexer. Each ``csw_cfg_bridge`` stores only the writable and status bits of
its registers. Every other field is a constant of its port index and the
build parameters, and the link status fields and error counters are read
straight from ``i_link_up`` and ``i_err_cnt``. Byte enables gate the register
enables, so a write costs no multiplexer in front of the flops.

The status bits are set by one-cycle pulses from ``csw_err`` (Status,
Secondary Status and Device Status), and a set in the cycle of a clearing
write wins. PowerState is one flop (D3hot) because only D0 and D3hot are
supported. The Link Control 2 fields are the only flops on
``i_sticky_rst_n``. The counters are held in ``csw_err``, which keeps them over
the core reset. The upstream bridge's Secondary Bus Reset leaves as
``o_up_sec_reset``, and ``csw_top`` turns it into the hot reset of ports 1 to 4.

The flops of ``csw_cfg`` are listed in the following table. Each is either a
register bit, the captured bus number, or state that covers the cycles between
the request's acceptance and its enqueue, when ingress 0 has already released
the request.

========================================= ============ ==========================================
Flops                                     Count        Covers
========================================= ============ ==========================================
Writable and status bits, upstream bridge 224          Register bits of the register map
Same, each downstream bridge              234          Register bits (225 without hot-plug or
                                                       INTx, which remove Interrupt Line and
                                                       Interrupt Disable)
Upstream bridge's own bus                 8            Captured from every Type 0 write to
                                                       function 0, for the bridge's Completer
                                                       and Requester IDs
Sequencing state                          2            Accept, read and completion cycles
Write, UR, target bridge and slot         10           Accept to read, read to enqueue
Head cell, Requester ID, Tag, TC,         48           Accept to enqueue, for the completion
attributes and request credits                         header and descriptor
Read data                                 32           Read cycle to enqueue, so a status bit set
                                                       after the read does not change it
========================================= ============ ==========================================

The Completer ID has no flops. Only an accepted request writes a bus number,
so the upstream bridge's bus and the internal bus hold while the completion
waits, and the ID is built from them and the target bridge.

The slot registers live in ``csw_svc``. ``csw_cfg`` reads 68h of a
downstream bridge from ``i_slot_ctl`` beside the bridge multiplexers, builds
64h as a constant, and sends every accepted write of 64h or 68h to
``csw_svc`` as a ``slot_wr_t`` pulse in the accept cycle. Interrupt Line,
Interrupt Disable and Interrupt Status exist only on downstream bridges built
with both ``HOTPLUG_EN`` and ``INTX_EN``. The upstream bridge's Captured Slot
Power Limit is read from ``csw_svc``. With ``HOTPLUG_EN=0`` the slot decode
and the write pulse are absent.

8. Local Writer and Link Enables
================================

``csw_err`` contains the local writer (``csw_err_writer``), the flush
sequencer with the link enables (``csw_err_flush``) and the error reporting
(``csw_err_report``).

8.1 Local Writer
----------------

The writer serves one TLP at a time from three kinds of request, chosen by a
round robin over six slots: the configuration completion, the flush UR of
each of ports 1 to 4, and the message. The message slot is shared by the
error reporter and the port services through a one-flop round robin, which
holds the source on offer until it is taken. The writer registers only the
slot it has chosen, which is also the round-robin pointer. Every source holds
its request still until it is released, so the header dwords are built from
the source's own registers while the cell is written through the store's
local write slot, and the TLP is enqueued after the write has been granted.
The source is released (its ready is high) in the cycle of the enqueue. The
kinds are listed in the following table.

======================= ============= ========== ========= ========= ==========
Request                 Cell          List       stamp_src ret_src   ret_cls
======================= ============= ========== ========= ========= ==========
Configuration cpl       request head  completion 5         requester non-posted
Flush UR of port n      request head  completion n         requester non-posted
``ERR_`` message        new local     posted     5         5         posted
Port services message   new local     posted     5         5         posted
======================= ============= ========== ========= ========= ==========

A configuration completion carries ``ro`` from the request's Relaxed
Ordering bit, and a flush UR has ``ro`` 0, so it is never eligible ahead of
its stamp. The flush UR is a 3-dword completion without data, with the
Completer ID of bridge n, status UR, byte count 0, lower address 0, and the
Requester ID, Tag, TC and attributes of the request. A message is a 4-dword
Msg without data (TC 0, attributes 0, Tag 0) with the routing, code and
Requester ID given by its source, written into the first cell of the
writer's preallocation with ``o_wr_pop``. A port services message with
``with_data`` (Set_Slot_Power_Limit) is a MsgD with Length 1, its data dword
in cell dword 4, five dwords and one data credit. Its descriptor returns one
cell to source 5. Returns from source 6 (``SRC_REPL``, broadcast copies) are
not the writer's and are not counted.

At most 8 local cells are in use, which is the local writer's floor in the
store. A counter rises at each message write grant and falls by the number of
egress departures that name source 5 in a cycle. A message is not chosen while
the counter is at 8 or the preallocation is not valid, and other requests
keep being served meanwhile. A flush UR of port n is not chosen until the flush
has seen ingress n idle (section 8.2), and ``i_flush_ur`` of the reporting
unit pulses when it is enqueued. Assertions check that each UR handed over is
enqueued exactly once, in the order taken, that the chosen source holds its
request until the enqueue, and that the local cells never exceed 8.

The writer's flops are listed in the following table.

===================== ===== =====================================================
Flops                 Count Covers
===================== ===== =====================================================
Sequencing state      2     Write and enqueue cycles of the job
Chosen slot           3     Job from grant to enqueue, then the round-robin
                            pointer (reset to slot 5, so slot 0 goes first)
Completer bus         8     A flush UR's Completer ID, taken at the grant because
                            a bus number write can land while the UR waits
Message cell          10    Write grant to enqueue, the popped preallocated cell
Local cells in use    4     0 to 8 message cells in the store
===================== ===== =====================================================


8.2 Flush Sequencing and Link Enables
-------------------------------------

Each of ports 1 to 4 is either up or flushing. The sequence of one port is
given in the following table.

======= ============================================ ==========================
State   Leaves when                                  Outputs
======= ============================================ ==========================
UP      the live link falls, or Link Disable is      ``link_enable`` high
        set while the link was live                  unless Link Disable
FLUSH   every end condition holds in one cycle       ``o_flush`` high,
                                                     ``link_enable`` low
======= ============================================ ==========================

The live link is that of section 9.1. A stale link is never live, so the late
fall of its ``link_up`` starts no flush. The end conditions of port n are the
following:

* The raw ``link_up`` of port n is low (a disabled link can stay up for a
  while after ``link_enable`` has fallen).
* Ingress n has been seen idle at least once while the link was down.
* No ingress holds a TLP whose routing saw port n up (``i_ing_route_up``).
* Port n's lists are empty and egress n is idle.
* No UR of port n is offered (a UR stays offered until the writer has
  enqueued its completion), and the writer is not enqueuing to port n.
* Every TLP received from port n has left the store (``i_rx_idle``).

In the cycle after the end conditions hold, ``o_fc_restart`` pulses and the
port is up again. ``link_enable`` rises one cycle later, so the link layer
reads the initial limits when it starts InitFC. Ingress n is idle once it has
decided every TLP received before the link fell, so every posted TLP it
enqueued from the old link is in the queue before any flush UR of port n is
stamped. Port 0 is never flushed, because its link-down resets the core, and
its ``link_enable`` is high from the first cycle after reset. Every
``link_enable`` is low while the core is in reset, gated directly by the
reset, so it is low in the first cycle of a core reset as well.

Each of ports 1 to 4 holds five flops: the state, the live link one cycle
earlier for the fall, the idle mark, the registered ``link_enable`` and the
restart pulse. Port 0 holds its enable flop alone. Beside the sequencer,
``csw_err`` holds one flop for a configuration UR waiting to be counted and
one for the turn of the message round robin.

8.3 Pipeline Occupancy of the Ingress
-------------------------------------

Each ingress port reports ``o_busy`` while its beat stage holds a beat, a TLP
is open, a slot holds a TLP between parse and decision, or its output stage
has work left. A header waiting for the shared decoder is in the beat stage,
so it keeps ``o_busy`` high. ``o_route_up[j]`` is high while some TLP in the
pipeline took its routing snapshot with port j up. Each of the three slots
keeps the link-up vector sampled at the parse, cleared when the slot is
decided, and the output stage names the one port it still enqueues to. A
header waiting in the beat stage, for a slot or for the decoder, sampled the
link state of the other ports with its beat, and that vector is included. The
occupancy costs 15 flops and about 75 cells per port.

8.4 Error Reporting
-------------------

``csw_err_report`` turns the event pulses of the five ingress ports
(``ing_evt_t``) and of the flush into register set pulses for ``csw_cfg``,
message requests for the local writer and the sticky counters. It holds 15
pending flags, a message offer and 18 counters, and nothing else.

The set pulses (``o_err_set``) are combinational from the events and the
bridge's enables, in the cycle of the event, and ``csw_cfg`` ORs them into its
RW1C bits at the next edge. The message requests come from the same terms. A
request sets the pending flag of its bridge and severity, and the flag clears
when the writer releases the message at its enqueue. A request in the cycle of that hand-over
keeps the flag set, so no error is lost to the clear.

The offer (``o_msg_valid``, ``o_msg``) is registered and is loaded only while
nothing is offered, so it holds until ``i_msg_ready``. The choice takes the
lowest pending bridge above the one served last, or else the lowest pending
bridge, and within it the most severe flag. The offer keeps the bridge index
(which doubles as the round-robin pointer), the severity and the bus number.
The downstream bridges share the internal bus, so their IDs are made from
bridge 1's bus and the bridge index, and only the bus is held. A message can
be offered every second cycle, which is ample for errors.

The counters are listed in the following table. Each is a 16-bit register on
``i_sticky_rst_n`` with a ripple incrementer whose carry out is the saturation
test, so a full counter is not written. The events of one port are one-hot,
so the malformed and unsupported counters of a bridge share one incrementer
behind a multiplexer.

================= ======== ========================================= ============
Counter           Bridges  Incremented by                            Incrementer
================= ======== ========================================= ============
``malformed``     0 to 4   ``malformed``, ``overflow``               Shared
``unsupported``   0 to 4   ``ur_np``, ``ur_posted``, ``cpl_drop``    Shared
``flush_drop``    1 to 4   ``i_drop_valid``                          Own
``flush_ur``      1 to 4   ``i_flush_ur``                            Own
================= ======== ========================================= ============

The upstream bridge's flush counters are constant zero and have no flops. The
longest path runs from an event flop in the ingress through the counter
multiplexer and the 16-stage carry chain to a counter enable, about 20 gates.

The unit asserts that the offer holds while it waits and names a pending flag,
that each port's events are one-hot and known, that port 0 raises no flush or
received system error, and that every counter only grows and stays at FFFFh.
``dv/unit/err`` checks the unit cycle by cycle against its own model.

9. Resets
=========

There is one clock domain. ``i_rst_n`` is the block reset, and ``csw_rst``
derives the core reset from it and from the upstream link. Every control flop
is reset. RAM contents and data registers are not, and nothing reads them
before writing. The behaviour seen at the ports is given in the interface
specification, section 5. The reset domains are listed in the following
table.

================== ======================================== =====================
Reset              Asserted                                 Resets
================== ======================================== =====================
``i_rst_n``        by the system                            everything, sticky
                                                            registers included
core reset         with ``i_rst_n``, and for 8 cycles from   every unit except the
                   the cycle after ``link_up`` of port 0     sticky registers
                   falls
================== ======================================== =====================

The sticky registers are the Link Control 2 fields in ``csw_cfg`` and the
error counters in ``csw_err_report``, which take ``i_rst_n`` as their reset.
``csw_rst`` registers the fall of port 0's ``link_up`` and holds a flop for 8
cycles, so the core reset is ``i_rst_n`` gated by that flop and no input
reaches the reset tree in the cycle it changes. While the hold flop is high,
``hot_reset`` of ports 1 to 4 is high. Every ``link_enable`` is low in the
core reset, so every link restarts from InitFC. ``csw_top`` drives
``hot_reset[k]`` from the Secondary Bus Reset of bridge k, the upstream
bridge's Secondary Bus Reset, and the hold flop.

9.1 Stale and Live Links
------------------------

A link layer may keep ``link_up`` high for any time after a core reset has
taken its ``link_enable`` low, and that ``link_up`` belongs to the old link.
``csw_rst`` keeps one stale flop per port. It loads ``link_up`` in every cycle
of the core reset and clears in the cycle after ``link_up`` is sampled low,
so a port whose ``link_up`` is high in the last cycle of a reset is stale
until its link layer has dropped it. The flop needs no reset value of its
own, because the core reset defines it. The live link of a port is
``link_up`` and ``link_enable`` high with the stale flop clear, and it is
what the core means by the link being up. The link state signals of
``csw_rst`` are listed in the following table.

================= === =========================================================
Signal            Dir Meaning
================= === =========================================================
``i_link_up``     in  Raw ``link_up`` of each port
``i_link_enable`` in  ``link_enable`` of each port, from ``csw_err``
``o_link_live``   out ``link_up`` and ``link_enable`` high, stale flop clear
``o_link_stale``  out Stale flop and ``link_up`` high
================= === =========================================================

``csw_top`` gives the live link to every unit input that stands for a usable
link: ``i_port_up`` of the ingress, and ``i_link_up`` of flow control, the
egress, the configuration space and the port services. A stale port
therefore takes no beat, launches no TLP, requests no UpdateFC and reads as
down in its bridge. The partner's ``pfc_valid`` is gated off while the port
is stale. ``updfc_ack`` needs no gate, because the UpdateFC requests are held
cleared while the link is not live. ``csw_err`` takes the raw ``link_up``
and the live link. The flush
starts at the fall of the live link, and its idle mark and end condition
wait for the raw ``link_up`` to fall (section 8.2).

Port 0's fall detect takes ``link_up`` with the stale flop clear, so the
late fall of a stale port 0 link does not reset the core again. The link
state costs five flops.

Every ingress drives ``rx_ready`` from a register gated by the core reset and
its port's live link, so no port accepts a beat while the logic behind it is
in reset, its link is down or disabled, or its link is stale. ``csw_top``
asserts this in every cycle, together with ``tx_valid`` low on a port whose
link is not live and ``rx_ready``, ``tx_valid`` and ``updfc_req`` low on a
stale port. ``csw_rst`` asserts that the fall of a stale port 0 link starts
no core reset, and ``csw_err_flush`` that a flush starts only from a live
link.

10. Area and Timing
===================

The area budget divides the 45,000-cell target of the default build among the
units, from the floor that the bank multiplexers and the egress staging set.
The measured figure of each unit is the hierarchical count of ``make size``:
generic Yosys cells after ``synth -noabc``, with the fakeram macros as black
boxes. ``make synth`` maps the flat design to ASAP7 cells and counts more,
because a flop with an enable and a multiplexer each take two or three library
cells, and ABC adds buffers for fanout. The budget and the figures are listed
in the following table.

================ ======= ====== ====== ==============================================
Unit             Budget  Cells  Flops  Largest parts
================ ======= ====== ====== ==============================================
``csw_ingress``  10,000  27,061 6,971  Three decoders (about 8,000), with one
                                       window comparator set of about 420 cells
                                       per reachable bridge, four on port 0 and
                                       five on each pair; cell buffers sized by
                                       cycle (3,274 flops); slot tables; pipeline
                                       occupancy; the prefix header search
                                       (about 1,000)
``csw_store``    10,000  12,204 624    The read and write multiplexers of four
                                       banks, the free-list staging, the bank
                                       arbiters repeated for four guesses of
                                       the pair skips (about 1,300)
``csw_egress``   7,500   10,885 4,406  Two 256-bit skid cells and the output
                                       register on every port; request header
                                       fields held for the flush's UR completion
``csw_queue``    4,000   6,714  1,864  Whole head descriptors (900 flops), posted
                                       counts (550), tail cells (150), the stamp
                                       stage and the descriptor registers
``csw_fc``       3,000   7,924  1,361  Partner limits and consumed counts, 40 bits
                                       per class and port (section 5.3); growth
                                       judged for eight classes at once, share
                                       and reclaim (about 2,000); receive
                                       occupancy for the flush
``csw_cfg``      5,500   4,605  1,261  Five Type 1 headers with the PM, PCI
                                       Express and vendor-specific capabilities,
                                       one offset decode
``csw_err``      1,500   2,321  372    Local writer (about 980, mostly the header
                                       built from the chosen source), 18 sticky
                                       16-bit counters (about 830), flush
                                       sequencing
``csw_rst``      \-      52     10     Core reset hold, stale links
``csw_svc``      2,500   1,228  191    Four slot blocks with synchronizers, INTx
                                       wires, message choice (75 cells and 24
                                       flops in the minimum build)
Top glue         \-      70     0      Broadcast and local return decode,
                                       partner reports of stale links
Total            45,000  73,064 17,060
================ ======= ====== ====== ==============================================

The minimum build counts 71,636 cells and 16,857 flops in the same count.
The release budget of 14,000 flops (planned as the largest lever on the flat
count) is missed by 3,001. The design held 18,782 flops in the same
count before this release's changes. The read path without the store's
return register removed about 1,670 flops in the store and the egress, and
the other units about 150 more in all. The ingress cell buffers could not be cut (section 3.1),
and pooling each pair's buffers and slot tables, about 1,400 flops, is the
largest change left.

The flat figure of ``make synth`` for the default build is 118,894
standard cells with 4 fakeram7_256x256 and 16 fakeram7_256x32 macros, and
116,659 for the minimum build, whose hot-plug and INTx logic is gone after
flattening. Both miss the target. The restructure took the design from
158,390 cells in the same hierarchical count, and this release's changes
took it from 73,629 to 70,278. The count is now 73,064, after the fixes
that the gate-level checks found (verification plan, section 9.4), those
of the stale link, message routing, prefix credits and completion tags, and
the timing changes of the store and flow control (section 13.4). The ingress
misses by the most. Its three
decoders compare the windows of four or five bridges at full width in each
TLP's decode, and its cell buffers hold the flops that the registered ready
and the link rates need. Sharing one decoder per pair of downstream ports
took the ingress from 29,190 to 26,050 cells. Its flops changed little (7,003
to 6,961), because the decoders are mostly logic.

Timing is closed in the RTL at 600 MHz. The ports of ``csw_top`` have 30% of
the period as input delay and 30% as output delay, so every port input feeds
a register through little logic and every output but three comes from a
flop. The three pass inputs of the same cycle through a few gates, which fit
in the 40% of the period left between the two delays: ``rx_ready`` depends on
``link_up`` and ``i_rst_n``, ``link_enable`` on ``i_rst_n``, and ``tx_valid``
on ``link_up``. Inside the core, the store grants its writers, readers and
head frees in the cycle of the request, so those paths cross three units
between flops and do not fit a budget of 30% at each unit's ports (section
13.4). Flow control judges growth from the received header counts and the
link state registered one cycle earlier (section 5.2), so the counts of the
ingress reach only flops of ``csw_fc`` in the cycle they change. The live link is
formed in the cycle it is used: ``link_enable`` leaves a flop of ``csw_err``,
``csw_rst`` gates it with the ``link_up`` input and the stale flop, and the
result reaches ``rx_ready`` of the ingress, ``tx_valid`` of the egress and the
flush's fall detect back in ``csw_err``. ``rx_ready`` and ``tx_valid`` are
output flops gated by it, so they depend on ``link_up``, ``link_enable`` and
the stale flop in the same cycle, and the fall detect feeds only flops. The
egress registers ``i_link_up`` before its launch decision, the
queue takes enqueues on registered state and stamps them one cycle later, and
``i_deq`` only gates register loads. Read data has no register between the
cell RAM and the egress: the path is the macro's clock to output (0.22 ns), a
4:1 bank multiplexer selected by a flop, and the multiplexers in front of the
egress output register and skid cells, whose enables come from flops and
``i_tx_ready``. The worst setup slack at the slow corner after floorplan is
+212 ps in the default build and +253 ps in the minimum build
(``make synth``). Hold is not checked before the clock tree is built. The
first synthesis of this release missed by 4.5 ps on a path from the
``link_up`` input through the growth judgement of flow control to its step
registers, and the judgement now uses the link state registered one cycle
earlier. The received counts took the same path to the step registers and,
through logic that synthesis shared, to ``o_rx_idle``, which failed the
layout of ``csw_fc`` alone (section 13.4). The flow keeps 16,916 flops in the default build and
16,709 in the minimum build.

11. Port Services
=================

``csw_svc`` holds the hot-plug slots, the INTx virtual wires and the power
management state. It receives one event per ingress port (``svc_evt_t``), a
one-cycle pulse in the cycle a local message is decided, and it hands the
messages it generates to the local writer through the same request port as
the error messages.

The flops of the default build are listed in the following table. The
minimum build keeps the power management rows and the message request.

=================================== ============= ==================================================
Flops                               Count         Covers
=================================== ============= ==================================================
Slot input synchronizers            8 per port    Two stages for each of the four slot inputs
Previous samples                    5 per port    Edges of the four synchronized inputs and
                                                  ``link_up``
Slot Control                        13 per port   Register bits
Slot Status change bits             6 per port    Register bits
Slot power message owed, queued     2 per port    Request to choice, enqueue to departure
Settle counter                      2             Three cycles after reset
INTx wires, sent state              16, 4         Received wire state, state last sent upstream
Awaited mask, acknowledgement owed  4, 1          PME_Turn_Off to the gathered PME_TO_Ack
Captured slot power                 10            Register bits of the upstream bridge
Message request                     16            Offer, kind, wire or port, bus of the Requester
                                                  ID, round-robin pointer
=================================== ============= ==================================================

11.1 Slots
----------

Each downstream port has a slot block, built only with ``HOTPLUG_EN=1``. The
four slot inputs pass through a ``csw_sync`` two-flop synchronizer, and an
edge detector compares each synchronized input with its value one cycle
earlier. A shared two-bit counter holds every detector, the link edges
included, for three cycles after reset, so a pin or link that is already
high when the reset ends sets no change bit. Slot Control is 13 flops and
Slot Status 6 event flops per port. The write pulse from ``csw_cfg``
(``slot_wr_t``) updates Slot Control and sets Command Completed at the same
edge, so the new control and the completion are seen together by the next
read. The slot outputs come straight from Slot Control flops.

A Set_Slot_Power_Limit is owed to port k on a rising ``link_up`` with Auto
Slot Power Limit Disable clear, or on a write to 64h while the link is up. A
second flag marks the port's message as queued from the cycle the local
writer enqueues it until the egress of port k returns a local TLP, which on
ports 1 to 4 can only be that message. A request made while the flag is set
is merged with the queued message, so a starved or empty slot holds at most
one of the local writer's eight cells. A write to 64h is also merged while
the port's message is offered to the writer, which holds it until the
enqueue. A rising ``link_up`` is not, because a message on offer then was
chosen before the link fell.

11.2 INTx and bridge interrupts
-------------------------------

With ``INTX_EN=1`` each downstream port has four wire flops, set and cleared
by the events of its ingress and cleared while its link is down. A bridge's
hot-plug interrupt (with ``HOTPLUG_EN=1``) is ORed in as INTA of its port
after Interrupt Disable, outside the link clearing. The swizzle is a fixed
rotation of each port's four bits, and the aggregate is the OR of the four
rotated vectors. The sent state is four flops. While the aggregate differs
from the sent state, the lowest differing wire is registered as a request,
and the sent bit changes when the writer enqueues it. A request is never
withdrawn, so a wire that changes back while its request waits is sent once
in the stale direction and corrected by the next comparison.

11.3 Power management
---------------------

Every build keeps the awaited mask (four flops), the acknowledgement owed
flag and the ten flops of the captured slot power. A Turn_Off event ORs its
copies into the mask and sets the owed flag. A mark is cleared by an
acknowledgement event or while its link is down, and the Turn_Off's mark wins
in the same cycle. The owed flag is cleared when the PME_TO_Ack request is
chosen, so a Turn_Off decided while that request waits sets it again and is
answered by its own PME_TO_Ack. The minimum build is this part alone.

11.4 Message requests
---------------------

One registered request serves the INTx wires, PME_TO_Ack and the four slot
power messages, chosen round robin from the source after the one served
last. The bus of the Requester ID is taken from ``csw_cfg`` when the request
is chosen, and the device and function, constants of the bridge, are read
while it waits. The request holds until the writer has enqueued the message.
The writer writes every message as a 4-dword Msg, or a MsgD with one data
dword in cell dword 4 for Set_Slot_Power_Limit, into one of its local cells,
and queues it as a posted TLP of the local source, which is ordered behind
everything the same port's ingress has already enqueued on that list.

11.5 Broadcast copies
---------------------

Ingress 0 recognizes a broadcast from the Type byte of the header beat while
the beat waits in its register. The number of copies K is the number of
downstream ports up in the header's snapshot, and the reserve check compares
(K-1) times the TLP's cell count, registered one cycle ahead, against the
room left in the 51-cell replication reserve. A broadcast whose Length
exceeds 512 bytes needs no room, because it is dropped as malformed. While
the check fails the header stays in the beat register, and later beats wait.

Once admitted, the broadcast takes the configuration barrier, so it is the
only broadcast between parse and decision. Each cell is written K times in K
consecutive write grants. Writer 0 of the store keeps a lookahead of nine
preallocated cells (``PREALLOC_UP``), and a cell written for copy c takes as
its links the cells K and 2K places ahead, so copy c's chain is every K-th
popped cell. The lookahead cells beyond the chain's end are never popped, so
nothing leaks. The first two cells of every copy are recorded (80 flops) for
its descriptor.

At the decision the copies are enqueued one per cycle in port order as
posted TLPs of port 0. The first carries port 0's posted credits, and each
other copy carries ``SRC_REPL`` with its cell count, which the egress returns
when the copy leaves or is flushed and ``csw_top`` routes back to ingress 0's
reserve count. A malformed or cut broadcast discards every chain and gives
back its reserve at once. A message's Tag and Requester ID fields, never used
by a posted TLP, carry the port services event from the parse to the
decision, so no new slot flops are needed.

12. Limitations
===============

The following limitations of the design as built are known.

* A class's growth deadline covers link loops of up to about 280 cycles. A
  class whose loop is longer grows only when its whole window is spent
  (section 5).
* A class above its share gives steps back only through returns of exactly
  32 data credits, and credits that a partner never spends again, such as the
  completion steps grown by reads that have ended, are never taken back
  (section 5).
* One list launches at most every fourth cycle through the descriptor RAM
  (every fifth for non-posted and completion lists), so a stream of one-beat
  TLPs of one class to one port runs at a quarter of the beat rate (section
  4).
* The credit windows of ports 1 to 4 (at most 9 posted headers and 4
  non-posted headers) let a pair take only about 0.06 one-dword write or
  0.03 one-beat read per cycle over a long run, although the shared decoder
  takes one TLP per cycle within the windows.
* Port 0 writing at 126 Gb/s to the two ports of one pair, which is both
  links' full rate, keeps its posted credits with 0 stall cycles at the test
  seed, but gaps inside TLPs on the pair build a backlog at other seeds, and
  port 0 then stalls a few dozen cycles in 30,000 (section 5).
* A broadcast waiting for the replication reserve holds port 0, and holds
  back the flush of a port that falls meanwhile, for as long as a port holding
  an earlier copy withholds posted credits (section 11.5).
* The flush drains about one TLP every two to three cycles, and the one
  local writer takes at least three cycles per UR completion, message or
  configuration completion.
* The upstream bridge's Signaled System Error is not set when it forwards an
  ERR_NONFATAL or ERR_FATAL from below; the interface specification does not
  ask for it.

13. Layout
==========

The default build maps to about 119,000 ASAP7 standard cells, and a layout
of 60,000 cells already needs about 18 GB to route, so the whole design is
not laid out. ``make pnr`` lays out every unit of ``csw_top`` alone with the
stock OpenROAD flow on ASAP7 at 600 MHz, from the same ``syn/config.mk`` and
``syn/constraints.sdc`` that ``make synth`` uses for the whole design. Each
distinct parameter set of an instance is one layout, and a unit that holds
fakeram macros is laid out with them. The Makefile holds the table of units
and passes the module name and its parameters to the flow as
``DESIGN_NAME`` and ``VERILOG_TOP_PARAMS``. Each unit is also a target of its
own (``make pnr-queue``), builds under ``build/pnr/<unit>`` with as many
threads as the machine has cores (``PNR_CORES``), and ends with the check of
section 13.3. ``make pnr`` lays out the units one after another, goes on past
a unit that fails, and fails at the end with the list of failed units.

13.1 Units
----------

The layouts are listed in the following table. The instances at ports 3
and 4 of the ingress pair, and the egress instances at ports 2 to 4, differ
from the laid-out one only in constants, so they are not laid out again. The
minimum build (``HOTPLUG_EN=0``, ``INTX_EN=0``) is not laid out, because its
units are subsets of the default build's.

==================== =============== ================================= =================================
Target               Module          Parameters                        Instances
==================== =============== ================================= =================================
``pnr-rst``          ``csw_rst``     default                           ``u_rst``
``pnr-svc``          ``csw_svc``     ``HOTPLUG_EN=1 INTX_EN=1``        ``u_svc``
``pnr-err``          ``csw_err``     default                           ``u_err``
``pnr-cfg``          ``csw_cfg``     ``HOTPLUG_EN=1 INTX_EN=1``        ``u_cfg``
``pnr-fc``           ``csw_fc``      default                           ``u_fc``
``pnr-queue``        ``csw_queue``   default                           ``u_queue``
``pnr-store``        ``csw_store``   default                           ``u_store``
``pnr-egress_up``    ``csw_egress``  ``PORT_ID=0 BEAT_DW=8``           ``u_egress_up``
``pnr-egress_dn``    ``csw_egress``  ``PORT_ID=1 BEAT_DW=4``           ``g_egress_dn[1]`` to ``[4]``
``pnr-ingress_up``   ``csw_ingress`` ``PORT_ID=0 MEMBERS=1 BEAT_DW=8`` ``u_ingress_up``
``pnr-ingress_pair`` ``csw_ingress`` ``PORT_ID=1 MEMBERS=2 BEAT_DW=4`` ``g_ingress_pair[1]`` and ``[3]``
==================== =============== ================================= =================================

The macros are laid out with their units: 4 fakeram7_256x256 and 8
fakeram7_256x32 in ``csw_store``, and 8 fakeram7_256x32 in ``csw_queue``.

13.2 Constraints
----------------

Every unit has ``i_clk`` and ``i_rst_n``, so the one SDC applies to all of
them. The clock period is 1,667 ps at both corners (WC and BC). Every data
input has a maximum input delay of 500 ps (30% of the period) and a minimum
of 0 ps, and every output has the same maximum and minimum output delay.

The port delays are referenced to the clock as it arrives at one flop of the
unit (``-reference_pin``), not to the ``i_clk`` port. In ``csw_top`` each
port of a unit meets a flop of another unit on the same clock tree, so its
data moves one insertion delay after the clock edge at ``i_clk``. Referenced
to the port instead, the 110 to 130 ps insertion of even the smallest
unit's tree showed as a hold violation on every input, and hold repair ran
out of buffers. Before the clock tree is built the reference flop sees the
ideal clock, so ``make synth`` is unchanged.

A unit alone has far more ports for its area than the whole design
(``csw_err`` has 1,686 on a 144 um edge), so pins are placed on M4 and M6
horizontally and on M5 and M7 vertically.

The grants of ``csw_store`` depend on requests of the same cycle (section
2.2), so the pins of its scheduler are kept together. ``syn/pins_csw_store.tcl``
places the request, cell, grant and discard handshake pins in a 20 um stretch
in the middle of the bottom edge, and the preallocation, upstream cell and
free count outputs in the 22 um beside it. Those outputs are registered, but
the free lists behind them take the granted cells in the grant cycle, and
their pins draw that logic towards the scheduler. The data buses are left to
the pin placer. With every pin placed freely among some 5,000 data pins, the
port buffers and their wires took about 150 ps of the 667 ps between the port
delays in ``make pnr-store``. ``syn/config.mk`` passes a file
``syn/pins_<unit>.tcl`` to the flow as ``IO_CONSTRAINTS`` only for a unit
that has one.

13.3 Pass Criteria
------------------

``syn/pnr_check.sh`` reads the flow's reports of one unit and fails unless
every item below holds. A missing report, section or figure is a failure.

* The final report (``6_finish.rpt``) was run with both corners, its worst
  setup slack over all corners is 0 ps or more, and so is the slack of its
  worst hold path.
* The detailed router's last violation count is 0, and its DRC report
  lists no violation.
* The router stage finished. It stops with an error when a net is left
  unrouted, so a finished stage has none.

13.4 Results
------------

The results of ``make pnr`` are listed in the following table. Setup slack
is the worst over both corners, and it was worst at WC in every unit. Hold
slack is that of the worst hold path, at the corner given. Every row is from
the RTL of this release, laid out unit by unit with ``make pnr-<unit>`` on
checkouts whose RTL of that unit is the release's. Run time is the sum of the
flow's steps with two cores (three for ``csw_store``) on a machine shared by
up to four layouts, a synthesis and simulations, and memory is the peak of
any one step. The row of ``csw_store`` gives the figures after global routing, the stage
at which its setup miss was settled, with the cell count of synthesis. Its
detailed routing ended the first pass with 12,134 violations after about 33
minutes at 15 GB, and was still in its second pass an hour in, so its routed
DRC count is not known.

==================== ====== ====== ======== ===== ======== ======== === ======== ======= ====== =================
Target               Cells  Macros Core um2 Util. Setup ps Hold ps  DRC Unrouted Time    Memory Result
==================== ====== ====== ======== ===== ======== ======== === ======== ======= ====== =================
``pnr-rst``          101    0      15       0.62  +534.8   +11.3 BC 0   0        1 min   0.9 GB pass
``pnr-svc``          1,693  0      417      0.47  +452.3   +5.2 BC  0   0        6 min   1.3 GB pass
``pnr-err``          4,508  0      1,006    0.48  +258.0   +0.0 WC  0   0        15 min  3.0 GB pass
``pnr-cfg``          10,787 0      2,875    0.45  +135.9   +9.3 BC  0   0        43 min  3.7 GB pass
``pnr-fc``           11,629 0      3,477    0.42  +87.6    +1.3 BC  0   0        34 min  3.9 GB pass
``pnr-queue``        16,245 8      10,946   0.42  +74.3    +1.7 BC  0   0        60 min  5.8 GB pass
``pnr-store``        20,601 12     39,877   0.43  -72.2    +17.6 BC \-  \-       37 min  1.4 GB fail (setup)
``pnr-egress_up``    5,577  0      1,715    0.44  +105.8   +8.3 BC  0   0        20 min  2.4 GB pass
``pnr-egress_dn``    5,699  0      1,651    0.44  +57.2    +5.4 BC  0   0        18 min  2.3 GB pass
``pnr-ingress_up``   12,872 0      3,730    0.44  +56.3    +3.8 BC  0   0        51 min  4.3 GB pass
``pnr-ingress_pair`` 19,229 0      5,764    0.43  +59.1    +14.6 BC 0   0        68 min  6.2 GB pass
==================== ====== ====== ======== ===== ======== ======== === ======== ======= ====== =================

Ten layouts pass. ``csw_store`` misses setup on the paths from its request
inputs to its grant outputs (``o_wr_gnt``, ``o_rd_gnt``, ``o_head_gnt``).
A grant depends on the requests of the same cycle through the bank scheduler
of section 2.2: the pair writer picks, the pair skips, which compare each
reader member's bank with the banks of the picked writers, the last slot's
round robin, egress 0's rule and the bank arbiters. Such a path must fit the
667 ps between the input and the output delay. The scheduler now arbitrates
each bank once for every guess of the pair skips with one-hot round robins,
the free lists take the late grants as the last select of each update, and
the scheduler's pins are kept together (section 13.2). Together these took
the worst path from -147 ps after floorplan and -438 ps after global
placement to -7 ps and -158 ps, and to -72 ps after global routing, but
not to 0. Serving the head frees from registers, which takes the head free
inputs off every grant path, was also laid out and ended global routing at
-94.5 ps, so it was taken back. Closing the unit needs grants that leave
flops, with every requester presenting its next request a cycle ahead, which
changes the store's interface and every unit that writes, reads or frees
cells. That change was not made.

``csw_fc`` once missed by 330 ps on ``o_rx_idle``. The RTL
forms that output from flops only, but synthesis built the stage's port
decode from the node that also enables the limits behind the growth
judgement, so the path ran from ``i_cr_hdr`` through the judgement. The
judgement now reads the received counts registered one cycle earlier, and a
per-port stage flop drives ``o_rx_idle`` (section 5.2).

In ``csw_top`` the store's paths start and end at flops of the neighbouring
units, and the whole design meets setup before placement (``make synth``,
section 10).

13.5 Not Covered
----------------

A layout of units checks each unit against the port budget and leaves out
what lies between the units: the wiring of ``csw_top``, its floorplan and
clock tree, the 70 cells of its own logic (the hot reset of the downstream
ports, the stale gate of ``pfc_valid`` and the decode of the return sources),
and every path between units whose two ends together do not fit the budget,
such as those of ``csw_store`` above.
