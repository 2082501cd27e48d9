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

5.1 Resets
----------

While ``i_rst_n`` is low every port drives ``link_enable``, ``rx_ready``,
``tx_valid``, ``updfc_req`` and ``hot_reset`` low, and the core discards all
queued TLPs and all credit state. Every register returns to its reset value,
the sticky ones included. ``link_enable`` rises in the first cycle after
reset, so the link layer restarts from InitFC. A reset of the core with the
links up therefore takes every link down through ``link_enable``, and the
link layer must drop ``link_up``. The core accepts nothing until the link
layer raises ``link_up`` again.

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

A beat offered in the first cycle after ``link_up`` rises is accepted.
``hot_reset`` of port k is also high while the Secondary Bus Reset bit of
downstream bridge k or of the upstream bridge is set.

5.2 Link-Down of Ports 1 to 4
-----------------------------

While ``link_enable`` is low the link layer stays in DL_Inactive and discards
its transmit and receive state. ``link_up`` may rise only while
``link_enable`` is high. When ``link_up`` of port n falls, the core abandons
any partial TLP on that port's receive stream, clears its partner credits,
and flushes the port. ``link_enable`` of port n is low from the cycle after
the fall until the flush has ended.

During the flush every TLP queued for port n, and every TLP enqueued for it
until the flush ends, leaves its list in order, subject to the ordering rules
between lists, and nothing is transmitted. Every TLP launched
on port n up to the cycle in which the link fell, including the one in
mid-transmission, is handled the same way. The outcomes are listed in the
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
count and lower address 0, it carries no data, and its Requester ID, Tag, TC
and attributes are those of the request. It is ordered as a completion from
port n: it does not pass a posted TLP that port n's ingress enqueued for the
same port before it, and it sets no Relaxed Ordering. No UR completion of the
flush is made before port n's ingress has decided every TLP received before
the link fell. When the completion leaves, the request's non-posted credits
are returned to its source.

The flush ends in the first cycle in which all of these hold: ``link_up`` of
port n is low, no TLP whose routing saw port n up is still in any ingress,
port n's lists are empty and its egress idle, every UR completion of the flush
is enqueued, and every TLP received from port n has left the core. In the
next cycle the port's receive credit counters and window growth are cleared
and its initial limits loaded, and ``link_enable`` rises one cycle after
that. No credit of the old link therefore reaches the new one, and a TLP
queued before the link fell is never sent to the new link partner.

Link Disable (Link Control bit 4 of downstream bridge n) holds ``link_enable``
of port n low while it is set. Setting it while ``link_up`` is high flushes
the port as a link-down does, and the flush ends only once ``link_up`` has
fallen. Setting it while the link is down does not flush. ``link_enable``
rises again in the cycle after Link Disable is cleared, if no flush is
running.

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

========= =========================================== =========================
Ingress   Condition                                   Egress
========= =========================================== =========================
0         In the window of downstream bridge k        k
0         Otherwise                                   Unsupported
k         In the window of downstream bridge j, j!=k  j (peer to peer)
k         In bridge k's own window, inside the upstream   Unsupported
          bridge's windows
k         Outside every downstream window and outside 0
          the upstream bridge's windows
k         Otherwise                                   Unsupported
========= =========================================== =========================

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
root complex go from ports 1 to 4 to port 0. Messages routed by address follow
the memory table. Vendor-defined Type 1 messages terminated locally are
discarded. Broadcast, local and gathered messages, INTx, PM and slot power
messages are part of the port services, which are not built yet: they are
discarded and counted as unsupported posted requests until then.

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
and a completion routed to it is discarded.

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

Poisoned TLPs are forwarded unchanged.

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
