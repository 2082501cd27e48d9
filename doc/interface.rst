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
specification as cocotbext-pcie implements it. TLP prefixes, ACS, AER and
multicast are not supported. The digest (ECRC) is forwarded unchanged and never
checked or generated.

3.4 Acceptance rules
--------------------

``rx_ready`` is low while ``i_rst_n`` is low, while ``link_up`` is low and
while ``link_enable`` is low. Beats offered then are not transferred. A TLP in
mid-reception when ``link_up`` falls is abandoned. ``tx_valid`` is low while
``link_up`` is low.

The core never withholds ``rx_ready`` for more than a bounded time while
credits are respected: the receive path accepts one beat per cycle, including
TLPs back to back, whenever the store has cells for the advertised credits.
The core may lower ``rx_ready`` for a few cycles under bank contention.

4. Flow Control
===============

4.1 Advertised credits
----------------------

The core presents, per port and class, cumulative credit limits in the base
specification's field widths (8-bit header, 12-bit data, no scaling). While
``link_up`` is low the presented values are the initial advertisement, which
the link layer sends in InitFC. After link-up a limit only grows, modulo the
field width. Whenever a limit differs from the value last acknowledged,
``updfc_req`` for that class rises, at least 16 cycles after that class's
previous acknowledge, and stays high until the link layer answers with
``updfc_ack``. The UpdateFC DLLP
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
1 to 4 also grow from a shared pool. Each such class is judged once every 288
cycles. When the partner's received header count has reached the limit sent
in the first UpdateFC acknowledged after the previous judgement (the InitFC
value at first), the header window doubles, in steps of one header and 32 data
credits, up to the cap of 160 cells (9 headers and 288 data credits) and while
the pool of 11 steps has room. Credits granted are never withdrawn. Port 0 and
the non-posted classes never grow.

An UpdateFC is requested at least every 18,000 cycles (30 us) for every class,
also when nothing changed.

The core checks every received TLP against its own advertisement. A TLP that
needs more header or data credits than are available is a receiver overflow:
it is discarded whole, consumes no credits and is counted.

4.2 Partner credits
-------------------

The link layer reports each InitFC and UpdateFC received on ``pfc_*`` as a
one-cycle pulse. An InitFC sets the class's header and data limits. A value of
zero in an InitFC means infinite credits for that counter, which then ignores
later UpdateFCs. An UpdateFC sets the limit of a finite counter. InitFC is
exchanged while the link trains, so it is reported while ``link_up`` is still
low, and the core keeps it. Partner limits are cleared when ``link_up``
falls.

The core transmits a TLP only when, with the base specification's modular test,
the partner's header limit minus the headers consumed is at least one and its
data limit minus the data consumed covers the TLP's data credits. One data
credit is 16 bytes, and a TLP's data credits are ceil(Length / 4) for TLPs with
data and zero otherwise. No credit is ever overdrawn.

5. Link Enable, Reset and Link-Down
===================================

5.1 Block reset
---------------

While ``i_rst_n`` is low every port drives ``link_enable``, ``rx_ready``,
``tx_valid``, ``updfc_req`` and ``hot_reset`` low, and the core discards all
queued TLPs and all credit state. ``link_enable`` rises in the first cycle
after reset, so the link layer restarts from InitFC. A reset of the core with
the links up therefore takes every link down through ``link_enable``, and the
link layer must drop ``link_up``. The core accepts nothing until the link layer
raises ``link_up`` again. Configuration registers return to their reset values.

A beat offered in the first cycle after ``link_up`` rises is accepted.

5.2 Link-down
-------------

While ``link_enable`` is low the link layer stays in DL_Inactive and discards
its transmit and receive state. ``link_up`` may rise only while
``link_enable`` is high. When ``link_up`` falls on port n, the core abandons
any partial TLP on that port's receive stream and clears its partner credits.
Every TLP already launched on port n's transmit stream is dropped, including
the one in mid-transmission, and its cells and credits are returned. A
non-posted request dropped this way gets no UR completion until the flush is
built.

The link-down flush of the containment unit is not built yet. Until it is,
TLPs queued for a port whose link is down stay queued and are transmitted when
the link returns, and the credit windows of the port restart at InitFC while
TLPs of the old link may still be stored. Both are listed in the known issues.
The flush will follow these rules:

* Queued posted TLPs for port n are dropped and counted, each queued
  non-posted request is answered with one UR completion, and queued
  completions are dropped and counted.
* The flush keeps running while the link is down, so a TLP routed to port n
  before the link fell and enqueued after it is flushed too.
* ``link_enable`` of port n stays low until every TLP whose routing saw port n
  up has been enqueued and flushed or dropped, and every TLP received from
  port n has left the store. Only then are the port's credit counters cleared
  and its initial limits loaded, so no credit of the old link is returned to
  the new one.

6. Routing
==========

6.1 Decode
----------

Routing uses one configuration snapshot per TLP, taken when its header is
received. A configuration request received on port 0, read or write, is a
barrier on that port: no TLP received on port 0 after it is routed until the
request has been accepted by the configuration space (a write has then taken
effect), and TLPs received before it keep the route they were given. TLPs received on
ports 1 to 4 are not ordered against a configuration write on port 0. They see
the write once it has taken effect, which is before its completion is sent. A TLP is never sent back
out of the port it arrived on.

Memory requests are routed by address as the following table shows. A
bridge's window is its memory window (32-bit) or its prefetchable window
(64-bit), a window being open when its base is not above its limit. Requests
arriving at port 0 need the upstream bridge's Memory Space Enable, and the
claiming downstream bridge's Memory Space Enable. Requests arriving at port k
(1 to 4) need bridge k's Bus Master Enable, and leave the switch upstream only
with the upstream bridge's Bus Master Enable.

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
by ID use the same table on the destination ID.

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
below. Messages routed by address follow the memory table. Vendor-defined
Type 1 messages terminated locally are discarded. Broadcast, local and
gathered messages, INTx, PM and slot power messages are part of the port
services, which are not built yet: they are discarded and counted as
unsupported posted requests until then. A message routed to the root complex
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

A request routed to a downstream port whose ``link_up`` is low is unsupported,
and a completion routed to it is discarded. A request whose route passes
through a bridge in D3hot (section 6.1) is unsupported in the same way. Every
unsupported request and every discarded completion is counted and reported by
the bridge of the ingress port (section 10).

6.3 Malformed TLPs
------------------

The following TLPs are malformed, discarded whole with their credits returned,
and counted:

* the dwords received differ from the header size, the Length field (for TLPs
  with data) and the digest,
* the payload exceeds the ingress bridge's Max_Payload_Size (512 bytes until
  the PCI Express capability exists),
* a memory request whose address range crosses a 4 KB boundary,
* a reserved Fmt or Type encoding, or a TLP prefix,
* a configuration or I/O request with Length other than 1, a Last DW BE other
  than 0 or a TC other than 0,
* a memory request with Length 1 and a non-zero Last DW BE, or with Length
  above 1 and a zero First DW BE or Last DW BE.

Poisoned TLPs are forwarded unchanged and recorded in the status registers of
the ingress port's bridge (section 10.1).

7. Ordering
===========

Each egress port keeps a posted, a non-posted and a completion list, each first
in, first out. The outcomes where TLPs meet are listed in the following table,
for a TLP A received before a TLP B on the same ingress port and leaving on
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
completions of different requests. The completions of one request are always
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
Completions for 512-byte reads issued by all four endpoints     make test
fill at least 95% of the upstream receive rate
An idle path takes at most 10 cycles from the last ingress beat  make test
to the first egress beat
================================================================ =============

Latency is counted from the cycle in which a TLP's last beat is transferred
(cycle 0) to the first cycle in which ``tx_valid`` is high with that TLP's
first beat, on an otherwise idle switch with partner credits available.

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
and Bridge Control bit 0 on port k. SERR# Enable is Command bit 8 of the
detecting bridge, and the reporting enables are its Device Control bits 0 to 3.
An unsupported non-posted request and an unexpected completion are advisory
non-fatal errors, so they are reported with ERR_COR. When an error sends
ERR_NONFATAL or ERR_FATAL while the bridge's SERR# Enable is set, the bridge's
Status Signaled System Error (14) is set with the Device Status bits, also when
the message merges with one already pending (section 10.2).

10.2 Messages
-------------

The switch writes each error message as a 4-dword Msg without data: routing
000b (to the root complex), TC 0, attributes 0, the detecting bridge's ID as
Requester ID and bytes 8 to 15 zero. The upstream bridge's ID is its captured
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
