===================================
Clarkia-PSW Verification Plan
===================================

.. contents::
   :local:
   :depth: 1

1. Testbench
============

The top-level testbench runs ``csw_top`` in Verilator under cocotb with
assertions enabled and random initial state (``--x-initial unique``,
``--x-assign unique``, ``+verilator+rand+reset+2``). Every port has a stream
driver, a stream monitor and a link-layer model. The link-layer model keeps
``link_up`` low while ``link_enable`` is low, exchanges InitFC, acknowledges
UpdateFC requests, returns credits over a loop of 240 cycles, paces each
stream at the link's byte rate (126 Gb/s on port 0, 63 Gb/s on ports 1 to 4,
8 bytes of framing per TLP) and checks that the core never overdraws the
partner's credits. Tests either connect cocotbext-pcie's root complex to port
0 and its memory endpoints to ports 1 to 4 through thin adapters, or inject
and collect raw TLPs.

One transaction-level switch model, written from the interface specification,
sees every TLP the core accepts and predicts every TLP the core sends: the
forwarded TLP, a Type 1 to Type 0 conversion, a configuration completion with
its register data, a UR completion, or a drop with its reason. It keeps its
own copy of the bridges' routing registers by interpreting every
configuration request. A scoreboard per egress port checks each transmitted
TLP for content and for the ordering table of the interface specification,
section 7. At the end of every test it checks that no expected TLP is
missing and that every non-posted request was forwarded or answered exactly
once, and the credit check confirms that every port's advertised window came
back whole. The model has its own pure-Python self-checks.

The model also keeps each bridge's error status bits, its malformed and
unsupported counters and the ``ERR_`` messages due under the reporting enables,
and predicts them in configuration reads and on port 0. An error that meets an
untransmitted message of the same bridge and severity may or may not make a
message of its own, because the pending flag is cleared when the local writer
takes it. The error tests accept that message, and check that each bridge and
severity sends a message after its last error and never more messages than
errors. The counters saturate at FFFFh, which no test reaches in simulation.

The model flushes a downstream port when its link falls. Each TLP held
for the port is dropped and counted, or, for a request, answered by one UR
completion from the port's bridge on the requester's port, ordered behind
the posted TLPs received earlier on the flushed port. A TLP routed by a
snapshot that saw the port up is flushed when it arrives later. The interface
specification does not give the cycle in which the snapshot is taken, so a
link that falls from one cycle before a TLP's header beat to four cycles after
it may be seen either way. A request is then answered by either UR
completion, the flush's from the port's bridge or the ingress bridge's, each
with its own ordering, and the flush counters are checked against the range
this allows. A link that comes up is seen up by a TLP whose header beat is
transferred in the cycle of the rise or later, as the interface
specification (section 6.1) gives, and ``test_link_up_header_boundary``
places a header beat 2, 1 and 0 cycles before a rise. The model's upstream link-down discards
everything queued, resets
the bridges except the sticky counters, and ignores each port's received
TLPs until its link has come up again. A link that comes up while credits of
TLPs received on its previous link are still held fails the test.

The model makes one expected copy of a broadcast from port 0 for each
downstream port whose link is up when the broadcast's last beat is taken,
where the core takes the link states with the header beat, so tests change
no link while a broadcast is on its way. Each copy is a posted
TLP of port 0 with the broadcast's place in port 0's arrival order, so the
scoreboard orders it as a forwarded write, and port 0's credits come back
with one of the copies only. The model keeps the set of ports awaiting a
PME_TO_Ack and expects one PME_TO_Ack on port 0 when the set empties. It
checks the fields the interface specification names for that message (Fmt,
Type, TC, attributes, Length, Requester ID and code) and leaves the Tag and
bytes 8 to 15 open, because the specification does not give them. Captured
Slot Power Limit is kept in the upstream bridge's register model.

The model keeps the slot registers of each downstream bridge, the slot inputs
as the test drives them, the INTx wires of every port and the bridges' own
interrupts, and reads ``HOTPLUG_EN`` and ``INTX_EN`` from the build options.
It predicts 64h, 68h, Interrupt Status, Interrupt Disable, Interrupt Line and
Interrupt Pin in every configuration read, the slot outputs, and one
Set_Slot_Power_Limit on port k after each rise of its link and each write to
its 64h. INTx messages on port 0 are not predicted one by one, because a
message may leave for a state that has already changed and be corrected by
the next. Each one is checked as a step of a walk instead. It must flip the
sent state of its wire to a value the aggregate held after the previous flip
of that wire, and when that value came from an INTx message of port k, every
posted TLP that port k received before that message must have left port 0
first. At quiescence the sent state must equal the aggregate. The endpoint
and root complex adapters take messages, which cocotbext-pcie cannot decode,
record them and return their credits to the core.

Every simulation has a cycle watchdog, so a hang fails by cycle count. Seeds
are fixed (``SEED``, default 1).

The three hardest units have their own testbenches with their own reference
models: ``csw_store``, ``csw_queue`` and ``csw_egress``. The egress
testbench drops transmit ready for 1 to 3 cycles at every offset of a refill
on both widths (``test_ready_drop_refill``), and the store testbench checks
that egress 0 goes ahead of the pair writers on a bank that owes nothing
(``test_egress0_ahead_of_pairs``). The ingress testbench drives both ports
of a pair through one shared decoder, alone and back to back, with a link
falling 0 to 3 cycles after a header lost the decoder. The flow control unit
tests check the spent-window bound on all eight growable classes, even
sharing, reclaim, a 340-cycle loop and port 0's posted UpdateFC spacing. ``csw_ingress``,
``csw_fc``, ``csw_cfg`` and ``csw_err`` have smaller unit tests. ``csw_svc``
has a unit testbench with a cycle model of its own, run on all four
combinations of ``HOTPLUG_EN`` and ``INTX_EN``: every slot event with every
enable, RW1C against events, Command Completed, the slot outputs, INTx from
several ports with the swizzle, link-down while a request waits, bridge
interrupts under Interrupt Disable, PME_TO_Ack gathering and
Set_Slot_Power_Limit with local returns at random delays, under random
backpressure from the local writer.

2. Invariants
=============

The requirements' invariants are checked as the following table shows.

========================================== ====================================================
Invariant                                  Check
========================================== ====================================================
No TLP lost or duplicated                  Scoreboard match and end-of-test check in every
                                           top-level test; store conservation assertions
The ordering table holds for every pair    Scoreboard ordering check on every transmitted TLP;
of ports                                   a directed test of every row with the blocking class
                                           held; queue unit test against its model; ordering
                                           models
No credit is overdrawn                     Link-layer model check on every transmitted TLP;
                                           flow-control assertions
Every non-posted request is forwarded or   Scoreboard end-of-test check
answered exactly once
========================================== ====================================================

3. Top-Level Tests
==================

The top-level tests are listed in the following table.

======================== ===============================================================
Module                   Contents
======================== ===============================================================
``test_posted``          Root complex to every endpoint at every size and alignment,
                         32- and 64-bit; every endpoint upstream; peer to peer; read
                         back; back to back at one beat per cycle on every port; link
                         byte rates; random backpressure and receive pauses; partners
                         advertising one largest TLP
``test_errors``          Every malformed rule on port 0 and port 2, header and data
                         overflow, UR completions with their fields, unroutable posted
                         requests and completions, configuration on ports 1 to 4, Type 1
                         outside the bus ranges, poisoned TLPs and digests. From each of
                         the five ports: unclaimed memory and I/O reads answered by one
                         UR completion, unroutable writes and completions, a malformed
                         TLP and a header overflow, then Device Status and the malformed
                         and unsupported counters read back. Unclaimed and forwarded
                         reads back to back on every port under backpressure, each
                         answered exactly once. Poisoned writes and completions from
                         each port forwarded unchanged, with Detected Parity Error and,
                         under Parity Error Response, Master Data Parity Error
``test_err_report``      ``ERR_COR``, ``ERR_NONFATAL`` and ``ERR_FATAL`` from the detecting bridge
                         for every event of the error table under every combination of
                         SERR# Enable and the reporting enables that decides the message,
                         on all five bridges, and none when disabled. Message fields,
                         including a moved upstream bus number. Repeated errors in a
                         burst and with port 0 held: one message per pending flag, at
                         most one per error. ``ERR_`` messages from ports 1 to 4 under all
                         16 combinations of the Bridge Control and Command SERR#
                         Enables, Received System Error, the same codes with data
                         forwarded as plain messages, ``ERR_`` messages on port 0
                         unsupported. Device Status, Status and Secondary Status set,
                         read back and cleared bit by bit by writing ones. Malformed and
                         unsupported counters of every bridge read back and read only,
                         flush counters zero without a link-down. Unsupported
                         configuration requests (absent functions and devices, buses
                         below no bridge, requests on ports 1 to 4) reported with
                         ERR_COR and counted by the bridge of their ingress port
``test_routing``         Memory, prefetchable (across 4 GB) and I/O windows at their
                         edges, inverse decode, peer to peer, own window, Command
                         enables, Type 1 conversion, completion routing, configuration
                         read-back, switch completion order, the write barrier, a memory
                         limit rewritten while writes are queued
``test_rc_enum``         cocotbext-pcie's root complex enumerates the switch and the four
                         endpoints from reset: five bridges and four endpoints found,
                         buses numbered depth first, both BARs of every endpoint
                         assigned, then written and read at 1 to 512 bytes and odd
                         offsets. Bus numbers and windows of every bridge read back as
                         enumeration wrote them. The capability list (PM at 0x40, PCI
                         Express at 0x50, the VSEC at 0x100), Device/Port Type, MPS
                         supported, the MPS and extended tags enumeration programs, and
                         the Link Capabilities and Status as cocotbext-pcie reads them
``test_cfg_space``       Every dword of the five bridges at reset (0x00 to 0x11C and
                         samples up to 0xFFC), all ones, all zeros and the old value
                         written and read back, single, double and empty byte enables,
                         PowerState values, a configuration write in the first link-up
                         cycle after a block reset and after the upstream link-down
                         reset (sticky Link Control 2 and counters kept over the latter
                         only), Max_Payload_Size changes on every port with TLPs at and
                         above the size, the write barrier for payload size and power
                         state, D3hot on each bridge for every route, Type 1 requests
                         above a subordinate bus, and a memory window shrunk, moved and
                         restored with writes and reads queued for it
``test_targets``         First target, first target after a burst of one-dword writes,
                         idle latency in both directions, InitFC values of every port
``test_reset``           Block reset in mid-traffic, repeated resets at random points,
                         a configuration write as the first TLP after reset. Each
                         downstream link-down alone and in mid-traffic, upstream
                         link-down, Secondary Bus Reset of a downstream bridge and of
                         the upstream bridge, Link Disable of every downstream bridge,
                         each followed by a TLP taken in the first link_up cycle.
                         Sticky flush counters kept by the upstream link-down and
                         cleared by a block reset
``test_link_down``       Surprise link-down of every downstream port with all three
                         classes queued, a starved port whose link returns at once,
                         TLPs cut in mid-transmission and mid-reception, TLPs routed
                         0 to 12 cycles before the link falls, a link bounce with the
                         posted window spent, and counterexamples 3 to 8 of the
                         ordering models. Each ends with the flush counters read back
                         and a run at port 0's full rate
``test_reads``           Reads in every direction, 32- and 64-bit, 1 to 512 bytes,
                         completions split by the completer so that multi-completion
                         reads interleave across ports, with and without backpressure
``test_completion_rate`` Second target, and the same after 10,000 cycles of writes from
                         ports 1 to 3
``test_starvation``      One class of one port held for 20,000 cycles (posted of a
                         downstream port while completions flow upstream, non-posted,
                         completions downstream and upstream), the other classes'
                         rates reported, then drained and checked
``test_dma_writes``      512-byte writes upstream at the link rate from the endpoint
                         behind port 1 alone, then from all four endpoints sharing the
                         upstream link
``test_restructure``     Port 2's posted credits held while more than the whole store is
                         recycled, then released. Writes from port 0 to ports 1 and 2
                         ending in the same cycle, and to ports 1 and 3 at 95% of each
                         link. Writes from port 0 to each pair of downstream ports at
                         95% of each link. Writes cut by link-down after 2 to 4 cells and
                         payloads shorter than their Length, on every downstream port.
                         Idle latency of the peer, read and completion paths
``test_ordering_cases``  Every row of the ordering table, with A and B sent from port 0
                         and a TLP of B's class from port 2 to port 3, while port 3's
                         partner holds A's class (or B's) for 600 cycles. Each row's
                         outcome is forced, a completion with Relaxed Ordering passes a
                         held write, and a completion and a later read leave in both
                         orders. Counterexamples 1, 2 and 9 to 13 of the ordering models,
                         each swept over the cycles around its trace. Enqueues from 4
                         cycles before to 5 after a dequeue on every list, with one to
                         three heads queued. A random mix of odd data credits, 4-dword
                         headers and digests held for port 3 until every sender's window
                         and the shared pool are spent, then released
``test_broadcast``       Vendor-defined broadcasts (Type 0 and Type 1) with no data, 4
                         bytes, 512 bytes and a digest, copied unchanged to every port.
                         A broadcast followed at once by writes and reads to every port,
                         each copy waiting a credit loop for one posted header (DR-02).
                         Twelve broadcasts back to back with traffic from port 0 and
                         from below under backpressure. 0 to 4 downstream links up. Port
                         2's posted credits held until the reserve is full: the next
                         broadcast and every later TLP of port 0 wait 3,000 cycles, then
                         leave in order. Small broadcasts piling up on a starved port
                         while the other ports get theirs, then flushed and counted in
                         110h when its link falls, after which three 512-byte broadcasts
                         pass, so no reserve cell was lost. The same check after the
                         blocking port's link falls under a broadcast waiting for the
                         reserve, which then goes on without a copy for that port, and
                         after the upstream link-down reset. With two ports up, three
                         stuck copies of 512 bytes fill the reserve. A copy cut in
                         mid-transmission by link-down, on the first copy's port and on
                         another. Broadcasts between one-beat reads and writes at one
                         beat per cycle. Broadcasts above port 0's Max_Payload_Size or
                         with a wrong Length dropped as malformed with no copy. A
                         poisoned broadcast copied unchanged and recorded in the
                         upstream bridge's Detected Parity Error, after a poisoned
                         message routed by ID. Broadcasts with bridges in D3hot and with
                         every Command enable off. 400 random TLPs on every port with
                         broadcasts mixed in, backpressure and pauses
``test_pm_msgs``         PME_Turn_Off with acks in random order, one PME_TO_Ack only
                         after the last. A link-down in place of an ack. No port up,
                         three back to back with port 0's egress held (three
                         PME_TO_Ack), and one port up. A copy stuck on a port starved of
                         posted credits keeps the port awaited until its link falls,
                         which flushes the copy and sends the PME_TO_Ack. Ten gatherings
                         among 400 random TLPs, each endpoint answering its copy after a
                         random delay. Stray and repeated acks discarded without an
                         error. A second PME_Turn_Off before the acks, answered once.
                         PM_PME from every port behind its earlier writes, and through
                         bridges in D3hot. PM_Active_State_Nak on port 0 discarded.
                         Set_Slot_Power_Limit captured in 54h of the upstream bridge.
                         INTx, PME_TO_Ack and PM_PME on port 0, Set_Slot_Power_Limit,
                         PME_Turn_Off, broadcasts and PM_Active_State_Nak on ports 1 to
                         4 counted in 10Ch and reported with ERR_NONFATAL, and a
                         vendor-defined Type 1 broadcast from below discarded without an
                         error. An upstream link-down during a gathering: no PME_TO_Ack
                         for the later acks, and 54h back at 0
``test_hotplug``         Slot registers, slot outputs and Interrupt Line and Pin after
                         reset. Each slot event on every port without its enable, with
                         it, and with Hot-Plug Interrupt Enable, cleared by RW1C writes.
                         Slot Control commands by byte lane, Command Completed and its
                         interrupt, a command that writes one to Command Completed.
                         Interrupt Disable toggled under a pending interrupt. Data Link
                         Layer State Changed from link bounces. Set_Slot_Power_Limit on
                         link-up, suppressed by Auto Slot Power Limit Disable, and on
                         64h writes. Surprise removal with writes queued for the port,
                         and insertion. Block reset with inputs held changed
``test_intx``            Assert and Deassert of every wire of every port and the swizzle.
                         Four ports on one upstream wire with repeats. A random walk of
                         200 INTx messages under port 0 backpressure. DMA writes then
                         an interrupt from every port, the writes leaving first. Bridge
                         interrupts mixed with endpoint INTx and Interrupt Disable.
                         Link-down with wires asserted, a link bounce of port 2 in
                         mid-traffic, and the upstream link-down reset with wires and a
                         bridge interrupt asserted
``test_fc_growth``       Port 0's partner withholds posted (or completion) credits until
                         its window is spent. Port 1's posted window (512-byte writes to
                         the host) and port 2's completion window (completions of
                         512-byte root reads) are then spent whole, at a limit that has
                         stood acknowledged for 1,000 cycles, with one more TLP waiting.
                         Port 3's posted window stays idle through 5,000 cycles of the
                         hold, then is spent again after every growth until it reaches
                         its cap. Content, order, overflow counts and every window are
                         checked after the release
``test_pair_rate``       One-dword writes, and in other cases one-beat reads answered at
                         port 0 and at the other pair, offered back to back at one beat
                         per cycle on both ports of pair 1 and 2 and of pair 3 and 4, to
                         port 0 and to the other pair. Rates per port and per pair over
                         5,000 cycles after a 2,000-cycle warm-up. A burst of each
                         pair's whole posted and non-posted windows offered on both
                         ports in the same cycle
``test_random``          Constrained-random traffic on all five ports in every class,
                         with messages, starvation, link-down, window rewrites, a block
                         reset and an upstream link-down (section 3.1)
======================== ===============================================================

3.1 Random Traffic
------------------

``test_random`` drives raw TLPs on all five ports. Each port has a partner
that keeps one queue per class and sends the first class that the core's
credits cover, so a class without credits never holds up the others on its
link. Raw completers behind every port answer memory reads after 8 to 400
cycles with completions split at 64-, 128-, 256- or 512-byte boundaries, so
the completions of several reads interleave on one egress port. Transmit
backpressure, receive pauses and request rates are drawn again every 2,000
cycles. The traffic is drawn from the kinds listed in the following table.

================================ ==============================================================
Kind                             Content
================================ ==============================================================
Memory writes and reads          1 to 512 bytes at any alignment, in the memory and prefetchable
                                 windows of every downstream bridge and at their edges, and in
                                 32- and 64-bit host memory, from every port to every other port.
                                 Relaxed Ordering, any TC, poisoned writes and digests
I/O requests                     Reads from every port and writes to ports 1 to 4, in the I/O
                                 windows
Configuration requests           Type 0 and Type 1 reads of the bridges, Type 1 reads converted
                                 to Type 0 and forwarded unchanged, Type 1 reads above the
                                 subordinate bus and to bus 0 (port 0 only)
Unsupported requests             Reads, writes and I/O reads outside every window or in the
                                 ingress bridge's own window
Malformed writes                 Above Max_Payload_Size by a misaligned start, or across 4 KB,
                                 one in fifty (``test_random_mix_malformed`` only)
Messages from port 0             Vendor-defined broadcasts (Type 0 and Type 1) of 0 to 512 bytes,
                                 PME_Turn_Off, Set_Slot_Power_Limit, PM_Active_State_Nak, and
                                 vendor-defined messages routed by ID to every downstream bus
Messages from ports 1 to 4       Assert_INTx and Deassert_INTx of any wire, ERR_COR,
                                 ERR_NONFATAL and ERR_FATAL, PM_PME, and vendor-defined messages
                                 to the root complex and routed by ID to a peer or upstream
================================ ==============================================================

Every endpoint answers each PME_Turn_Off copy with a PME_TO_Ack after 1 to
400 cycles, and a new PME_Turn_Off is sent only after the previous gathering
has ended. Each stream programs the test topology and then draws, for every
bridge, the reporting enables of Device Control, Command SERR# Enable, Bridge
Control SERR# Enable and a Link Control 2 value, so the switch's own ``ERR_``
messages and the forwarding of ``ERR_`` messages from below both occur. The
interface specification names no AtomicOp and Device Capabilities 2 reads 0,
so the traffic holds none.

The cases are listed in the following table. Each one runs two streams, the
second after a block reset in which the partners also draw new InitFC values.

================================ ==============================================================
Case                             Episodes in each stream
================================ ==============================================================
``test_random_mix``              10,000 cycles of the traffic with messages, behind partners
                                 with random InitFC values (infinite data credits included)
``test_random_mix_malformed``    The same with malformed writes
``test_random_starvation``       One class of one port, drawn from all fifteen, held from the
                                 partner's last credit for four quarters of 2,000 cycles (8,000
                                 to 10,000 cycles in all). Every queued flow to another port, and
                                 every class that may pass the held one, must move in each
                                 quarter, and no TLP of the held class may leave
``test_random_link_down``        Two downstream links dropped while traffic aimed at them waits
                                 on held updates of random classes, then brought back, with the
                                 flush counters read back
``test_random_window_rewrite``   Two windows of downstream bridges shrunk, moved or closed while
                                 writes for them wait on held posted credits, ports 1 to 4
                                 sending only upstream during each rewrite, then restored
``test_random_resets``           A block reset and an upstream link-down, each at a random point
                                 of the traffic with messages. Port 0's first configuration
                                 write and a write on each of ports 1 to 4 wait for the links
                                 and must be taken in the first ``link_up`` cycle. The topology
                                 is then programmed again, without Link Control 2 after the
                                 upstream link-down, and the traffic goes on
================================ ==============================================================

The invariants of section 2 are checked in every stream as the following table
shows.

========================================== ====================================================
Invariant                                  Check in ``test_random``
========================================== ====================================================
No TLP lost or duplicated                  Every transmitted TLP matched against the model,
                                           nothing expected left at the end of a stream, and
                                           every read's tag freed by its last completion
The ordering table holds for every pair    Scoreboard order check of every transmitted TLP
of ports                                   against the earlier TLPs of its source, broadcast
                                           copies and INTx messages included
No credit is overdrawn                     Core to partner: every launch on every port checked
                                           against the partner's credits. Partner to core: the
                                           partners send only within the advertised credits,
                                           every limit the core advertises is checked at its
                                           UpdateFC against the largest window it may grant
                                           (initial for port 0 and the non-posted class, 9 / 288
                                           for posted and completion of ports 1 to 4, 12 pool
                                           steps above the floors, design specification, section
                                           5), no receiver overflow occurs, and every window
                                           comes back whole at the end of a stream
Every non-posted request is forwarded or   The model's list of open requests empty at the end of
answered exactly once                      each stream, and no read left without its completions
========================================== ====================================================

At the end of each stream Status, Secondary Status, Bridge Control, Device
Control and Status, Link Control 2 and the four counters of every bridge, and
the upstream bridge's Captured Slot Power Limit, are read and checked against
the model. After the upstream link-down this shows the sticky counters and
Link Control 2 fields kept.

Two outcomes are left open by the interface specification, and the checks
accept either. The core counts an error when it decides the TLP, and the core
reset discards a TLP not yet decided without a count, so the malformed and
unsupported counters may lack the count of a TLP taken within 64 cycles
before port 0's link falls, or of a request whose UR completion was still
queued then. A TLP whose routing snapshot is in doubt at a downstream
link-down (section 1) may be unsupported at its ingress bridge instead of
flushed, so its ``ERR_`` message, its Device Status bits and one unsupported
count of that bridge may or may not appear.

A stream draws from ``SEED``, the case name and the stream number, so a case
run alone repeats. CI runs ``SEED=1`` in both builds, 336,000 cycles, which
took 106 s of one core per build on a quiet machine and 254 s on a busy one.
``make test TESTS=test_random SEED=n`` runs any other seed. Each seed runs
the six cases on two streams each, 290,000 to 350,000 cycles in all. The seeds run outside CI on the design as built are listed in
the following table.

========= ======== ===================================================================
Build     Seeds    Result
========= ======== ===================================================================
Default   1 to 22  Seeds 12 and 20 stop at time 0, before any traffic, on the
                   assertion ``a_restart_rx_idle`` of ``csw_top``, which fails on the
                   random initial state while ``i_rst_n`` is low. The other 20 pass
Minimum   1 to 22  Seeds 12 and 20 stop the same way. The other 20 pass
========= ======== ===================================================================

Seeds 3, 5 and 6 of the default build first failed on the two open outcomes
above, which the model did not yet accept. They passed when run again after
the model was corrected.

4. Targets
==========

The targets are measured by ``make test`` and printed as ``TARGET`` lines.
The first target counts cycles in which the port 0 partner had a write ready
but no credit, and also requires at least 99% of the offered link rate, because
a core that lowers ``rx_ready`` stalls the link as surely as one that
withholds credits. Idle latency is measured from the cycle of a TLP's last
ingress beat to its first ``tx_valid``.

The DMA write tests measure the rate over cycles 3,000 to 23,000 of the
load, after a dozen credit loops, and count the framing of 8 bytes per TLP as
the link models do. These figures and their limits are listed in the
following table.

======================================== ============================================ =========
Test                                     Figure                                       Limit
======================================== ============================================ =========
``test_dma_write_one_port``              Rate of port 1's writes, share of its link   95%
``test_dma_write_four_ports``            Upstream rate of all writes, share of the    95%
                                         upstream link
``test_dma_write_four_ports``            Each port's rate, share of a quarter of the  80%
                                         measured total
``test_ar03_paired_returns``             Cycles in which port 0's partner had a write 0
                                         ready but no posted credit, in 30,000 cycles
``test_ar03_paired_returns_with_drops``  The same with every sixteenth write          0
                                         unroutable
``test_ar03_returns_across_pairs``       Cycles in which port 0's partner had a write 0
                                         ready but no posted credit, writes to ports
                                         1 and 3 at 95% of each link
``test_pair_link_rate``                  Rate delivered on port 1 and on port 2,      95%
                                         share of the rate offered (95% of each link)
``test_pair_link_rate``                  Cycles in which port 0's partner had a write 0
                                         ready but no posted credit, same run
``test_pair_link_rate_ports34``          The same two figures for ports 3 and 4       95%, 0
``test_idle_latency_more_paths``         Idle latency of every path it measures       10 cycles
``test_fc_growth_posted``                Cycles from port 1's spent posted window to  1,500
                                         an UpdateFC with a larger limit
``test_fc_growth_completion``            The same for port 2's completion window      1,500
``test_fc_growth_long_hold``             The same for every step of port 3's posted   1,500
                                         window up to its cap
``test_pair_rate_writes_ports12``        TLPs accepted per cycle by ports 1 and 2     0.9
                                         together over 5,000 cycles
``test_pair_rate_reads_ports12``         The same with one-beat reads                 0.9
``test_pair_rate_writes_ports34``        The same for ports 3 and 4 with writes       0.9
``test_pair_rate_reads_ports34``         The same for ports 3 and 4 with reads        0.9
``test_pair_burst_ports12``              TLPs per cycle of the burst on ports 1 and   0.9
                                         2, from the first offered beat to the last
                                         taken
``test_pair_burst_ports34``              The same for ports 3 and 4                   0.9
======================================== ============================================ =========

The starvation tests hold one class of one port for at least 20,000 cycles
after the partner's last header is spent, and require that every other listed
flow moves in each quarter of that window and that no TLP of the held class is
sent. The rates the other flows keep over the window are printed by
``make test`` as the ``TARGET starvation`` lines and are listed in the
following table for seed 1, in TLPs per 1,000 cycles. A flow is named by
direction, port and class (``tx0 NP`` counts the non-posted TLPs transmitted
on port 0, ``rx1 CPL`` the completions received on port 1). The rates are set
by the traffic each test offers (request tags, write periods and completer
latencies), not by the switch's capacity.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Test
     - Held
     - Rates kept
   * - ``test_starve_posted_downstream``
     - P, port 1
     - rx1 NP 15.10, tx0 NP 15.15, tx1 CPL 30.20, tx1 NP 7.50, rx1 CPL 15.00,
       tx0 CPL 15.00, tx2 P 13.90, tx3 P 13.90, tx4 P 13.85, tx0 P 37.50
   * - ``test_starve_nonposted_downstream``
     - NP, port 2
     - tx2 P 20.80, tx3 P 20.85, tx2 CPL 20.90, rx2 NP 10.75, tx3 CPL 20.95,
       tx4 CPL 20.90, tx0 NP 32.15, tx0 P 28.35
   * - ``test_starve_completion_downstream``
     - CPL, port 3
     - tx3 P 20.85, rx4 CPL 14.60, tx0 CPL 14.60, tx1 CPL 11.60, tx2 CPL 11.20,
       tx4 CPL 11.45, tx0 P 34.00, tx0 NP 8.55
   * - ``test_starve_completion_upstream``
     - CPL, port 0
     - tx1 CPL 15.10, tx2 CPL 15.10, tx3 CPL 15.10, tx4 CPL 15.10, tx0 NP 30.25,
       tx2 P 43.95, tx1 P 10.45

5. Review Findings
==================

Each finding of the design review record has the test or run named there.
Three findings of the first review also have top-level tests, as the following
table shows.

===== =========================================== ==============================================
ID    Test                                        Stimulus and check
===== =========================================== ==============================================
DR-02 ``test_broadcast_then_requests``,           A broadcast of 0, 4, 64 and 512 bytes behind a
      ``test_broadcast_reserve_full``             write that spends each port's one posted
                                                  header, followed at once by a read and a write
                                                  to every port. No copy is passed. With port
                                                  2's copy of a 512-byte broadcast stuck, the
                                                  reserve lacks room for the next one, which
                                                  waits at port 0 with every later TLP for
                                                  3,000 cycles, and all leave in order after
                                                  the release
DR-03 ``test_dr03_back_to_back_one_list``,        A read, completion or write enqueued to a list
      ``test_cex01_bypass_at_dequeue``            of port 3 from 4 cycles before to 5 after the
                                                  launch of the head ahead of it, with one to
                                                  three heads queued and their launch timed by
                                                  the partner's UpdateFC. Every spacing from 2
                                                  before to 3 after reached, each TLP sent once
                                                  and in order, within 20 cycles of its earliest
                                                  launch
DR-08 ``test_dr08_odd_credits_store_nearly_full`` Writes, reads and completions of odd data
                                                  credits (40% of one credit, the rest 15 to
                                                  31), half with 4-dword headers and half with
                                                  digests, from ports 0, 1, 2 and 4 to port 3
                                                  while port 3's partner returns no credit for
                                                  20,000 cycles, past the 18,000-cycle UpdateFC
                                                  of every class. Every class of every sender
                                                  waits for credits, all 11 pool steps are
                                                  granted and about 500 cells of TLPs are
                                                  stored. Content, order and every window are
                                                  checked after the release
===== =========================================== ==============================================

Enumeration by the root complex (``test_rc_enum``) covers DR-04
with port 0's non-posted class at its initial four headers through several
hundred configuration requests. A configuration write taken in the first
link-up cycle after a block reset and after the upstream link-down reset
(``test_cfg_first_cycle_after_reset``, ``test_cfg_sticky_over_link_down``)
adds to the DR-07 tests of ``test_reset``. The findings of the area and timing restructure are covered as the
following table shows.

===== ======================================== ==============================================
ID    Test                                     Stimulus and check
===== ======================================== ==============================================
AR-01 ``test_ar01_starved_list_past_recycle``  Ten posted TLPs of 4 to 512 bytes from four
                                               sources, a root read and completions wait for
                                               port 2 while at least 3,000 cycles and 1,536
                                               cells of other traffic pass. Content, order
                                               and every window checked after release
AR-02 ``test_target_idle_latency``,            One-beat and many-beat TLPs of every class
      ``test_idle_latency_more_paths``         downstream, upstream and peer to peer, paired
                                               and unpaired ports, at most 10 cycles
AR-03 ``test_ar03_paired_returns``,            256-byte writes from port 0 at 126 Gb/s to
      ``test_ar03_returns_across_pairs``,      ports 1 and 2 in pairs of random order, more
      ``test_ar03_paired_returns_with_drops``  than 29 same-cycle ends, and the same with
                                               unroutable writes dropped at the ingress.
                                               The same to ports 1 and 3, which sit in
                                               different pairs, at 95% of each link. Every
                                               header and data credit seen once in port 0's
                                               limit, no posted credit stall of port 0, and
                                               port 0's window whole
AR-04 ``test_ar04_cut_and_short_tlps``         512-byte writes cut by link-down after 4 to 8
                                               beats, and writes whose payload stops short of
                                               a Length of 128 dwords on the same port and on
                                               port 0, on every downstream port in turn until
                                               these TLPs have taken more than 1,024 cells.
                                               InitFC after each link-up, content and windows
                                               checked
AR-05 ``test_pair_link_rate``,                 256-byte writes from port 0 to the two ports
      ``test_pair_link_rate_ports34``          of one pair, each offered 95% of its link for
                                               30,000 cycles. Each port delivers at least
                                               95% of its offered rate over cycles 3,000 to
                                               30,000, port 0 never stalls for posted
                                               credits, returns checked as for AR-03
===== ======================================== ==============================================

The findings of the link-down flush and the counterexamples of the ordering
models that need it are covered as the following table shows.

====== ============================================ ==========================================
ID     Test                                         Stimulus and check
====== ============================================ ==========================================
DR-06  ``test_link_down_mid_transmission``          A 512-byte write and completion cut after
                                                    1 to 30 transmit beats, a read and a
                                                    converted configuration write stalled on
                                                    the stream, on every downstream port. A
                                                    write and a completion cut in reception
DR-09  ``test_link_down_starved_returns_at_once``   Port 3, then port 1, starved of all three
                                                    classes with at least 30 TLPs queued. The
                                                    link model drops for one cycle and trains
                                                    again at once, so only link_enable holds
                                                    it down
SR-1   ``test_link_bounce_posted_window_spent``     Port 3's posted window spent by writes
                                                    held behind port 0's posted credits. The
                                                    link stays down 1,000 cycles until they
                                                    leave, then comes back with InitFC only
SR-2   ``test_link_down_routed_before_fall``        A read, a write and a completion from
                                                    port 0, with the link of port 2 or 4
                                                    falling 0 to 12 cycles after each is taken
DR-04, ``test_cx7_ur_credit_to_requester``          Port 0's non-posted limit grows by one
SR-4                                                when the UR completion leaves, and not
                                                    before. Port 3 presents its initial limits
CX-3   ``test_cx3_cut_posted_counted_once``         Counterexample 3 of the ordering models
CX-4   ``test_cx4_dropped_posted_counted``          Counterexample 4
CX-5   ``test_cx5_ur_behind_posted``                Counterexample 5
CX-6   ``test_cx6_ur_after_later_posted``           Counterexample 6
CX-8   ``test_cx8_flush_behind_ingress``            Counterexample 8, with writes of 4, 128
                                                    and 512 bytes
====== ============================================ ==========================================

Every test of ``test_link_down`` also checks exactly one answer per request,
the partner's credits, each bridge's Flush Drop and Flush UR against the
model, and ends with 5,000 cycles of 256-byte writes at port 0's full rate,
which must see no credit stall and at least 99% of the link, and with every
credit window whole.

6. Mutants
==========

``mutants/mutants.tsv`` holds 27 deliberate test bugs, one line each, drawn
with ``shuf`` across the units by ``mutants/draw.py`` and committed before any
run. ``make mutants`` applies each to its own copy of ``rtl/`` and runs the
test named in its row. A build error or a wall-clock time-out is not a kill.
The results are listed in the README.

The area and timing restructure removed the lines of fifteen rows (M02, M04,
M05, M07, M11, M13, M14, M15, M17, M18, M19, M20, M25, M29 and M30 of the
first draw), which left the table, and a second draw added M29 to M43 from
the restructured sources. The row of the local writer's reserved completion
bit (M43) names the configuration unit test, which also runs the local
writer's cases, instead of the whole top level that the draw picks for a unit
without a testbench of its own.

The configuration capabilities, the move of the local writer into its own
file and the removal of the unused FIFO took the lines of M01, M08, M21, M23,
M24, M28, M40 and M43, and those rows left the table. A third draw added M44
to M52 from the new sources. Its row M46 named port 0's request gate in the
flush sequencer, which no unit read, and left the table when that unused bit
was removed. The rows of the core reset (M47, M48) name
``test_reset_enable_timing``, which was written after both survived the
upstream link-down test first named, and the rows of the local writer (M50,
M51) name its unit test. M52 survives: it changes the reset value of the
queue's read starvation flag, which gates only read issue, and no list has a
read pending in the first cycle after reset. It is waived with that reason in
``mutants/waived.tsv`` and is not proved equivalent. ``make mutants`` passes
when every other row is killed and at most two rows are waived or proved
equivalent.

The rewritten growth logic of flow control took the lines of M29 and M41, and
the head free that left the egress read port took the line of M39, so those
rows left the table. No draw has replaced them yet. The rows whose lines
moved into the new submodules of the ingress, egress and queue, or were
reformatted by Verible, follow their lines there with the same fault.

7. Planned Tests
================

No test is planned beyond those of section 3.
