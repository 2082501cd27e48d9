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
its 64h. The model applies a configuration write when it is received, and the
core before its completion is sent. A Set_Slot_Power_Limit made after a write
to the upstream bridge's Secondary Bus Number is received and before its
completion has left port 0 may therefore carry the Requester ID of the old or
the new bus number, and one already waiting when the write is received may
carry any bus number. INTx messages on port 0 are not predicted one by one, because a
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
                         under Parity Error Response, Master Data Parity Error. A
                         write, a read and a completion behind one to four TLP
                         prefixes on every port, the partner counting the header
                         behind them, each window back whole after the drop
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
                         ERR_COR and counted by the bridge of their ingress port.
                         ``ERR_`` messages from ports 1, 2 and 4 reach port 0 while
                         bridge 3's memory window is at reset, its Memory Space Enable
                         is clear or its prefetchable window covers address 0, and
                         with bytes 8 to 15 inside another bridge's window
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
                         above a subordinate bus, Type 1 requests to bus 0 while the
                         upstream bridge's secondary bus is 0, completions carrying
                         10-bit tags, and a memory window shrunk, moved and restored
                         with writes and reads queued for it
``test_targets``         First target, first target after a burst of one-dword writes,
                         idle latency in both directions and on the peer, read and
                         completion paths, InitFC values of every port
``test_reset``           Block reset in mid-traffic, repeated resets at random points,
                         a configuration write as the first TLP after reset. Each
                         downstream link-down alone and in mid-traffic, upstream
                         link-down, Secondary Bus Reset of a downstream bridge and of
                         the upstream bridge, Link Disable of every downstream bridge,
                         each followed by a TLP taken in the first link_up cycle.
                         Sticky flush counters kept by the upstream link-down and
                         cleared by a block reset
``test_stale_link``      Link layers that keep ``link_up`` high for a random time after
                         ``link_enable`` falls while their partners keep offering TLPs
                         and UpdateFCs: an upstream link-down in mid-traffic (downstream
                         links 9 to 120 cycles late), a block reset (every link 12 to
                         150 cycles late, port 0 included), and Link Disable of each
                         downstream bridge (1 to 4 cycles late). Every cycle
                         ``rx_ready``, ``tx_valid`` and ``updfc_req`` of a stale or
                         disabled port are low, no partner limit goes backwards, the
                         late fall of port 0 resets nothing, and a TLP offered in the
                         first ``link_up`` cycle after each reset is taken in that
                         cycle or the next. All traffic afterwards passes the
                         scoreboards
``test_link_down``       Surprise link-down of every downstream port with all three
                         classes queued, a starved port whose link returns at once,
                         TLPs cut in mid-transmission and mid-reception, TLPs routed
                         0 to 12 cycles before the link falls, a link bounce with the
                         posted window spent, counterexamples 3 to 8 of the ordering
                         models, and flushed reads with 10-bit tags answered with their
                         whole tags. Each ends with the flush counters read back and a
                         run at port 0's full rate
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
``test_store_recycle``   Port 2's posted credits held while more than the whole store is
                         recycled around ten waiting writes, a read and completions,
                         then released
``test_posted_returns``  Writes from port 0 at the upstream rate to ports 1 and 2, which
                         share a bank slot pair, ending in the same cycle, also with
                         unroutable writes mixed in, and to ports 1 and 3 at 95% of each
                         link. Every posted credit returned to port 0 once
``test_pair_link_rate``  Writes from port 0 to both ports of each pair at 95% of each
                         link, the rate each port delivers
``test_cut_tlps``        Writes cut by link-down after 2 to 4 cells and payloads shorter
                         than their Length, on every downstream port in turn
``test_pair_link_down``  Both ports of pair 3 and 4 take a one-beat write in the same
                         cycle, so one header waits for the shared decoder, and one
                         port's link falls 1 to 4 cycles later with a read from port 0
                         queued for it. The write is forwarded once and the flush's UR
                         completion waits behind it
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
                         for the later acks, and 54h back at 0. PM_PME to port 0 beside
                         a memory window at reset, as for ``ERR_`` messages, and messages
                         routed by ID, broadcast, local and gathered with bytes 8 to 15
                         inside a window, each following its own rule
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
``test_fc_edges``        Port 1 spends its one-header posted window, or port 2 its
                         completion window, while port 0 takes no beat, and its link
                         falls in each cycle from 4 before to 4 after the growth seen at
                         the ports (1 to 9 cycles after the header beat). The flush must
                         stay open while the TLP is stored, the new link must start from
                         InitFC, and the window must then double to its cap. The last
                         credit's header beat placed from 6 cycles before to 4 after a
                         return reaches the limit, at windows of 2 to 8 headers, 300
                         cycles after the last UpdateFC and just after it. Ports 0, 1
                         and 2 receiving and sending 16-cell writes, reads and
                         configuration reads at once, every flow moving in each 2,000
                         cycles. Limits, windows, pool steps and UpdateFC timing are
                         checked in every cycle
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

CI runs every module on the default build and only ``test_cfg_space``,
``test_hotplug``, ``test_intx`` and ``test_rc_enum`` on the minimum build
(``make test-minimum``, list ``MINIMUM_TESTS`` in the Makefile). The minimum
build removes the slot registers and events, the Set_Slot_Power_Limit
messages of ports 1 to 4, the INTx wires and the bridges' own interrupts. It
holds the slot outputs at Slot Control's reset values and clears Slot
Implemented and Interrupt Pin (interface specification, sections 9 and 11).
Those four modules read each register and field that changes, drive the slot
inputs and send INTx messages from every port. The other units are the same
RTL with the same parameters in both builds, and ``csw_svc`` and ``csw_cfg``
have unit tests on all four combinations of ``HOTPLUG_EN`` and ``INTX_EN``.
``make test BUILD="-GHOTPLUG_EN=0 -GINTX_EN=0"`` still runs the whole suite
on the minimum build.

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
run alone repeats. CI runs ``SEED=1`` on the default build, 336,000 cycles, which
took 106 s of one core on a quiet machine and 254 s on a busy one.
``make test TESTS=test_random SEED=n`` runs any other seed. Each seed runs
the six cases on two streams each, 290,000 to 350,000 cycles in all. The
seeds run outside CI are listed in the following table. The first two rows
were run before the stale link, message routing, prefix credit and 10-bit tag
fixes, the last row after them, beside seed 1 of the default build in CI.

========= ======== ===================================================================
Build     Seeds    Result
========= ======== ===================================================================
Default   1 to 22  Seeds 12 and 20 stop at time 0, before any traffic, on the
                   assertion ``a_restart_rx_idle`` of ``csw_top``, which fails on the
                   random initial state while ``i_rst_n`` is low. The other 20 pass
Minimum   1 to 22  Seeds 12 and 20 stop the same way. The other 20 pass
Default   2 to 7,  Seeds 2 to 7 pass. Seed 7 first stopped at time 0 on the new
          12       assertion ``a_stale_quiet``, which sampled the random initial
                   state at the first clock edge, and passed once the testbench held
                   ``i_rst_n`` low before that edge. Seed 12 still stops at time 0 on
                   ``a_restart_rx_idle``, before the testbench drives any input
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
``test_returns_within_pair``             Cycles in which port 0's partner had a write 0
                                         ready but no posted credit, in 30,000 cycles
``test_returns_within_pair_with_drops``  The same with every sixteenth write          0
                                         unroutable
``test_returns_across_pairs``            Cycles in which port 0's partner had a write 0
                                         ready but no posted credit, writes to ports
                                         1 and 3 at 95% of each link
``test_pair_link_rate_ports12``          Rate delivered on port 1 and on port 2,      95%
                                         share of the rate offered (95% of each link)
``test_pair_link_rate_ports12``          Cycles in which port 0's partner had a write 0
                                         ready but no posted credit, same run
``test_pair_link_rate_ports34``          The same two figures for ports 3 and 4       95%, 0
``test_idle_latency_more_paths``         Idle latency of every path it measures       10 cycles
``test_fc_growth_posted``                Cycles from port 1's spent posted window to  1,500
                                         an UpdateFC with a larger limit
``test_fc_growth_completion``            The same for port 2's completion window      1,500
``test_fc_growth_long_hold``             The same for every step of port 3's posted   1,500
                                         window up to its cap
``test_growth_at_link_down_posted``      Cycles from each spent window of port 1 to   1,500
                                         an UpdateFC with a larger limit, up to the
                                         cap, after the link-down sweep
``test_growth_at_link_down_completion``  The same for port 2's completion window      1,500
``test_store_pair_full_load``            Longest run of cycles with a beat offered    97
                                         and ``rx_ready`` low, ports 1 and 2 (a cell
                                         write stall and the pair decoder's cycle)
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

Each measured run lasts only as long as its figure needs, because the long
runs set the time of ``make test``. A credit loop takes about 300 cycles, and
the core requests an UpdateFC for every class at least every 18,000 cycles
(interface specification, section 4). The length of each run and its reason
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Tests
     - Length in cycles
     - Reason
   * - ``test_target_posted_rate``,
       ``test_target_posted_rate_after_small_writes``
     - 50,000
     - The first target is stated over 50,000 cycles.
   * - ``test_target_completion_rate``,
       ``test_completion_rate_after_writes``
     - 5,000, then 20,000 measured
     - The completion windows grow during the warm-up. About 60 credit loops
       are measured, so the data of one loop moves the figure by less than
       2%. The 10,000 cycles of writes before the second case empty the
       shared pool (SR-5).
   * - ``test_dma_write_one_port``, ``test_dma_write_four_ports``
     - 3,000, then 20,000 measured
     - As for the second target, with the posted windows of ports 1 to 4.
   * - ``test_returns_within_pair``,
       ``test_returns_within_pair_with_drops``,
       ``test_returns_across_pairs``
     - 30,000
     - The return check needs more than 29 same-cycle ends (124 to 709 at
       seed 1), and a backlog on the pair lengthens port 0's credit loop only
       after thousands of cycles (RV-03).
   * - ``test_pair_link_rate_ports12``, ``test_pair_link_rate_ports34``
     - 3,000, then 9,000 measured
     - About 30 credit loops and 400 writes per port. The fault of IR-2
       delivered about 92% of the offered rate, which any window of this
       length shows.
   * - ``test_pair_rate_*``
     - 2,000, then 5,000 measured
     - Growth of the posted and completion windows, then about 16 loops.
   * - ``test_store_pair_full_load``
     - 2,000, then 12,000 measured
     - Six windows of 2,000 cycles for the progress check, about 40 credit
       loops, with the shared pool spent during the warm-up.
   * - Starvation tests, ``test_dr08_odd_credits_store_nearly_full``,
       ``test_fc_growth_*``
     - 20,000 held, growth waits up to 19,000
     - The hold spans one 18,000-cycle UpdateFC of every class, so the held
       class stays starved across its periodic UpdateFC, and a growth that
       comes only with that UpdateFC is still measured.
   * - ``test_starved_list_past_recycle``
     - 3,000 and 1,536 cells at least
     - The store must recycle one and a half times while the list waits.
   * - Full-rate runs that end each ``test_link_down`` test
     - 5,000
     - About 16 credit loops at port 0's full rate after the flush.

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
AR-01 ``test_starved_list_past_recycle``       Ten posted TLPs of 4 to 512 bytes from four
                                               sources, a root read and completions wait for
                                               port 2 while at least 3,000 cycles and 1,536
                                               cells of other traffic pass. Content, order
                                               and every window checked after release
AR-02 ``test_target_idle_latency``,            One-beat and many-beat TLPs of every class
      ``test_idle_latency_more_paths``         downstream, upstream and peer to peer, paired
                                               and unpaired ports, at most 10 cycles
AR-03 ``test_returns_within_pair``,            256-byte writes from port 0 at 126 Gb/s to
      ``test_returns_across_pairs``,           ports 1 and 2 in pairs of random order, more
      ``test_returns_within_pair_with_drops``  than 29 same-cycle ends, and the same with
                                               unroutable writes dropped at the ingress.
                                               The same to ports 1 and 3, which sit in
                                               different pairs, at 95% of each link. Every
                                               header and data credit seen once in port 0's
                                               limit, no posted credit stall of port 0, and
                                               port 0's window whole
AR-04 ``test_cut_and_short_tlps``              512-byte writes cut by link-down after 4 to 8
                                               beats, and writes whose payload stops short of
                                               a Length of 128 dwords on the same port and on
                                               port 0, on every downstream port in turn until
                                               these TLPs have taken more than 1,024 cells.
                                               InitFC after each link-up, content and windows
                                               checked
AR-05 ``test_pair_link_rate_ports12``,         256-byte writes from port 0 to the two ports
      ``test_pair_link_rate_ports34``          of one pair, each offered 95% of its link for
                                               12,000 cycles. Each port delivers at least
                                               95% of its offered rate over cycles 3,000 to
                                               12,000, port 0 never stalls for posted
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
RV-01, ``test_pair_header_waiting_at_link_down``    Ports 3 and 4 take a one-beat write in
RV-02                                               the same cycle, so one header waits for
                                                    the pair's decoder, and the link of one
                                                    falls 1 to 4 cycles later with a read
                                                    from port 0 queued for it. The write is
                                                    forwarded once, and the UR completion
                                                    waits behind it while port 0's partner
                                                    holds its posted credits
====== ============================================ ==========================================

Every test of ``test_link_down`` also checks exactly one answer per request,
the partner's credits, each bridge's Flush Drop and Flush UR against the
model, and ends with 5,000 cycles of 256-byte writes at port 0's full rate,
which must see no credit stall and at least 99% of the link, and with every
credit window whole.

6. Mutants
==========

``mutants/mutants.tsv`` holds 30 deliberate test bugs, one line each, with the
old text, the new text, the class (control or data) and the test that kills
the row. ``make mutants`` applies each row of the units listed in
``mutants/enabled.txt`` to its own copy of ``rtl/`` and runs that test. A
failing test, an assertion or the testbench's cycle watchdog counts as a kill.
A build error or a wall-clock time-out does not. The target passes when every
row is killed apart from at most two rows, each proved equivalent or waived
with its reason in ``mutants/waived.tsv``.

6.1 Draws
---------

``mutants/draw.py`` lists every RTL line of ``rtl/csw.f`` that holds one of
its fixed fault operators, outside the top level, the RAM wrapper, the
packages and the assertion blocks, and shuffles the list with ``shuf`` fed
from the seed text ``clarkia-psw mutants``. It then adds rows until the table
holds 15 control and 15 data rows. Each row goes to the unit with the fewest
rows that still has a line of a wanted class, and takes that unit's next line
in the shuffled order. The fault is the operator that fits the line, rotated
by row number. A draw only adds rows, and the table is committed before any
run of its new rows. The test column starts as the unit testbench and is then
narrowed to the quickest test that kills the row.

The area and timing restructure, the configuration capabilities and the
rewritten flow-control growth logic removed the lines of earlier rows, which
left the table. A draw (``python3 mutants/draw.py``) added M53 to M55 in the
port services and configuration units, which had no row. The bus 0
configuration fix removed the line of M36 and the 10-bit completion tag
removed that of M50, and the latest draw added M56 in the configuration unit
and M57 in the port services. No test killed M57 until
``test_slot_power_merge_while_queued`` was added to the port services unit
testbench. Rows whose
lines moved into submodules or were reformatted follow their lines there with
the same fault.

6.2 Results
-----------

The table contains the following rows per unit.

=============== ==== ======= ==== ================================================
Unit            Rows Control Data Row IDs
=============== ==== ======= ==== ================================================
``csw_ingress``    4       3    1 M03, M10, M30, M34
``csw_store``      5       5    0 M09, M12, M16, M31, M33
``csw_queue``      4       1    3 M32, M35, M45, M52
``csw_fc``         3       2    1 M06, M22, M38
``csw_egress``     4       0    4 M26, M27, M37, M42
``csw_err``        3       2    1 M44, M49, M51
``csw_rst``        2       0    2 M47, M48
``csw_svc``        3       1    2 M53, M55, M57
``csw_cfg``        2       1    1 M54, M56
Total             30      15   15
=============== ==== ======= ==== ================================================

The last run of ``make mutants``, in ``.ci/run`` on a clean clone of the
corrected RTL, killed 28 rows, proved M06 equivalent and left M52 surviving
under its waiver, so the target passed. It ran with the default ``JOBS=8`` on
a machine shared with layouts, a gate-level simulation and random traffic
runs, took 830 s, and its rows took 3,685 s together. Each row builds one
Verilator model and runs its simulation, so the build dominates its time.
The time of the target on an unloaded 8-core machine was not measured.

M06 loads the UpdateFC spacing counter with ``GAP - 2`` instead of
``GAP - 1`` at reset and link-down. It is proved equivalent by a k-induction
miter of the UpdateFC scheduler against its mutant copy
(``mutants/equiv/csw_fc_update_miter.sv``, depth 24). M52 changes the reset
value of the queue's read starvation flag. The flag gates only read issue,
and the pending-read flags that request a read share its reset, so no list
has a read pending in the first cycle after any reset and no test can observe
the change. It is waived with that reason and is not proved equivalent.

The rows of the core reset (M47, M48) run ``test_reset_enable_timing`` of the
top level, because the reset unit has no testbench of its own. The row of
the local writer (M51) runs its cases in the configuration unit test.

7. Coverage
===========

``make coverage`` runs the whole of ``make test`` and of ``make test-minimum``
on Verilator builds made with ``--coverage-line --coverage-user``, merges the
data of every module with ``verilator_coverage`` and prints line and branch
figures per unit and for the RTL as a whole. The coverage builds are ordinary
test builds in every other respect (``--assert``, ``--x-initial unique``,
random initial state, the same seeds and the same known failures), so their
pass and fail results stand for ``make test`` and ``make test-minimum``.
``make test COVERAGE=1`` runs a selection the same way, and
``make coverage-report`` reports on the data left by earlier runs.

7.1 Measures
------------

Verilator's line coverage gives a point for every block of statements, every
``case`` item and every arm of an ``if`` or a conditional operator. A line is
covered when a point on it is reached. The branch figure counts the arms of
every ``if`` and conditional operator, which Verilator reports as branch
points (``--coverage-expr`` measures terms of expressions instead and is not
used). Every file of ``rtl/csw.f`` counts toward the unit whose name
prefixes it (``csw_ingress_decode.sv`` and ``csw_ingress_pkg.sv`` toward
``csw_ingress``), and ``csw_pkg``, ``csw_rst`` and the wrappers ``csw_ram_sp``
and ``csw_sync`` are reported under their own names. The instances of one
module are summed, and the unit testbenches count as well as the top level.

``make coverage`` fails when the line or the branch figure of the whole RTL is
below 90%, when a cover point of section 7.2 is never hit, when a module that
ran left no coverage data, or when a line of the data or of the exclusion
list cannot be read. The points not reached are listed in
``build/coverage/missed.txt``.

An exclusion in ``dv/coverage/exclusions.txt`` names a file, a point kind and
a source text, with its reason. Only points that no run can reach are
excluded, in five groups: functions evaluated only at elaboration,
``default`` items of complete cases, the else arm of
a checker model's guard behind its own assertion, a parameter value that no
build uses, and case items that return from a function. Verilator 5.052
counts a case item after its statements, so an item that returns is never
counted although the function's block point shows it is reached. An
exclusion that matches a reached point, or no point, fails the report.

7.2 Cover Points
----------------

The cover points of this plan are ``cover property`` statements in
``dv/cover/csw_cover.sv``, bound into ``csw_top`` and its units in coverage
builds only. They are listed in the following table.

========================== ===================================================
Cover point                Condition
========================== ===================================================
``c_starved_pN_C``         A head of class C (``p``, ``np``, ``cpl``) waits at
                           egress port N with the partner's header or data
                           credits of C at zero for 2,000 consecutive cycles,
                           for each of the five ports and three classes
``c_order_A_then_B``       A TLP of class B is enqueued to an egress port whose
                           head of class A came from the same ingress port,
                           for each of the nine rows of the ordering table
                           (interface specification, section 7)
``c_down_pN_C``            The link of downstream port N falls with a TLP of
                           class C queued for it, for ports 1 to 4
``c_reset_block``          ``i_rst_n`` falls with traffic in flight
``c_reset_up_link_down``   ``link_up`` of port 0 falls with traffic in flight
``c_reset_hot_reset``      Secondary Bus Reset of a downstream bridge rises with
                           traffic in flight
``c_reset_link_down``      The link of a downstream port falls with traffic in
                           flight on it
``c_route_K``              A header is parsed with routing kind K (memory, I/O,
                           message by address, ID, configuration, to the root
                           complex, unsupported, silent discard)
``c_outcome_O``            A routing decision of outcome O (forward, local,
                           unsupported, quiet drop)
``c_malformed_R``          A header fails malformed rule R (reserved type,
                           payload size, 4 KB crossing, configuration or I/O
                           fields, byte enables), or the dwords received
                           differ from the header (``c_malformed_length``)
``c_err_S_sent``           The error unit hands an ``ERR_COR``,
                           ``ERR_NONFATAL`` or ``ERR_FATAL`` message to the
                           local writer
``c_pool_full``            The shared pool of flow-control growth steps is
                           fully granted
``c_bcast_reserve_wait``   A broadcast header waits for the replication reserve
========================== ===================================================

The starvation tests of section 3 hold four of the fifteen port and class
pairs. ``test_starve_each_class`` holds each class of each port in turn for
3,000 cycles after the partner's last header is spent, with TLPs of that class
queued for the port, and checks that none is sent and that a peer write
stream keeps moving. Messages routed by address are sent by
``test_message_routed_by_address``, and a TLP that runs 2,100 dwords past its
Length, which saturates the ingress dword count, by
``test_malformed_overlong``.

7.3 Results
-----------

The figures below were printed by ``make coverage`` in ``.ci/run`` on a clean
clone with seed 1: the whole default suite (27 top-level modules, with the
four known failures of ``dv/known_failures.txt`` as expected failures, and
108 unit testbench and model cases) and the four modules of
``make test-minimum``, merged. The figures are listed in the following table.

============== ================= =================
Unit           Lines             Branches
============== ================= =================
csw_ingress    788/788   100.0%  284/284   100.0%
csw_store      384/384   100.0%  152/152   100.0%
csw_queue      373/373   100.0%  120/120   100.0%
csw_fc         269/269   100.0%  104/104   100.0%
csw_egress     275/275   100.0%  136/136   100.0%
csw_cfg        132/132   100.0%   54/54    100.0%
csw_err        269/269   100.0%  106/106   100.0%
csw_svc        181/181   100.0%   46/46    100.0%
csw_rst         22/22    100.0%    8/8     100.0%
csw_pkg          4/4     100.0%    0/0        --
csw_ram_sp       9/9     100.0%    4/4     100.0%
csw_sync         7/7     100.0%    2/2     100.0%
Total          2713/2713 100.0%  1016/1016 100.0%
============== ================= =================

``csw_top`` holds only instances and continuous assignments, which carry no
line points in Verilator. The report excluded 104 line points and 26 branch
points, each listed with its reason in ``dv/coverage/exclusions.txt``. Every
one of the 63 cover points of section 7.2 was hit. The fewest hits were one
for ``c_reset_hot_reset``, two for ``c_down_p3_cpl``, three for
``c_down_p1_cpl`` and five for ``c_down_p4_cpl``, so these depend on the
timing of the reset and link-down tests under their random delays.

8. Formal Proofs
================

``make formal`` runs every ``formal/*.sby`` file with SymbiYosys in
``build/formal``, one run per file and up to ``FORMAL_JOBS`` runs at once
(``CSW_JOBS`` when it is set, otherwise the number of cores). It prints one
line per proof with its mode, engine, depth, result and wall-clock seconds.
Any result other than PASS fails the target, and so do a missing ``sby``, a
run that leaves no status file and a file without a ``timeout`` option. Every
proof has a timeout of 600 seconds except ``store``, whose ``abc pdr`` run
took 521 seconds alone on an 8-core machine (567 seconds on the RTL before
the latest fixes), 640 seconds beside the other proofs in ``make formal``,
and ran past 600 seconds in four runs while the machine was shared, so its
timeout is 1,800 seconds.

The proofs are listed in the following table. The figures were measured by
``make formal`` with ``FORMAL_JOBS=2``, which took 3 minutes 38 seconds in
all. The time of ``abc pdr`` varies from run to run, and ``store`` took up
to 349 seconds in earlier runs.

============ ============================ ========= ============ ============ ========= ====== ========
Proof        Property                     Module    Size         Engine       Depth     Result Time (s)
============ ============================ ========= ============ ============ ========= ====== ========
store        Cell conservation and        csw_store 2 ports,     abc pdr      unbounded PASS   217
             exclusive ownership                    4 cells,
                                                    2 banks
store_cover  Reach of the store harness   csw_store 2 ports,     smtbmc yices 16        PASS   15
                                                    4 cells,
                                                    2 banks
store8       Cell conservation and        csw_store 2 ports,     abc bmc3     14        PASS   121
             exclusive ownership                    8 cells,
                                                    2 banks
store8_cover Reach of the store harness   csw_store 2 ports,     smtbmc yices 14        PASS   21
                                                    8 cells,
                                                    2 banks
============ ============================ ========= ============ ============ ========= ====== ========

The ordering and posted progress proofs are listed in the following table.
A bounded result holds for every input sequence up to the depth given,
counted in clock steps from the first reset cycle.

======================== ========================= ============================== ===================
Proof                    Harness and size          Properties                     Engine and result
======================== ========================= ============================== ===================
``queue_order``          ``csw_queue_formal``,     Every head is listed on its    ``abc bmc3``,
                         ``csw_queue`` with        own list, each list leaves in  bounded, depth 9,
                         ``PORTS=2``, ``CELLS=4``, order, no request or           PASS
                         ``BANKS=2``               completion passes an earlier
                                                   posted TLP of its source,
                                                   posted heads are never held,
                                                   an empty port lists nothing
``posted_progress_up``   ``csw_egress_formal``,    A waiting posted head          ``abc pdr``,
                         ``csw_egress`` port 0     launches in every cycle with   unbounded, PASS
                         (256-bit stream)          launch room unless another
                                                   class does, and other classes
                                                   launch at most three times
                                                   during one wait
``posted_progress_dn``   ``csw_egress`` port 1     As ``posted_progress_up``      ``abc pdr``,
                         (128-bit stream, flush                                   unbounded, PASS
                         logic present)
======================== ========================= ============================== ===================

On a machine shared with other jobs, ``queue_order`` took 5 minutes and each
``posted_progress`` proof a few seconds.

8.1 Store Cell Conservation
---------------------------

The harness ``csw_store_formal`` instantiates ``csw_store`` unchanged with
two ports, four cells and two banks (eight cells in ``store8``). This gives
three writers (ingress 0, ingress 1 and the local writer), two readers and
three discard sources. The harness keeps the chains outside the store as sets of cells: the open chain
of each writer, the cells queued to each egress, each discard request not yet
taken, and the cells taken by the discard engine. In any cycle a writer may
append, rewrite the head of its open chain, or hand the chain over whole. A
hand-over queues the chain to one egress, drops it, or queues the head and
drops the rest, as the ingress does for a UR completion written in place. An
egress reads and frees the cells queued to it in any order.

Yosys proves immediate assertions and clocked assertions of one expression
only. The harness reads the store's RTL with ``SYNTHESIS`` undefined and
``FORMAL`` defined, so the one-expression assertions at the end of each store
module are proved as written, and they are the same assertions that run in
Verilator under ``make test``. A same-cycle implication is written as
``!a || b`` for this reason. Sequences that span cycles (request holds, read
latency) stay in simulation under ``ifndef FORMAL``, and the harness assumes
the holds as input rules. The RAM wrapper is compiled inside the harness as
for synthesis, because its X checks are sequences.

The harness constrains the store's inputs by the rules in the following
table and by nothing else.

================================================== ==========================================
Rule                                               Source
================================================== ==========================================
An append writes ``pre_cell[0]`` while             Design specification, section 2.1
``o_pre_valid`` is high, with the link
``{pre_cell[1], pre_cell[2]}``
A rewrite names the head of its writer's own chain Design specification, section 2.1
A write request is held unchanged until granted    Design specification, section 2.1
A reader names only cells queued to it, and frees  Design specification, section 2.1
each cell once
A head free names a cell queued to its egress and  Design specification, section 2.1
is held until granted
A discard request names the first two cells and    Design specification, section 2.5
the count of a whole dropped chain, and is held
until taken
Reset is asserted in the first cycle, and no       Interface specification, section 5.1
request is made during reset
================================================== ==========================================

The proof covers every one-expression assertion of ``csw_store``,
``csw_store_free``, ``csw_store_bank``, ``csw_store_discard`` and
``csw_store_arb``. The conservation properties among them, and those of the
harness, are listed in the following table. The harness properties relate the
store's owned cells to the chains outside it, so they cannot be written in
the RTL. In simulation the store unit testbench's model and the top-level
scoreboards check the same outcome.

======================= =============== ==================================================
Property                Module          Statement
======================= =============== ==================================================
``a_conserve``          csw_store_free  Every cell is found exactly once: in one place of
                                        a free list, in one writer's preallocation, or
                                        owned
``a_shadow``            csw_store_free  The places agree with the shadow of free and held
                                        cells
``a_push_free``,        csw_store_free  Allocation takes only free cells, a pop only held
``a_pop_held``,                         cells and a free only owned cells
``a_free_owned``
``a_count``,            csw_store_free, The free count equals the number of cells not
``a_conserve_count``    csw_store       owned
``a_pop_unowned``,      csw_store       A pop takes an unowned cell, and a rewrite and a
``a_rewrite_owned``,                    free take an owned cell
``a_free_owned``
``a_shadow_agree``      csw_store       The owned shadows of the store and the allocator
                                        agree, and every owned cell has been written
``a_reuse_after_read``  csw_store       A freed cell is not written while its read data
                                        is on its way out
``f_chain_once``        harness         Every cell is in at most one chain
``f_owned_chained``     harness         The owned cells are exactly the cells of the chains
``f_engine_count``      harness         The cells the discard engine has still to free
                                        equal the cells it has taken
``f_engine_named``      harness         Every cell the discard engine names was taken by
                                        it, and no cell is named twice
``f_engine_frees_gone`` harness         The discard engine frees only cells it has taken
======================= =============== ==================================================

Together they state that every cell is free, held by exactly one writer, or in
exactly one chain (open, queued or being read, or being discarded), so no cell
is lost or duplicated. Two helper invariants (``f_build``, ``f_drop``) tie
each open chain and each discard request to its count and first two cells,
and are proved with the rest. ``abc pdr`` proves all of them without a bound.
The k-induction of ``smtbmc`` did not close within 12 steps without further
helper invariants and is not used.

``store_cover`` runs the same harness in cover mode to show that the rules
leave the interesting cases reachable. Within 16 cycles of reset every cell
is written into a chain, a chain is split, a head free and a read that frees
are granted, the discard engine holds two cells and frees one, and a freed
cell is written again. Two faults put into a scratch copy of the RTL were
found by a bounded run of the harness: a discard engine that forgets the
second cell of a chain (``f_engine_count``, at cycle 9) and a bank that frees
on plain reads (``a_bank_free``, at cycle 7).

At four cells the proof has limits. A store too small to fill every writer
serves only the lowest writer that is short (design specification, section
2.4), so only writer 0 ever holds three cells and appends. A chain then has at
most two cells and at most two cells are owned at once, the list RAM is never
written, and the discard engine never reads a link. ``store8`` therefore
checks the same properties at eight cells, bounded at 14 cycles because
``abc pdr`` did not converge there in 18 minutes. ``store8_cover`` shows what
that depth reaches: ingress 1 appends a chain of two cells by cycle 10, the
discard engine walks a link by cycle 11, every cell is written into a chain
by cycle 12 and a freed cell is written again by cycle 13. So every step of a
cell's life (allocation, append, hand-over, read or walk, free and
reallocation) and the meeting of two writers lie within the bound. A cover
run at eight cells did not reach a write of a bank's list RAM within 16
cycles, so neither proof covers the list RAM. It and the pair members of a
slot, which need three ports, are checked by the store's assertions in
simulation at 64 and 1,024 cells.

The harness hands a chain over only in a cycle without a write request from
its writer, and does not flush chains queued to an egress through the
discard engine, because ``csw_err`` does not use its discard source.

8.2 Ordering
------------

The queue harness follows every TLP by its head cell, which the store gives
to exactly one TLP from allocation to free (design specification, section
2.6). A cell is listed from the cycle after its enqueue is taken until its
head is dequeued. When a TLP is taken, the harness records its list and
source and two sets of cells: the cells listed ahead of it on its own list,
and, for a request or a completion without Relaxed Ordering, the posted
cells listed on its port from its source. A cell leaves both sets when it is
dequeued. A dequeued head must have both sets empty. Sources are compared by
``stamp_src``, as the queue compares them.

The assumptions of the queue harness are listed in the following table.

================================================= ==================================================
Assumption                                        Rule it rests on
================================================= ==================================================
Reset is low in the first cycle                   Interface specification, section 2.1
An enqueue names port 0 or 1, class P, NP or CPL, Checked by ``a_enq_target`` and ``a_enq_not_own``
and a source that is a port or the local writer,  in ``csw_queue``. No TLP goes back out of its
and a posted TLP never targets its own ingress    ingress port (interface specification, section
port                                              7).
An enqueuer holds its request until it is taken   Valid/ready rules, ``a_enq_hold``
A request's head cell is one of the four cells,   Design specification, section 2.6. A cell is
is not listed, and differs from the other         freed only after its TLP has been dequeued, and
requests' head cells                              may be reused while the descriptor RAM still
                                                  reads its entry (design specification, section
                                                  4.3).
Only eligible heads are dequeued                  Design specification, section 6.1,
                                                  ``a_deq_eligible``
Second cell, dwords, data credits and return      The queue carries these fields without reading
fields are zero                                   them. The shadow lists of ``csw_queue`` check
                                                  them in simulation.
================================================= ==================================================

The check is bounded. Nine steps are one reset cycle and eight cycles of
traffic, which is enough for TLPs to be taken into empty lists from every
enqueuer, for TLPs to be written behind them into the descriptor RAM, and for
a next head read back from the RAM to be loaded and dequeued (step 8 at the
earliest, found by a cover run of the same harness). A request or completion
loaded from the RAM is eligible one cycle later and leaves outside the
bound, so ``p_posted_first`` is checked within the bound only on heads
loaded by an enqueue. Posted counts that wrap past 2^11 and cells that turn
over more than once are also outside it. Those cases rest on the concurrent
assertions and the queue unit test (``test_queue_unit``, cases
``stamp_wrap`` and ``starved_list_recycle``).
The unbounded form of the same harness (``abc pdr``) reached frame 8 and did
not converge in 10 minutes, and each further step of ``abc bmc3`` took five
to ten times as long as the one before (about three minutes for the ninth on
a loaded machine), so neither an unbounded nor a deeper check is part of
``make formal``.
A queue in which a request or completion head is eligible at once fails
``p_posted_first`` at step 5.

8.3 Posted Progress
-------------------

A posted head waits while it is valid and eligible, its partner's posted
header and data credits cover it, the link is up, no flush runs and it is
not launched. The egress harness proves that such a head is launched at the
latest in the fourth cycle of its wait that has launch room (the link seen
up, the pending slot free and a TLP slot free): in every cycle with launch
room a launch takes place, and the weighted round robin lets the other two
classes launch at most three times (non-posted once, completions twice)
before the posted turn. Posted heads are never held by ordering (section
8.2), so N is four cycles with launch room.

The assumptions of the egress harness are listed in the following table. The
link entries returned with read data are left free, so the proof holds
whatever chains the store returns.

================================================= ==================================================
Assumption                                        Rule it rests on
================================================= ==================================================
Reset is low in the first cycle                   Interface specification, section 2.1
A read or head free is granted only while it is   Design specification, section 2.2
requested, and read data returns one cycle after
its grant
Port 0 is never flushed                           Design specification, section 6.5
A head holds one to 17 cells and at most 32 data  ``MAX_CELLS`` and Max_Payload_Size of 512 bytes
credits                                           (design specification, section 6.1)
================================================= ==================================================

The number of cycles without launch room is not proved. It is set by the
store's read grants (at most 7 cycles of wait on port 0 and 15 on ports 1 to
4, design specification, section 2.2), the head free grant (47 cycles), the
credit return (11 cycles, section 5) and ``tx_ready``, for which the
interface specification gives no bound. A harness task that bounds the gap
by 127 cycles under those waits, with ``tx_ready`` low for at most 2 cycles
and a store model that returns each chain's last flag, did not converge in
10 minutes of ``abc pdr`` and is not part of ``make formal``. An egress whose
non-posted weight is two fails ``p_turns`` at step 13.

The RTL assertions that repeat the proved properties are listed in the
following table.

=============================== ===================== ==============================================
Property                        Module                Assertion
=============================== ===================== ==============================================
Head listed on its own list     ``csw_queue``         ``a_head_listed``
List order                      ``csw_queue``         ``a_list_order``
No pass of earlier posted TLPs  ``csw_queue``         ``a_posted_first``
Posted heads never held         ``csw_queue``         ``a_posted_free``
Empty port lists nothing        ``csw_queue``         ``a_port_empty_listed``
Launch in every room cycle      ``csw_egress_launch`` ``a_posted_room_launch``
Three other launches at most    ``csw_egress_launch`` ``a_posted_turns``
=============================== ===================== ==============================================

9. Gate-Level Checks
====================

The synthesized netlist of the default build is simulated in Icarus Verilog
13 by two targets that run outside CI. ``make gate-netlist`` runs only the
Yosys step of the OpenROAD flow with ``syn/config.mk`` and writes the netlist
to ``build/gate/flow``, and ``make gate-reset`` and ``make gate-test`` rebuild
it when a source is newer. The standard cells are the platform's own Verilog
models (the RVT files of its ``verilog/stdcell`` folder, with ``empty.v`` for
tap and filler cells), used where the platform installs them. The flop
models of ``dff.v`` are not used, because they repeat those of the SEQ file
without their handling of unknown values. Nothing is initialized, so every
flop and every macro word starts as X.

9.1 Macro models
----------------

The netlist instantiates the fakeram macros ``fakeram7_256x256`` and
``fakeram7_256x32``, which are simulated by the models of
``dv/gate/fakeram7_models.v``. They have the pins of the platform's LEF and
Liberty views and the read timing of the behavioural model in
``csw_ram_sp``. Their behaviour at a clock edge is listed in the following
table.

=============================== ==================== ===================
Inputs at the edge              ``rd_out`` after     Memory
=============================== ==================== ===================
``ce_in`` low                   X                    kept
``ce_in`` high, ``we_in`` low   Word at ``addr_in``  kept
``ce_in`` high, ``we_in`` high  X                    word written
``ce_in``, ``we_in`` or         X                    every word X
``addr_in`` unknown
=============================== ==================== ===================

9.2 Reset check
---------------

``make gate-reset`` drives every input to its idle value from time 0: links
down, no stream offered, no credit report or acknowledge, and each slot
occupied with its latch closed (``presence`` high, the other slot inputs
low). ``i_rst_n`` is held low for 8 clock edges and raised half a cycle after
the eighth, and the core then runs for 2,000 cycles. The control outputs are
all outputs of ``csw_top`` except ``tx_data`` and ``tx_dwen``, which have
meaning only while ``tx_valid`` is high. They include the credit limits,
because the interface specification (section 4.1) defines them while
``link_up`` is low. The list is read from the port list of ``csw_top``, so a
new output is checked too. The check fails, naming each output, when a
control output is unknown in any cycle from the release on, or when
``link_enable``, ``rx_ready``, ``tx_valid``, ``updfc_req`` or ``hot_reset`` is
not low after a reset edge (interface specification, section 5.1). The
number of unknown control outputs after each reset edge is logged.

9.3 Gate-level test
-------------------

``make gate-test`` runs ``test_posted_raw_back_to_back`` of ``test_posted`` on
the netlist with the project's environment, switch model and scoreboards. It
configures the switch with raw configuration requests and then sends 600
random posted writes from every port to every other port, at one beat per
cycle, so every port receives and transmits TLPs. It was chosen because it
does so in about 15,000 cycles, which Icarus runs on the netlist in 10 to 16
minutes. ``SEED`` sets its seed, 1 by default. Because cocotb seeds each test
from its module and name as well, the traffic differs from that of the
Verilator run with the same seed. Two things differ from the Verilator run,
both in ``dv/gate/gate_posted.py``. Every input is driven to its idle value at
time 0, because Icarus leaves an undriven input at Z. The clock is held high
from time 0, because the environment's clock starts high and its first edge
would otherwise be the step from X at time 0, before any flop has seen reset.
A monitor also fails the test when, after reset, a control output other than
``tx_sop``, ``tx_eop`` and ``tx_dwen`` is unknown in any cycle, or when those
three or an enabled dword of ``tx_data`` is unknown while ``tx_valid`` is
high.

9.4 Results
-----------

The netlist of the default build has 118,894 standard cells, of which 16,916
are flops, and 20 macros (four ``fakeram7_256x256`` and sixteen
``fakeram7_256x32``). Icarus builds it in 10 to 30 seconds and runs 16 to 30
cycles per second, depending on the load. The results of the RTL with the
timing changes of flow control and the store are listed in the following
table, with wall times measured on a machine of 8 cores shared with layouts
and simulations.

==================== ========================================== ======= ========== ======
Target               Run                                        Cycles  Wall time  Result
==================== ========================================== ======= ========== ======
``make gate-reset``  76 control outputs, 8 reset edges and      2,008   73 s       pass
                     2,000 cycles
``make gate-test``   ``test_posted_raw_back_to_back``, seed 1,  15,139  590 s      pass
                     649 TLPs checked by the scoreboards
==================== ========================================== ======= ========== ======

Every control output is known from the first reset edge on and obeys the
reset values of the interface specification, section 5.1, and none is
unknown in the 2,000 cycles after the release. The first runs found two
faults, both fixed in the RTL.

* ``tx_eop`` of every port was unknown after the release. The egress reader
  (``csw_egress_reader``) loaded its output end marker in every cycle without
  a beat, from the link RAM's read data, which is unknown after a cycle
  without a read. The marker is now loaded only with a beat.
* ``rx_ready`` of port 0 became unknown after about 5,860 cycles of
  ``make gate-test``. The length check of port 2 read its dword count from
  the port's TLP-in-progress registers, which had no reset and were never
  loaded before the port's first TLP, and the netlist's adder passed the
  unknown bits on although the parse cycle selects zero in the RTL. The
  unknown value then spread through the decode to the shared units. The
  TLP-in-progress registers are control state and are now reset.

10. Planned Tests
=================

No test is planned beyond those of section 3.
