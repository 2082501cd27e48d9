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
this allows. Tests send nothing to a port in the cycles around its link-up,
where the same question arises. The model's upstream link-down discards everything queued, resets
the bridges except the sticky counters, and ignores each port's received
TLPs until its link has come up again. A link that comes up while credits of
TLPs received on its previous link are still held fails the test.

Every simulation has a cycle watchdog, so a hang fails by cycle count. Seeds
are fixed (``SEED``, default 1).

The three hardest units have their own testbenches with their own reference
models: ``csw_store``, ``csw_queue`` and ``csw_egress``. ``csw_ingress``,
``csw_fc``, ``csw_cfg`` and ``csw_err`` have smaller unit tests.

2. Invariants
=============

The requirements' invariants are checked as the following table shows.

========================================== ====================================================
Invariant                                  Check
========================================== ====================================================
No TLP lost or duplicated                  Scoreboard match and end-of-test check in every
                                           top-level test; store conservation assertions
The ordering table holds for every pair    Scoreboard ordering check on every transmitted TLP;
of ports                                   queue unit test against its model; ordering models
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
                         outside the bus ranges, poisoned TLPs and digests
``test_routing``         Memory, prefetchable (across 4 GB) and I/O windows at their
                         edges, inverse decode, peer to peer, own window, Command
                         enables, Type 1 conversion, completion routing, configuration
                         read-back, switch completion order, the write barrier, a memory
                         limit rewritten while writes are queued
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
======================== ===============================================================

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
======================================== ============================================ =========

5. Review Findings
==================

Each finding of the design review record has the test or run named there.
The findings whose part is not built yet are covered by the planned tests of
section 7. The findings of the area and timing restructure are covered as the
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

``mutants/mutants.tsv`` holds 30 deliberate test bugs, one line each, drawn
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

7. Planned Tests
================

The following tests belong to parts that are not built yet, and are planned
as listed.

* Broadcast messages followed by posted and non-posted TLPs to every port
  (DR-02).
