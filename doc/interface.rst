=======================================
Clarkia-PSW Interface Specification
=======================================

.. contents::
   :local:
   :depth: 1

1. Overview
===========

Clarkia-PSW is a five-port PCI Express switch core. Port 0 is the upstream
port (Gen5 x4, 256-bit TLP stream) and ports 1 to 4 are the downstream ports
(Gen4 x4, 128-bit TLP stream). Every TLP is received whole into a shared store
of 1024 cells of 32 bytes, decided, queued per egress port and class, and
transmitted once the link partner has credits for it. Internally the switch is
five PCI-to-PCI bridges: the upstream bridge, whose secondary bus is the
internal bus, and four downstream bridges on that bus (port n is device n-1).

The core runs on one clock (``i_clk``, 600 MHz) with one synchronous
active-low reset (``i_rst_n``). The data link layers, their replay buffers and
their clock crossings lie outside the core.

The build parameters are listed in the following table.

============== ======= ==========================================================
Parameter      Default Meaning
============== ======= ==========================================================
``HOTPLUG_EN`` 1       Hot-plug slot registers and events on ports 1 to 4
``INTX_EN``    1       INTx virtual-wire aggregation with swizzle
============== ======= ==========================================================

The minimum build is ``HOTPLUG_EN=0 INTX_EN=0``.

2. Ports
========

2.1 Clock and reset
-------------------

The following table lists the global signals.

=========== === ===== =========================================================
Signal      Dir Width Description
=========== === ===== =========================================================
``i_clk``   in  1     Core clock, rising edge
``i_rst_n`` in  1     Synchronous reset, active low, at least 4 cycles
=========== === ===== =========================================================

2.2 Per-port signals
--------------------

Every port n (0 to 4) carries the signals below, named with the prefix
``i_pN_`` or ``o_pN_``. W is 256 for port 0 and 128 for ports 1 to 4, and DW
is W/32.

The receive stream (link layer to core) is listed in the following table.

=============== === ===== ======================================================
Signal          Dir Width Description
=============== === ===== ======================================================
``rx_valid``    in  1     Beat valid
``rx_ready``    out 1     Core accepts the beat
``rx_data``     in  W     Beat data, byte k of the beat at bits 8k+7:8k
``rx_dwen``     in  DW    Dword enables, contiguous from dword 0
``rx_sop``      in  1     First beat of a TLP
``rx_eop``      in  1     Last beat of a TLP
=============== === ===== ======================================================

The transmit stream (core to link layer) mirrors it, as the following table
shows.

=============== === ===== ======================================================
Signal          Dir Width Description
=============== === ===== ======================================================
``tx_valid``    out 1     Beat valid
``tx_ready``    in  1     Link layer accepts the beat
``tx_data``     out W     Beat data
``tx_dwen``     out DW    Dword enables
``tx_sop``      out 1     First beat of a TLP
``tx_eop``      out 1     Last beat of a TLP
=============== === ===== ======================================================

Flow control signals are listed in the following table.

==================== === ===== ================================================
Signal               Dir Width Description
==================== === ===== ================================================
``cl_ph``            out 8     Posted header credit limit advertised
``cl_pd``            out 12    Posted data credit limit advertised
``cl_nph``           out 8     Non-posted header credit limit advertised
``cl_npd``           out 12    Non-posted data credit limit advertised
``cl_cplh``          out 8     Completion header credit limit advertised
``cl_cpld``          out 12    Completion data credit limit advertised
``updfc_req``        out 3     UpdateFC wanted, bit 0 posted, 1 non-posted,
                               2 completion
``updfc_ack``        in  3     UpdateFC for that class sent, one-cycle pulse
``pfc_valid``        in  1     Partner InitFC or UpdateFC received
``pfc_init``         in  1     The received DLLP is an InitFC
``pfc_cls``          in  2     Class: 0 posted, 1 non-posted, 2 completion
``pfc_hdr``          in  8     Header credit field of the DLLP
``pfc_data``         in  12    Data credit field of the DLLP
==================== === ===== ================================================

Link control signals are listed in the following table.

==================== === ===== ================================================
Signal               Dir Width Description
==================== === ===== ================================================
``link_up``          in  1     Data link layer reports DL_Up
``link_enable``      out 1     Link layer may leave DL_Inactive
``hot_reset``        out 1     Ports 1 to 4 only: request a hot reset of the
                               link (Secondary Bus Reset)
==================== === ===== ================================================

Ports 1 to 4 also carry the slot signals of section 11.1.

3. TLP Streams
==============

3.1 Transfers
-------------

A beat is transferred in a cycle where valid and ready are both high. The
sender holds data, enables, markers and valid stable while valid is high and
ready is low, and never withdraws a beat. Ready may depend on valid. Either
side may leave idle cycles between the beats of one TLP.

A TLP starts in dword 0 of a beat with ``sop`` set and ends in the beat with
``eop`` set. A beat carries at most one TLP. Dword enables are contiguous from
dword 0, every beat but the last is full, and the last beat has at least one
enable set. ``sop`` and ``eop`` are both set on a one-beat TLP.

3.2 Byte order
--------------

The stream carries the TLP's bytes in the order they appear on the link: byte
k of the TLP (counting from the first header byte) is at bits 8(k mod 4B)+7 to
8(k mod 4B) of beat floor(k / 4B), where B is the dwords per beat. The first
header byte, holding Fmt and Type, is therefore at bits 7:0 of the first beat.
A header dword as the base specification draws it (byte 0 in bits 31:24) is
byte-reversed on the stream. Payload dwords appear as little-endian values:
a configuration register value v travels as the 32-bit stream dword v.

3.3 Encodings
-------------

TLP formats, message codes and completion fields follow the PCI Express base
specification as cocotbext-pcie implements it. TLP prefixes, ACS, AER,
multicast and the forwarding of locked transactions are not supported. MRdLk
is answered as an unsupported request (section 6.2), and CplLk and CplDLk are
routed as completions. The digest (ECRC) is forwarded unchanged and never
checked or generated.

3.4 Acceptance rules
--------------------

``rx_ready`` and ``tx_valid`` are low while ``i_rst_n`` is low, while
``link_up`` or ``link_enable`` is low, and while the link is stale (section
5.1). Beats offered then are not transferred. A TLP in mid-reception when
``link_up`` or ``link_enable`` falls is abandoned. A beat offered on
``tx_valid`` is withdrawn in the cycle ``link_enable`` falls (Link Disable),
because the link layer then discards its transmit state, and the TLP is
flushed as at a link-down.

The core never withholds ``rx_ready`` for more than a bounded time while
credits are respected: the receive path accepts one beat per cycle, including
TLPs back to back, whenever the store has cells for the advertised credits.
Ports 1 and 2 share one header decoder and one store write slot, and so do
ports 3 and 4, so the two ports of a pair take at most one TLP per cycle
together. When both present a header in the same cycle, ``rx_ready`` of one
of them is low for one cycle. Every beat of a TLP that starts with a TLP
prefix counts as a header for this rule.

The longer stalls of ``rx_ready`` are listed in the following table with the
longest time it stays low for each cause. ``rx_ready`` can be high for a
single cycle between two stalls.

===================== ====== ========== ==============================================
Cause                 Ports  Longest    Made of
                             stall
===================== ====== ========== ==============================================
Cell write            0      80 cycles  The refill of the port's preallocated cells
                                        (up to 64 cycles), then a head rewrite of a
                                        UR completion and the cell's own write, each
                                        after up to 7 cycles of bank wait
Cell write            1 to 4 96 cycles  As above, with up to 15 cycles of bank wait
                                        each
Chain discard         0 to 4 103 cycles A dropped TLP, or the payload of a request
                             plus bank  answered with UR, waits 13 cycles plus c + 1
                             waits      cycles for each chain of c cells that the
                                        discard engine takes before it. The engine
                                        takes one chain at a time, and the port's own
                                        previous chain and one chain of each other
                                        port can be ahead. Each cell of those chains
                                        can add up to 47 cycles of bank wait
===================== ====== ========== ==============================================

A header on port 0 also waits behind a configuration request until the
configuration space has taken that request, which it does once the local
writer has enqueued the completion of the configuration request before it,
and behind a broadcast for as long as section 11.6 gives.

4. Flow Control
===============

4.1 Advertised credits
----------------------

The core presents, per port and class, cumulative credit limits in the base
specification's field widths (8-bit header, 12-bit data, no scaling). From
the rise of ``link_enable`` until ``link_up`` rises the presented values are
the initial advertisement, which the link layer sends in InitFC. After link-up
a limit only grows, modulo the field width. Whenever a limit differs from the
value last acknowledged, ``updfc_req`` for that class rises at least 16 cycles
(4 for the posted class of port 0) after that class's previous acknowledge,
and no later than the cycle after the later of the first cycle that presents
the changed limit and the 16th (4th) cycle after that acknowledge. It stays
high until the link layer answers with ``updfc_ack``. The UpdateFC DLLP
carries the limits presented in the cycle of the acknowledge. The link layer
may acknowledge at any time after the request, including the same cycle.

The initial advertisement is listed in the following table.

========= ================ ================ ================
Port      Posted (H / D)   Non-posted       Completion
========= ================ ================ ================
0         29 / 464         4 / 2            17 / 544
1 to 4    1 / 32           4 / 2            1 / 32
========= ================ ================ ================

Limits grow by two mechanisms. Credits of every TLP received on port n are
returned to port n when the TLP leaves the store: when it has been transmitted,
dropped, or answered by the switch. The posted and completion classes of ports
1 to 4 also grow from a shared pool of 12 steps, each of one header and 32
data credits, up to a cap of 9 headers and 288 data credits per class. A class
grows when its partner reaches the limit it was sent within 280 cycles of the
acknowledged UpdateFC (224 cycles once a later UpdateFC has raised the
limit), or holds no credit at all. A partner that reaches the limit 281 to
288 cycles after the acknowledge (225 to 232 after a raise) may or may not
cause growth. The pool is shared evenly among the
classes stalled lately, and while the pool is empty a class above its share
gives back one step for each of its departing TLPs of 32 data credits, whose
return is then withheld from its limit (design specification, section 5.2).
Credits granted are never withdrawn. Port 0 and the non-posted classes never
grow.

An UpdateFC is requested at least every 18,000 cycles (30 us) for every class,
also when nothing changed and whatever the spacing after the last acknowledge.

The core checks every received TLP against its own advertisement. A TLP that
needs more header or data credits than are available is a receiver overflow:
it is discarded whole, consumes no credits and is counted.

4.2 Partner credits
-------------------

The link layer reports each InitFC and UpdateFC received on ``pfc_*`` as a
one-cycle pulse. An InitFC sets the class's header and data limits. A value of
zero in an InitFC means infinite credits for that counter, which then ignores
later UpdateFCs. An UpdateFC sets the limit of a finite counter. InitFC is
exchanged while the link trains, so it is reported while the raw ``link_up``
is still low, and the core keeps it unless the link is stale (section 5.1).
Partner limits are cleared when ``link_up``
falls.

The core transmits a TLP only when, with the base specification's modular test,
the partner's header limit minus the headers consumed is at least one and its
data limit minus the data consumed covers the TLP's data credits. One data
credit is 16 bytes, and a TLP's data credits are ceil(Length / 4) for TLPs with
data and zero otherwise. No credit is ever overdrawn.

5. Link Enable, Reset and Link-Down
===================================

5.1 Resets
----------

While ``i_rst_n`` is low every port drives ``link_enable``, ``rx_ready`` and
``tx_valid`` low, and from the first clock edge at which ``i_rst_n`` is
sampled low also ``updfc_req`` and ``hot_reset``. The core discards all queued
TLPs and all credit state. Every register returns to its reset value,
the sticky ones included. ``link_enable`` rises at the first clock edge at
which ``i_rst_n`` is sampled high, so the link layer restarts from InitFC. A
reset of the core with the links up therefore takes every link down through
``link_enable``, and the link layer must drop the raw ``link_up``, at a time
of its own choosing.

A link whose ``link_up`` is high in the last cycle of a reset of the core
(``i_rst_n`` low or the port 0 link-down below) belongs to the old link and is
stale until ``link_up`` is sampled low. The core ignores a stale link:
``rx_ready``, ``tx_valid`` and ``updfc_req`` stay low, ``pfc_valid`` and
``updfc_ack`` are ignored, and the port's bridge reports the link as down. The
late fall of a stale ``link_up`` flushes nothing, and on port 0 it does not
reset the core again. The link is used once ``link_up`` rises after that
fall. A link whose ``link_up`` is low in the last cycle of the reset is not
stale.

Outside this paragraph and the one above, a port's ``link_up`` in this
specification stands for its usable link: the ``link_up`` input and
``link_enable`` high and the link not stale. Its rise and fall are the rise
and fall of that condition. Where the input itself is meant, it is called the
raw ``link_up``.

When ``link_up`` of port 0 falls, the core is reset for 8 cycles, starting in
the cycle after the fall, while the sticky registers keep their values. The
sticky registers are Target Link Speed, Enter Compliance and Hardware
Autonomous Speed Disable in Link Control 2, and the four error counters of
every bridge. In those 8 cycles ``hot_reset`` of ports 1 to 4 is high, every
``link_enable`` is low, every ``rx_ready`` and ``tx_valid`` is low, and every
queued TLP is discarded without a UR completion or a count. Afterwards every
port behaves as after a block reset. The effects are listed in the following
table.

========================= ======================= ===========================
Item                      ``i_rst_n`` low         Port 0 link-down
========================= ======================= ===========================
Core reset                while low               8 cycles from the next cycle
Sticky registers          reset                   kept
Other registers, credits  reset                   reset
``hot_reset`` ports 1-4   low                     high for the 8 cycles
``link_enable``           low                     low for the 8 cycles
``rx_ready``              low                     low for the 8 cycles
========================= ======================= ===========================

A beat offered in the first cycle after ``link_up`` rises is accepted in that
cycle or the next.
``hot_reset`` of port k is also high while the Secondary Bus Reset bit of
downstream bridge k or of the upstream bridge is set.

5.2 Link-Down of Ports 1 to 4
-----------------------------

While ``link_enable`` is low the link layer stays in DL_Inactive and discards
its transmit and receive state. The raw ``link_up`` may rise only while
``link_enable`` is high. When ``link_up`` of port n falls, the core abandons
any partial TLP on that port's receive stream, clears its partner credits,
and flushes the port. ``link_enable`` of port n is low from the cycle after
the fall until the flush has ended.

During the flush every TLP queued for port n, and every TLP enqueued for it
until the flush ends, leaves its list in order, subject to the ordering rules
between lists, and nothing is transmitted. Every TLP launched on port n and
not transferred whole when the link fell, including the one in
mid-transmission, is handled the same way. A TLP whose last beat was
transferred before the fall has been delivered. The outcomes are listed in the
following table.

============ ============================================ ==================
Class        Outcome                                      Counted in
============ ============================================ ==================
Posted       dropped, credits returned to its source      flush_drop of n
Completion   dropped, credits returned to its source      flush_drop of n
Non-posted   answered with one UR completion              flush_ur of n
============ ============================================ ==================

The UR completion of a request flushed from port n is sent to the port the
request came from. Its Completer ID is bridge n's ID, its status UR, its byte
count and lower address 0, it carries no data, its Requester ID, Tag and TC
are those of the request, and its attribute bits are copied from the request.
It is ordered as a completion from port n without Relaxed Ordering: it does
not pass a posted TLP that port n's ingress enqueued for the same port before
it. No UR completion of the flush is made before port n's ingress has decided
every TLP received before
the link fell. When the completion leaves, the request's non-posted credits
are returned to its source.

The flush ends in the first cycle in which all of these hold: the raw
``link_up`` input of port n is low, no TLP whose routing saw port n up is still in any ingress,
port n's lists are empty and its egress idle, every UR completion of the flush
is enqueued, and every TLP received from port n has left the core (its
credits have been returned, section 4.1). In the next cycle the port's receive
credit counters and window growth are cleared and its initial limits loaded,
and ``link_enable`` rises one cycle after
that. No credit of the old link therefore reaches the new one, and a TLP
queued before the link fell is never sent to the new link partner.

Apart from the broadcast wait of section 11.6, a flush lasts until the later of
two times. The TLPs received from port n leave the core as the partners of
the ports they were routed to take them, which has no bound in the core. The
lists of port n drain, while nothing else uses the store's bank slots or the local
writer, within 5 cycles plus max(b, 5) cycles for each queued TLP of b beats
on port n and 3 more cycles for each non-posted request among them. The flush
ends at most 5 cycles after the later of the two times and of the fall of the
raw ``link_up``, which the link layer chooses.

Link Disable (Link Control bit 4 of downstream bridge n) holds ``link_enable``
of port n low while it is set. Setting it while ``link_up`` is high flushes
the port as a link-down does, and the flush ends only once the raw
``link_up`` has fallen. Setting it while the link is down does not flush. ``link_enable``
rises again in the cycle after Link Disable is cleared, if no flush is
running.

6. Routing
==========

6.1 Decode
----------

Routing uses one configuration snapshot per TLP, taken when its header is
decoded. That is the cycle after its header beat is transferred, or later
while the header waits for a slot of the decode pipeline (on port 0 also for
the configuration barrier or the replication reserve). On ports 1 to 4 it is
at most one cycle later when the other port of the pair presents a header in
the same cycle. The link states of the other ports in the snapshot are
sampled in the cycle the header beat is transferred. A configuration request received on port 0, read or write, is a
barrier on that port: no TLP received on port 0 after it is routed until the
request has been accepted by the configuration space (a write has then taken
effect), and TLPs received before it keep the route they were given. TLPs received on
ports 1 to 4 are not ordered against a configuration write on port 0. They see
the write once it has taken effect, which is before its completion is sent. A TLP is never sent back
out of the port it arrived on.

Memory requests are routed by address as the following table shows.
AtomicOp requests (FetchAdd, Swap and CAS) are routed as memory requests,
although Device Capabilities 2 reports no AtomicOp routing support. A
bridge's window is its memory window (32-bit) or its prefetchable window
(64-bit), a window being open when its base is not above its limit. Requests
arriving at port 0 need the upstream bridge's Memory Space Enable, and the
claiming downstream bridge's Memory Space Enable. Requests arriving at port k
(1 to 4) need bridge k's Bus Master Enable, and leave the switch upstream only
with the upstream bridge's Bus Master Enable. A request routed peer to peer
also needs the claiming bridge's Memory Space Enable (I/O Space Enable for
I/O).

========= ============================================= =======================
Ingress   Condition                                     Egress
========= ============================================= =======================
0         In the window of downstream bridge k          k
0         Otherwise                                     Unsupported
k         In the window of downstream bridge j, j!=k    j (peer to peer)
k         In bridge k's own window, inside the upstream Unsupported
          bridge's windows
k         Outside every downstream window and outside   0
          the upstream bridge's windows
k         Otherwise                                     Unsupported
========= ============================================= =======================

Port k does not compare bridge k's own windows. A request in bridge k's own
window is unsupported because software places that window inside the upstream
bridge's windows. A window programmed outside them is not claimed at port k, so
a request to it leaves upstream.

I/O requests are routed the same way against the I/O windows and the I/O
Space Enable bits. The I/O window decodes 32-bit I/O addresses.

Completions are routed by the bus number of their Requester ID. A bus within
downstream bridge k's secondary to subordinate range goes to port k, a bus
outside the upstream bridge's secondary to subordinate range goes to port 0,
and any other bus, including the internal bus, is unsupported. Messages routed
by ID use the same table on the destination ID. A bridge whose Secondary Bus
Number is 0 claims no bus, neither here nor for configuration requests,
because bus 0 is never below a bridge and software numbers the bridges one at
a time during enumeration.

Configuration requests are accepted only at port 0, as the following table
shows.

============================================= ================================
Request at port 0                             Outcome
============================================= ================================
Type 0, function 0                            Upstream bridge
Type 0, function 1 to 7                       UR from the upstream bridge
Type 1, bus = internal bus, device 0 to 3,    Downstream bridge device+1
function 0
Type 1, bus = internal bus, other device or   UR
function
Type 1, bus = secondary bus of bridge k,      Converted to Type 0, forwarded
device 0                                      to port k
Type 1, bus = secondary bus of bridge k,      UR
device 1 to 31
Type 1, bus above secondary and within        Forwarded unchanged to port k
bridge k's subordinate range
Type 1, any other bus (above the subordinate  UR
bus, below the internal bus)
============================================= ================================

A configuration request received on ports 1 to 4 gets UR.

Messages with implicit routing are handled as follows. Messages routed to the
root complex go from ports 1 to 4 to port 0, apart from the error messages
below. Messages routed by address follow the memory table without the enable
bits, and the D3hot rule below still applies to them. Vendor-defined Type 1
messages terminated locally are discarded, and a vendor-defined Type 0 message
terminated locally is an unsupported posted request. Broadcast messages from
port 0, INTx messages, power management messages and Set_Slot_Power_Limit
are handled by the port services (section 11). A message routed to the root complex
that arrives at port 0 is unsupported.

ERR_COR, ERR_NONFATAL and ERR_FATAL (Msg without data, routed to the root
complex, codes 30h, 31h and 33h) received on port k (1 to 4) are forwarded to
port 0 unchanged only while the SERR# Enable bits of the snapshot listed in the
following table are set.

================================ ==============================================
Message received on port k       Forwarded when
================================ ==============================================
ERR_COR                          Bridge Control SERR# Enable of bridge k and of
                                 the upstream bridge
ERR_NONFATAL, ERR_FATAL          As ERR_COR, and Command SERR# Enable of bridge
                                 k and of the upstream bridge
================================ ==============================================

Otherwise the message is discarded with its credits returned, and it is
neither counted nor reported. It is discarded the same way while port 0's link
is down. ERR_NONFATAL and ERR_FATAL received on port k set bridge k's
Received System Error whether they are forwarded or not (section 10.1). A
message with data that carries one of these codes is routed as any other
message to the root complex.

A bridge in D3hot (PowerState 11b, section 9) forwards no request routed by
address and no Type 1 configuration request. Such a request is unsupported
when any bridge on its route is in D3hot. The bridges on each route are listed
in the following table.

=========================================== ==================================
Request                                     Bridges on the route
=========================================== ==================================
Memory, I/O or message routed by address,   Upstream bridge, bridge k
port 0 to port k
Memory, I/O or message routed by address,   Bridge k, upstream bridge
port k to port 0
Memory, I/O or message routed by address,   Bridge j, bridge k
port j to port k (peer to peer)
Type 1 configuration request forwarded to   Bridge k
port k, converted or unchanged
Configuration request to a bridge itself,   None, passed as in D0
completion, message routed by ID or to the
root complex
=========================================== ==================================

The power state is part of the routing snapshot, so a TLP decoded before a
PowerState write keeps its route.

6.2 Unsupported requests
------------------------

An unsupported non-posted request is answered by a UR completion sent back to
the ingress port: Cpl (no data), status UR, Requester ID, Tag, TC and
attributes copied from the request, Completer ID of the ingress bridge
(upstream bridge: its captured bus, device 0; downstream bridge k: internal
bus, device k-1), Byte Count 0 and Lower Address 0, as cocotbext-pcie encodes
it. An unsupported posted request is discarded and counted, and so is a
completion that cannot be routed. The credits of every TLP the switch
answers or discards are returned.

A request routed to a port whose ``link_up`` is low, port 0 included, is
unsupported, and a completion routed to it is discarded. A request whose route
passes through a bridge in D3hot (section 6.1) is unsupported in the same way.
Every
unsupported request and every discarded completion is counted and reported by
the bridge of the ingress port (section 10).

6.3 Malformed TLPs
------------------

The following TLPs are malformed, discarded whole with their credits returned,
and counted:

* the dwords received differ from the header size, the Length field (for TLPs
  with data) and the digest,
* the payload exceeds the ingress bridge's Max_Payload_Size (section 9.4),
* a memory request whose address range crosses a 4 KB boundary,
* a reserved Fmt or Type encoding, or a TLP prefix,
* a configuration or I/O request with Length other than 1, a Last DW BE other
  than 0 or a TC other than 0,
* a memory read or write (not an AtomicOp) with Length 1 and a non-zero Last
  DW BE, or with Length above 1 and a zero First DW BE or Last DW BE.

A TLP that starts with TLP prefixes carries the credits of the header behind
them, which is the first dword whose Fmt is not 100b, in whichever beat it
lies. The Fmt and Type of that dword give the class and its Length gives the
data credits. These credits are consumed and returned as for any other
malformed TLP, or the TLP is a receiver overflow when they exceed the
advertisement (section 4.1). A TLP that ends before that header, and a TLP
(prefixed or not) whose header has a reserved Fmt or Type encoding, has no
class, so it consumes and returns no credits.

Poisoned TLPs are forwarded unchanged and recorded in the status registers of
the ingress port's bridge (section 10.1).

7. Ordering
===========

Each egress port keeps a posted, a non-posted and a completion list, each first
in, first out, so a request or completion that waits behind an earlier posted
TLP of its own ingress holds every later entry of its list, from any ingress
port, until that posted TLP leaves. The outcomes where TLPs meet are listed in
the following table, for a TLP A received before a TLP B on the same ingress
port and leaving on
the same egress port.

============== ============== ================================================
A              B              Outcome
============== ============== ================================================
Posted         Posted         A leaves first
Posted         Non-posted     A leaves first
Posted         Completion     A leaves first, unless B has Relaxed Ordering set
Non-posted     Posted         B may pass A (it does when A is blocked)
Non-posted     Non-posted     A leaves first
Non-posted     Completion     B may pass A
Completion     Posted         B may pass A
Completion     Non-posted     Free
Completion     Completion     A leaves first if both are forwarded
============== ============== ================================================

TLPs from different ingress ports to one egress port are not ordered against
each other. A completion generated by the switch (configuration and UR
completions) leaves on the port its request arrived on, after every posted
TLP that arrived there before the request and was sent back out of it (there
are none, because no TLP goes back out of its ingress port). Its order against
other completions is free, which the base specification allows for
completions of different requests. A configuration completion without Relaxed
Ordering does not pass a message that the switch queued on port 0 before it.
The completions of one request are always
forwarded, so they stay in order. ID-based ordering is not exploited, which
the ordering rules permit. The egress chooses among
eligible heads by weighted round robin over the three classes.

8. Performance
==============

The targets are listed in the following table with the make target that
measures each.

================================================================ =============
Target                                                           Measured by
================================================================ =============
256-byte posted writes at the upstream's full rate, spread over  make test
four downstream ports, never stall the upstream for credits in
50,000 cycles
Completions for 512-byte reads issued by all four endpoints       make test
fill at least 95% of the upstream receive rate
An idle path takes at most 10 cycles from the last ingress beat  make test
to the first egress beat
================================================================ =============

Latency is counted from the cycle in which a TLP's last beat is transferred
(cycle 0) to the first cycle in which ``tx_valid`` is high with that TLP's
first beat, on an otherwise idle switch with partner credits available.

9. Configuration Registers
==========================

9.1 Bridges and access
----------------------

Each of the five bridges has a 4 KB configuration space: the Type 1 header at
00h to 3Fh, the PCI Power Management capability at 40h, the PCI Express
capability at 50h and a Vendor-Specific Extended Capability at 100h. The
bridges are addressed as the following table shows (section 6.1 gives the
routing of configuration requests).

====== ==== ================= ====== ========
Bridge Port Bus               Device Function
====== ==== ================= ====== ========
0      0    Captured bus      0      0
1      1    Internal bus      0      0
2      2    Internal bus      1      0
3      3    Internal bus      2      0
4      4    Internal bus      3      0
====== ==== ================= ====== ========

The internal bus is the secondary bus of bridge 0. The upstream bridge takes
the Bus Number field of every Type 0 configuration write to function 0 as its
captured bus, which it uses in its Completer ID and Requester ID. A write
changes only the
bytes whose First DW byte enable is set and takes effect before its completion
is sent. A read returns the whole dword. The completion of a read has Byte
Count 4 and that of a write Byte Count 0, both with Lower Address 0.

The attributes used in the tables are listed in the following table.

====== =========================================================================
Attr   Behaviour
====== =========================================================================
RO     Read only. Writes are ignored.
RW     Read and write.
RW1C   Set by the hardware event named. A write of 1 clears the bit and a write
       of 0 has no effect. An event in the same cycle as the clearing write
       leaves the bit set.
RWS    Read and write, sticky: reset by ``i_rst_n`` only (section 9.7).
====== =========================================================================

Every bit of a listed register that no table row names is RO and reads 0.
Every dword from 00h to FFFh that is not listed reads 0 and ignores writes. In
the tables "up" is bridge 0, "down" is bridges 1 to 4, and k is the bridge's
port index (0 to 4). Reset values are those after ``i_rst_n``.

9.2 Type 1 header
-----------------

The Type 1 header is listed in the following table.

====== ======= ============================= ===== =========== ===================================
Offset Bits    Field                         Attr  Reset       Meaning
====== ======= ============================= ===== =========== ===================================
00h    15:0    Vendor ID                     RO    0000h       ``VENDOR_ID`` parameter
00h    31:16   Device ID                     RO    0001h up,   ``UP_DEVICE_ID``, ``DN_DEVICE_ID``
                                                   0002h down  parameters
04h    0       I/O Space Enable              RW    0           I/O requests claimed (section 6.1)
04h    1       Memory Space Enable           RW    0           Memory requests claimed
04h    2       Bus Master Enable             RW    0           Requests from the secondary side
04h    6       Parity Error Response         RW    0           Enables Status bit 24
04h    8       SERR# Enable                  RW    0           Enables ERR_NONFATAL and ERR_FATAL
04h    10      Interrupt Disable             RW    0           Bridge's own INTx (section 11.3),
                                                               else RO 0
04h    19      Interrupt Status              RO    0           Own interrupt pending (section
                                                               11.3), else 0
04h    20      Capabilities List             RO    1
04h    24      Master Data Parity Error      RW1C  0           Poisoned completion received on port
                                                               0 with Parity Error Response set
                                                               (bridge 0 only)
04h    30      Signaled System Error         RW1C  0           ERR_NONFATAL or ERR_FATAL sent
                                                               because SERR# Enable is set
04h    31      Detected Parity Error         RW1C  0           Poisoned TLP received on port 0
                                                               (bridge 0 only)
08h    7:0     Revision ID                   RO    00h
08h    31:8    Class Code                    RO    060400h     PCI-to-PCI bridge
0Ch    7:0     Cache Line Size               RW    00h         No effect
0Ch    23:16   Header Type                   RO    01h         Type 1, single function
18h    7:0     Primary Bus Number            RW    00h
18h    15:8    Secondary Bus Number          RW    00h
18h    23:16   Subordinate Bus Number        RW    00h
1Ch    3:0     I/O Base Addressing           RO    1h          32-bit I/O decode
1Ch    7:4     I/O Base                      RW    0h          Address bits 15:12
1Ch    11:8    I/O Limit Addressing          RO    1h          32-bit I/O decode
1Ch    15:12   I/O Limit                     RW    0h          Address bits 15:12
1Ch    24      Master Data Parity Error      RW1C  0           Poisoned completion received on port
                                                               k with Bridge Control bit 16 set
                                                               (down only)
1Ch    30      Received System Error         RW1C  0           ERR_NONFATAL or ERR_FATAL received
                                                               on port k (down only)
1Ch    31      Detected Parity Error         RW1C  0           Poisoned TLP received on port k
                                                               (down only)
20h    15:4    Memory Base                   RW    000h        Address bits 31:20
20h    31:20   Memory Limit                  RW    000h        Address bits 31:20
24h    3:0     Prefetchable Base Addressing  RO    1h          64-bit decode
24h    15:4    Prefetchable Base             RW    000h        Address bits 31:20
24h    19:16   Prefetchable Limit Addressing RO    1h          64-bit decode
24h    31:20   Prefetchable Limit            RW    000h        Address bits 31:20
28h    31:0    Prefetchable Base Upper       RW    00000000h   Address bits 63:32
2Ch    31:0    Prefetchable Limit Upper      RW    00000000h   Address bits 63:32
30h    15:0    I/O Base Upper                RW    0000h       Address bits 31:16
30h    31:16   I/O Limit Upper               RW    0000h       Address bits 31:16
34h    7:0     Capabilities Pointer          RO    40h
3Ch    7:0     Interrupt Line                RW    00h         No effect. RO 0 where Interrupt Pin
                                                               is 00h
3Ch    15:8    Interrupt Pin                 RO    see meaning 01h on downstream bridges with
                                                               ``HOTPLUG_EN=1`` and ``INTX_EN=1``,
                                                               else 00h (section 11.3)
3Ch    16      Parity Error Response Enable  RW    0           Enables Secondary Status bit 24
3Ch    17      SERR# Enable                  RW    0           Forwarding of error messages
                                                               received on port k
3Ch    22      Secondary Bus Reset           RW    0           Hot reset of port k (down), of
                                                               ports 1 to 4 (up)
====== ======= ============================= ===== =========== ===================================

Status bits 24, 30 and 31 and Secondary Status bits 24, 30 and 31 are set by
errors that the switch detects, as specified with error reporting. The base address registers
(10h, 14h) and the Expansion ROM base (38h) are not implemented and read 0.

9.3 Power Management capability
-------------------------------

The PCI Power Management capability is listed in the following table.

====== ======= ============================= ===== =========== ===================================
Offset Bits    Field                         Attr  Reset       Meaning
====== ======= ============================= ===== =========== ===================================
40h    7:0     Capability ID                 RO    01h         Power Management
40h    15:8    Next Capability Pointer       RO    50h
40h    31:16   Power Management Capabilities RO    0003h       Version 3, no PME, D1, D2 or
                                                               auxiliary current
44h    1:0     PowerState                    RW    00b         00b D0, 11b D3hot
44h    3       No_Soft_Reset                 RO    1           Registers kept from D3hot to D0
====== ======= ============================= ===== =========== ===================================

A write of 01b or 10b to PowerState leaves it unchanged. PME_En, Data_Select,
Data_Scale, PME_Status, the bridge extensions and Data read 0. The transition
from D3hot to D0 resets nothing.

A bridge in D3hot stops forwarding. A memory or I/O request, or a message
routed by address, whose route passes through a bridge in D3hot is
unsupported: a non-posted request is answered with UR and a posted one is
discarded and counted. The bridges on a route are the ingress bridge, the
egress bridge, and the upstream bridge for every route that enters or leaves
by port 0. A Type 1 configuration request forwarded through a downstream bridge
in D3hot, converted or unchanged, is unsupported too. Configuration requests to
the bridges themselves, completions, and messages not routed by address pass
as in D0. The decision is part of the routing snapshot (section 6.1), so a TLP
decoded before the PowerState write is routed as before it.

9.4 PCI Express capability
--------------------------

The PCI Express capability (version 2) is listed in the following table. S is
the maximum link speed, 0101b (32 GT/s) for the upstream bridge and 0100b
(16 GT/s) for the downstream bridges.

====== ======= ============================= ===== =========== ===================================
Offset Bits    Field                         Attr  Reset       Meaning
====== ======= ============================= ===== =========== ===================================
50h    7:0     Capability ID                 RO    10h         PCI Express
50h    15:8    Next Capability Pointer       RO    00h         Last in the list
50h    19:16   Capability Version            RO    2h
50h    23:20   Device/Port Type              RO    5h up,      Upstream or downstream switch port
                                                   6h down
50h    24      Slot Implemented              RO    0 up,       Down: 1 when ``HOTPLUG_EN=1``
                                                   see meaning
54h    2:0     Max_Payload_Size Supported    RO    010b        512 bytes
54h    5       Extended Tag Field Supported  RO    1
54h    15      Role-Based Error Reporting    RO    1
54h    25:18   Captured Slot Power Limit     RO    00h         Up only, from Set_Slot_Power_Limit
                Value                                          (section 11.5)
54h    27:26   Captured Slot Power Limit     RO    00b         Up only
                Scale
58h    0       Correctable Error Reporting   RW    0           Enables ERR_COR
                Enable
58h    1       Non-Fatal Error Reporting     RW    0           Enables ERR_NONFATAL
                Enable
58h    2       Fatal Error Reporting Enable  RW    0           Enables ERR_FATAL
58h    3       Unsupported Request Reporting RW    0           Enables messages for UR
                Enable
58h    4       Enable Relaxed Ordering       RW    1           No effect
58h    7:5     Max_Payload_Size              RW    000b        Ingress check of port k, see below
58h    8       Extended Tag Field Enable     RW    0           No effect
58h    11      Enable No Snoop               RW    1           No effect
58h    14:12   Max_Read_Request_Size         RW    010b        No effect
58h    16      Correctable Error Detected    RW1C  0           Set by the error events
58h    17      Non-Fatal Error Detected      RW1C  0           Set by the error events
58h    18      Fatal Error Detected          RW1C  0           Set by the error events
58h    19      Unsupported Request Detected  RW1C  0           Set by the error events
5Ch    3:0     Max Link Speed                RO    S
5Ch    9:4     Maximum Link Width            RO    04h         x4
5Ch    20      Data Link Layer Link Active   RO    0 up,
                Reporting Capable                  1 down
5Ch    31:24   Port Number                   RO    k
60h    4       Link Disable                  RW    0           Down only, RO 0 up, see below
60h    5       Retrain Link                  RO    0           Writes have no effect
60h    6       Common Clock Configuration    RW    0           No effect
60h    7       Extended Synch                RW    0           No effect
60h    19:16   Current Link Speed            RO    see meaning S while ``link_up``, else 0h
60h    25:20   Negotiated Link Width         RO    see meaning 04h while ``link_up``, else 00h
60h    29      Data Link Layer Link Active   RO    see meaning Down: ``link_up``. Up: 0
64h    31:0    Slot Capabilities             RO    0           Down with ``HOTPLUG_EN=1``: section
                                                               11.2
68h    31:0    Slot Control, Slot Status     see   0           Down with ``HOTPLUG_EN=1``: section
                                             11.2              11.2
6Ch    31:0    Root Control, Capabilities    RO    0
70h    31:0    Root Status                   RO    0
74h    31:0    Device Capabilities 2         RO    0
78h    31:0    Device Control 2, Status 2    RO    0
7Ch    7:1     Supported Link Speeds Vector  RO    1Fh up,     2.5 to 32 GT/s, 2.5 to 16 GT/s
                                                   0Fh down
80h    3:0     Target Link Speed             RWS   S           Stored, no effect
80h    4       Enter Compliance              RWS   0           Stored, no effect
80h    5       Hardware Autonomous Speed     RWS   0           Stored, no effect
                Disable
84h    31:0    Slot Capabilities 2           RO    0
88h    31:0    Slot Control 2, Status 2      RO    0
====== ======= ============================= ===== =========== ===================================

Every other bit of Device Control (58h), Link Control (60h) and Link Control 2
(80h) is RO 0, and Link Status 2 (80h, bits 31:16) reads 0.

The programmed Max_Payload_Size of bridge k sets the ingress check of port k
(section 6.3). Encodings 000b, 001b and 010b allow 128, 256 and 512 bytes of
payload. Encodings 011b to 111b are kept as written and read back, and the
check uses 512 bytes for them. The reset value allows 128 bytes, so software
must program 010b before sending larger TLPs through a port. A write takes
effect for TLPs whose snapshot is taken after it.

While Link Disable of downstream bridge k is set, ``link_enable`` of port k is
low. The link goes down, is flushed as any link-down, and comes back once the
bit is cleared and the flush has ended (section 5.2).

9.5 Vendor-Specific Extended Capability
---------------------------------------

The Vendor-Specific Extended Capability holds the error counters of the bridge
and is listed in the following table.

====== ======= ============================= ===== =========== ===================================
Offset Bits    Field                         Attr  Reset       Meaning
====== ======= ============================= ===== =========== ===================================
100h   15:0    Capability ID                 RO    000Bh       Vendor-Specific
100h   19:16   Capability Version            RO    1h
100h   31:20   Next Capability Offset        RO    000h        Last in the list
104h   15:0    VSEC ID                       RO    0001h
104h   19:16   VSEC Revision                 RO    0h
104h   31:20   VSEC Length                   RO    018h        24 bytes
108h   15:0    Malformed                     RO    0000h       Malformed TLPs and receiver
                                                               overflows on port k
10Ch   15:0    Unsupported                   RO    0000h       UR completions sent, unsupported
                                                               posted requests and unroutable
                                                               completions on port k
110h   15:0    Flush Drop                    RO    0000h       Posted TLPs and completions dropped
                                                               by link-down at port k. Up: 0
114h   15:0    Flush UR                      RO    0000h       UR completions made by the flush
                                                               of port k. Up: 0
====== ======= ============================= ===== =========== ===================================

The counters saturate at FFFFh, are sticky (section 9.7), and can be cleared
only by ``i_rst_n``. Bits 31:16 of 108h to 114h read 0. Port 0 has no flush,
so the upstream bridge's Flush Drop and Flush UR read 0.

9.6 Reporting enables and status
--------------------------------

SERR# Enable, Parity Error Response, Bridge Control bits 16 and 17, the four
reporting enables of Device Control and Link Disable are passed to the error
unit. The Status, Secondary Status and Device Status bits are set in the cycle
after the error unit reports the event, and a request accepted after that
reads them set and reads the error counters with the event counted. Which
event sets which bit, and which message it sends, is
specified with error reporting.

9.7 Reset
---------

``i_rst_n`` resets every register to the value in the tables. The core reset
that follows an upstream link-down (section 5) resets every register except
the RWS fields of Link Control 2 and the counters of 108h to 114h, which keep
their values. The upstream bridge's bus number is reset with the header.
10. Error Reporting
===================

10.1 Detection
--------------

Every error the switch detects is charged to the bridge of the port on which
the TLP arrived: the upstream bridge for port 0, on its primary side, and
downstream bridge k for port k, on its secondary side. A TLP has at most one
of the errors below, so a poisoned TLP that is malformed or unsupported is
recorded only as malformed or unsupported. The errors, the RW1C bits they set
and the message each one may send are listed in the following table. Device
Status is in the PCI Express capability, and Status and Secondary Status are
in the Type 1 header (section 9).

============================ ===================== ========================= ============ ======================================
Error                        Device Status set     Status or Secondary       Message      Sent when
                                                   Status set
============================ ===================== ========================= ============ ======================================
Malformed TLP (6.3)          Fatal (18)            None                      ERR_FATAL    Fatal Reporting Enable or SERR# Enable
Receiver overflow (4.1)      Fatal (18)            None                      ERR_FATAL    Fatal Reporting Enable or SERR# Enable
Unsupported posted request   UR (19),              None                      ERR_NONFATAL UR Reporting Enable, and Non-Fatal
(6.2)                        Non-Fatal (17)                                               Reporting Enable or SERR# Enable
Unsupported non-posted       UR (19),              None                      ERR_COR      UR Reporting Enable and Correctable
request, UR completion sent  Correctable (16)                                             Reporting Enable
Unexpected completion,       Correctable (16)      None                      ERR_COR      Correctable Reporting Enable
discarded (6.1)
Poisoned request forwarded   None                  Detected Parity Error     None
                                                   (15)
Poisoned completion          None                  Detected Parity Error     None
forwarded                                          (15), Master Data Parity
                                                   Error (8) when Parity
                                                   Error Response is set
ERR_NONFATAL or ERR_FATAL    None                  Secondary Status          Forwarded
received on port k                                 Received System Error     under 6.1
                                                   (14) of bridge k
============================ ===================== ========================= ============ ======================================

Poisoned TLPs set bits of the Status register on port 0 and of the Secondary
Status register on port k. Parity Error Response is Command bit 6 on port 0
and Bridge Control bit 0 on port k, and its value is the one in effect when
the TLP is decided, after its last beat, not that of the routing snapshot.
SERR# Enable is Command bit 8 of the
detecting bridge, and the reporting enables are its Device Control bits 0 to 3.
An unsupported non-posted request and an unexpected completion are advisory
non-fatal errors, so they are reported with ERR_COR. A configuration request
that the configuration space answers with UR (an absent function of the
upstream bridge, or an absent device or function on the internal bus) is an
unsupported non-posted request of port 0. When an error sends
ERR_NONFATAL or ERR_FATAL while the bridge's SERR# Enable is set, the bridge's
Status Signaled System Error (14) is set with the Device Status bits, also when
the message merges with one already pending (section 10.2).

10.2 Messages
-------------

The switch writes each error message as a 4-dword Msg without data: routing
000b (to the root complex), TC 0, attributes 0, Tag 0, the detecting
bridge's ID as Requester ID and bytes 8 to 15 zero. The upstream bridge's ID is
its captured
bus, device 0, function 0, and downstream bridge k's ID is the internal bus,
device k-1, function 0. The message codes are listed in the following table.

============== ====
Message        Code
============== ====
ERR_COR        30h
ERR_NONFATAL   31h
ERR_FATAL      33h
============== ====

Messages leave on port 0 as posted TLPs and are not ordered against TLPs
received on any port. Each bridge keeps one pending flag per message code. An
error that sends a message sets its flag, and the flag clears when that
message has been handed to the local writer. An error whose flag is already
set makes no further message, so a burst of errors of one kind at one bridge
gives one message, or two when the burst spans the hand-over. Pending
messages are handed over one at a time, the most severe message of a bridge
first, with the bridges in round robin from the one after the bridge served
last (bridge 1 first after a reset). The Requester ID is taken when a message
is chosen, so a bus number written while it waits does not change it. The
core reset that follows an upstream link-down discards every pending message.

10.3 Counters
-------------

Each bridge counts errors in four counters of 16 bits that saturate at FFFFh.
They are sticky: ``i_rst_n`` clears them, and the core reset that follows an
upstream link-down does not. Software reads them in the bridge's
vendor-specific extended capability (section 9). The counters are listed in
the following table.

============== ====== ============================================================
Counter        Offset Counts
============== ====== ============================================================
malformed      108h   Malformed TLPs and receiver overflows received on the port
unsupported    10Ch   Unsupported requests, posted and non-posted, and unexpected
                      completions received on the port
flush_drop     110h   Posted and completion TLPs dropped at the port's egress
                      because its link went down, the TLP in mid-transmission
                      included (ports 1 to 4)
flush_ur       114h   UR completions made by the link-down flush of the port
                      (ports 1 to 4)
============== ====== ============================================================

The upstream bridge's flush_drop and flush_ur read 0, because port 0 has no
flush. An error message from below that is discarded under section 6.1 and a
vendor-defined Type 1 message terminated locally are not counted.

11. Port Services
=================

The port services are the hot-plug slots of ports 1 to 4, the INTx virtual
wires, the power management messages and the broadcast of messages from the
root complex. Hot-plug is present when ``HOTPLUG_EN=1`` and INTx when
``INTX_EN=1``. The broadcast and the power management messages are present in
every build.

11.1 Slot signals
-----------------

Each downstream port k (1 to 4) has the slot signals listed in the following
table, named with the prefix ``i_pK_`` or ``o_pK_``. The inputs are
asynchronous and each passes through a two-flop synchronizer, so a change is
seen by the registers two to three cycles after it. With ``HOTPLUG_EN=0`` the
inputs are ignored and the outputs hold the reset values of Slot Control
(``power_on`` high, ``attn_ind`` 11b, ``power_ind`` 01b), so a board wired for
the default build keeps its slots powered.

================ === ===== ======================================================
Signal           Dir Width Description
================ === ===== ======================================================
``attn_button``  in  1     Attention button pressed, debounced by the board
``presence``     in  1     Adapter present in the slot
``mrl_open``     in  1     Manually operated retention latch open
``power_fault``  in  1     Power controller reports a fault
``power_on``     out 1     Slot power on, the inverse of Power Controller Control
``attn_ind``     out 2     Attention Indicator Control: 01b on, 10b blink, 11b
                           off
``power_ind``    out 2     Power Indicator Control, encoded as ``attn_ind``
================ === ===== ======================================================

The outputs follow Slot Control from the cycle after the write that changes
it.

11.2 Slot registers
-------------------

With ``HOTPLUG_EN=1`` each downstream bridge implements the slot registers of
its PCI Express capability, listed in the following table.

====== ======= ============================= ===== =========== ===================================
Offset Bits    Field                         Attr  Reset       Meaning
====== ======= ============================= ===== =========== ===================================
64h    0       Attention Button Present      RO    1
64h    1       Power Controller Present      RO    1
64h    2       MRL Sensor Present            RO    1
64h    3       Attention Indicator Present   RO    1
64h    4       Power Indicator Present       RO    1
64h    5       Hot-Plug Surprise             RO    0
64h    6       Hot-Plug Capable              RO    1
64h    14:7    Slot Power Limit Value        RO    19h         25 W with scale 00b
64h    16:15   Slot Power Limit Scale        RO    00b
64h    17      Electromechanical Interlock   RO    0
                Present
64h    18      No Command Completed Support  RO    0
64h    31:19   Physical Slot Number          RO    k
68h    0       Attention Button Pressed      RW    0
                Enable
68h    1       Power Fault Detected Enable   RW    0
68h    2       MRL Sensor Changed Enable     RW    0
68h    3       Presence Detect Changed       RW    0
                Enable
68h    4       Command Completed Interrupt   RW    0
                Enable
68h    5       Hot-Plug Interrupt Enable     RW    0
68h    7:6     Attention Indicator Control   RW    11b         Off
68h    9:8     Power Indicator Control       RW    01b         On
68h    10      Power Controller Control      RW    0           0 power on, 1 power off
68h    12      Data Link Layer State Changed RW    0
                Enable
68h    13      Auto Slot Power Limit Disable RW    0
68h    16      Attention Button Pressed      RW1C  0           Rising edge of ``attn_button``
68h    17      Power Fault Detected          RW1C  0           Rising edge of ``power_fault``
68h    18      MRL Sensor Changed            RW1C  0           Either edge of ``mrl_open``
68h    19      Presence Detect Changed       RW1C  0           Either edge of ``presence``
68h    20      Command Completed             RW1C  0           Slot Control written
68h    21      MRL Sensor State              RO    see meaning ``mrl_open``, synchronized
68h    22      Presence Detect State         RO    see meaning ``presence``, synchronized
68h    24      Data Link Layer State Changed RW1C  0           Either edge of ``link_up``
====== ======= ============================= ===== =========== ===================================

Every other bit of 64h and 68h is RO 0. For three cycles after a reset, the
event detectors follow the synchronized inputs and ``link_up`` without setting
a status bit, so an adapter present, a latch open or a link up when the reset
ends reads in the state bits and raises no event. A configuration write to 68h whose
byte enable 0 or 1 is set is a command. It updates Slot Control and sets
Command Completed in the next cycle, because the outputs follow at once. A
write that touches only bytes 2 and 3 clears status bits and is not a
command. An event and a clearing write to the same status bit in one cycle
leave the bit set. With ``HOTPLUG_EN=0`` the whole of 64h and 68h reads 0,
Slot Implemented (50h bit 24) is 0, and no flop exists for them.

11.3 Bridge interrupts
----------------------

A downstream bridge has its own interrupt when ``HOTPLUG_EN=1`` and
``INTX_EN=1``. Its hot-plug interrupt is pending while Hot-Plug Interrupt
Enable is set and any of the six status bits of the following table is set
together with its enable.

============================= ===============================================
Status bit (68h)              Enable bit (68h)
============================= ===============================================
16 Attention Button Pressed   0 Attention Button Pressed Enable
17 Power Fault Detected       1 Power Fault Detected Enable
18 MRL Sensor Changed         2 MRL Sensor Changed Enable
19 Presence Detect Changed    3 Presence Detect Changed Enable
20 Command Completed          4 Command Completed Interrupt Enable
24 Data Link Layer State      12 Data Link Layer State Changed Enable
Changed
============================= ===============================================

The pending state reads in Status bit 19 (Interrupt Status, 04h). The bridge
asserts INTA while the interrupt is pending and Command bit 10 (Interrupt
Disable) is clear. Such a bridge has Interrupt Pin 01h, and Interrupt Line,
Interrupt Disable and Interrupt Status are implemented. Every other bridge,
the upstream bridge included, has Interrupt Pin 00h, and those three fields
read 0 with no flop behind them. Without ``INTX_EN`` the slot events are
polled. The bridge's own interrupt does not depend on its port's link state,
so an adapter inserted into a slot whose link is down raises it.

11.4 INTx virtual wires
-----------------------

With ``INTX_EN=1`` the switch keeps four virtual wires (INTA to INTD) for each
downstream port. Assert_INTx (codes 20h to 23h) received on port k sets wire
w of port k, where w is the code's bits 1:0, and Deassert_INTx (24h to 27h)
clears it. A repeated Assert or Deassert has no further effect. The wires of
port k are cleared when its ``link_up`` falls and stay clear while it is low.
A downstream bridge's own interrupt (section 11.3) drives INTA of its port
beside these wires and is not cleared by the link state.

The wires of port k are swizzled by the device number of bridge k (k-1): wire
w of port k drives upstream wire (w + k - 1) mod 4. Each upstream wire is the
OR of the wires that drive it. The switch keeps the state last sent upstream
for each of the four wires. While the aggregate differs from that state, the
lowest differing wire is sent to port 0 as Assert_INTx or Deassert_INTx, and
its sent state changes when the message is handed to the local writer. The
wire and the message are chosen when the message is requested and held until
the local writer takes it, so a lower wire that starts to differ meanwhile is
sent after it. The message is a 4-dword Msg without data, routing 100b (local),
code 20h + w or
24h + w, the upstream bridge's ID as Requester ID, TC 0, attributes 0, Tag 0
and bytes 8 to 15 zero.

A message sent because of a message received on port k is queued on port 0
behind every posted TLP that port k received before that message, so an
interrupt never passes the writes that preceded it. With ``INTX_EN=0``
Assert_INTx and Deassert_INTx received on ports 1 to 4 are discarded without
an error, and no virtual wire exists. Received on port 0 they are
unsupported in every build.

11.5 Power management messages
------------------------------

The power management messages are handled as listed in the following table.
A message received where the table does not list it is unsupported (section
6.2).

======================== ======= ========= ====================================
Message                  Code    Received  Outcome
======================== ======= ========= ====================================
PM_Active_State_Nak      14h     Port 0    Discarded, no error
PM_PME                   18h     Port k    Forwarded to port 0 unchanged
PME_Turn_Off             19h     Port 0    Broadcast (section 11.6), and
                                           PME_TO_Ack gathering starts
PME_TO_Ack               1Bh     Port k    Gathered, then discarded
Set_Slot_Power_Limit     50h     Port 0    Captured by the upstream bridge,
                                           then discarded
======================== ======= ========= ====================================

The gathering of PME_TO_Ack is as follows. A PME_Turn_Off received on port 0
marks every downstream port that receives a copy as awaited. A PME_TO_Ack
received on an awaited port clears its mark, and a mark is cleared and cannot
be set while the port's ``link_up`` is low. A mark set by a PME_Turn_Off wins
over a PME_TO_Ack from the same port in the same cycle.
When no port is awaited any more, the switch sends one PME_TO_Ack to port 0:
a 4-dword Msg without data, routing 101b (gathered), code 1Bh, TC 0,
attributes 0, Tag 0, the upstream bridge's ID as Requester ID and bytes 8 to
15 zero. A PME_Turn_Off that no downstream port receives
is answered at once in the same way. A PME_TO_Ack on a port that is not
awaited is discarded. A PME_Turn_Off received while ports are still awaited
adds its own ports, and one PME_TO_Ack answers both. A PME_Turn_Off received
after the last mark has cleared but before that PME_TO_Ack has been handed to
the local writer starts a gathering of its own, answered by a second
PME_TO_Ack. The message code of PME_TO_Ack is 1Bh, as the base specification
gives it. cocotbext-pcie 0.2.16 lists 1Ah for it, which is not followed.

Set_Slot_Power_Limit received on port 0 (MsgD, routing 100b, one dword of
data) sets the upstream bridge's Captured Slot Power Limit Value (54h bits
25:18) from data byte 0 and Captured Slot Power Limit Scale (54h bits 27:26)
from bits 1:0 of data byte 1. Both reset to 0 and exist in every build.

With ``HOTPLUG_EN=1`` downstream port k sends Set_Slot_Power_Limit to its link
when its ``link_up`` rises while Auto Slot Power Limit Disable (68h bit 13) is
clear, and after a configuration write to its Slot Capabilities (64h), whose
fields do not change, while its ``link_up`` is high. At most one such message
of a port is waiting or queued at a time: a request made while one is queued
is merged with it, and a request still waiting when ``link_up`` falls is
dropped. A message already queued when the link falls is dropped by the
flush, or, if the writer queues it after the flush has ended, it is sent
after the link comes back, beside the one its link-up sends. The message is a MsgD of one dword: routing 100b,
code 50h, TC 0, attributes 0, Tag 0, Length 1, Requester ID of bridge k, data
byte 0 the Slot Power
Limit Value (19h), data byte 1 the Scale (00b), data bytes 2 and 3 zero.

11.6 Broadcast
--------------

A message with routing 011b (broadcast from the root complex) received on
port 0 is copied to every downstream port whose ``link_up`` is high in the
TLP's routing snapshot. PME_Turn_Off, vendor-defined messages (7Eh, 7Fh) with
and without data and any other broadcast message are treated alike. Each copy
is identical to the received TLP. The copies are queued in port order, as
posted TLPs from port 0, before any later TLP of port 0, so every ordering
rule of section 7 holds for each copy as for a posted TLP received on port 0
and forwarded to that port. A broadcast that no port receives is discarded
without an error.

The first copy uses the cells that port 0's posted credits back, and the
others use a replication reserve of 51 cells, enough for three copies of the
largest broadcast (17 cells with 512 bytes of data). When the reserve lacks
room for the copies of a broadcast, its header waits at port 0, and later TLPs
wait behind it, until copies have left and freed enough. The reserve waits only
for broadcasts that are well formed: a broadcast whose Length exceeds the
Max_Payload_Size of the snapshot makes no extra copy and is dropped as
malformed (section 6.3). The link states that choose the copies are those of
the routing snapshot, taken when the header beat is transferred, also when the
header then waits. A port whose link falls while the header waits still gets
its copy, which its flush then drops, and that flush cannot end before the
broadcast has been admitted (section 5.2). A broadcast
waiting for the reserve holds port 0 for as long as a port holding an earlier
copy withholds posted credits. A broadcast received on ports 1 to 4 is
unsupported, except a vendor-defined Type 1 message, which is discarded without
an error.

11.7 Resets
-----------

A fall of ``link_up`` on port k clears its virtual wires, clears its awaited
mark and sets its Data Link Layer State Changed bit. ``i_rst_n`` and the core
reset that follows an upstream link-down reset every register of this section
to its reset value, clear every wire and the sent state, end any gathering
without a PME_TO_Ack, and restart the synchronizers. No port services state is
sticky. A Slot Control write accepted in the cycle of an upstream link-down can
show on the slot outputs for one cycle before the core reset clears it.

The base specification lets a receiver treat Assert_INTx or Deassert_INTx
travelling downstream as malformed, and makes INTx, power management and
Set_Slot_Power_Limit messages with a Traffic Class other than 0 malformed.
Neither check is made, because cocotbext-pcie implements neither: INTx received
on port 0 is unsupported, and the Traffic Class of these messages is
ignored.
