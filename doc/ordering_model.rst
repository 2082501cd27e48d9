======================================
Clarkia-PSW Ordering Protocol Models
======================================

.. contents::
   :local:
   :depth: 1

1. Models
=========

The ordering protocol of the queues and egress ports is model-checked in two
Murphi models, both run by ``make model`` through ``model/run.sh``. Each model
is translated by rumur, compiled with ``gcc -O2 -mcx16`` and run with a limit
of five minutes. A model that fails an invariant, reaches a stuck state or
runs out of time fails the run. The build products and logs are placed in
``build/model-check/``. The target runs outside CI.

``model/ordering_msg.m`` models the lists, the posted stamps, partner and
source credits and the link-down flush as atomic messages.
``model/ordering_pipe.m`` models the enqueue choice, the list heads, the
next-head reads from the descriptor bank and the launch of one egress port
cycle by cycle. Both follow the design
specification, section 4 (ordering queues) and section 6 (egress), and the
interface specification, section 7 (ordering) and section 5.2 (link-down).

Idle fields (list slots beyond the fill, an empty transmission slot, cells
without a live TLP) are undefined in both models, so states differing only in
stale values are one state.

2. Message Model
================

2.1 Contents
------------

Every port is both a source and an egress. A source enqueues a TLP of any
class to any egress, including its own port. The switch never sends a
received TLP back out of its port, but the queue has no rule that depends on
this, so the model is a superset. Each egress keeps a posted, a non-posted and
a completion list, first in first out, and the counters ``P_enq[e][s]`` and
``P_deq[e][s]`` modulo a small stamp width. An egress launches any valid,
eligible head whose class has a partner credit, which covers every choice of
the weighted round robin. A launched TLP occupies the port until its end beat
is accepted, and only then are its credits returned to ``ret_src``. The
partner returns each header credit it has consumed at any later time. One port may go down
once per run.

The sizes are listed in the following table.

===================================== =====
Parameter                             Value
===================================== =====
Ports (each a source and an egress)   2
TLPs issued per source                2
Posted header credits per source      2
Other header credits per source       1 each
Partner header credits per class      1
Stamp modulus (counters start at 2)   3
Link-downs per run                    1
===================================== =====

The stamp counters start one below the wrap, so every run with a posted TLP
wraps them.

2.2 Messages and states
-----------------------

Every message is checked against the state it finds. A message that the state
does not expect stops the run with an error, as the following table shows.

======================== ======================== ===============================
Message                  Expected state           Error otherwise
======================== ======================== ===============================
Enqueue                  List below its depth     Enqueue to a full list
Launch of a TLP          TLP queued               Launch of a TLP not queued
Launch of a UR           Request answered by a    Launch of a UR completion in an
completion               queued UR completion     unexpected state
End beat                 TLP or UR in flight      Delivered twice
Flush of a list head     TLP queued               Flushed TLP not queued
Flush of a cut TLP       TLP in flight            Cut TLP not in flight
Flush of a UR completion UR queued or in flight   Unexpected state
Credit return to source  Credit outstanding       Credit returned with none
                                                  outstanding
======================== ======================== ===============================

2.3 Link-down and flush
-----------------------

Link-down of port f clears its partner credits and stops its receive stream.
A TLP that ingress f received whole before link-down may still be enqueued
afterwards, which the model represents by one TLP left in decode. The flush
starts when that TLP has been enqueued. It then removes, in any order, the TLP
cut in mid-transmission and the heads of f's three lists, including TLPs
enqueued to f after link-down. Each is handled as follows:

* A posted TLP is dropped and counted, and its credits are returned. One
  taken from a list also advances ``P_deq[f][src]``.
* A non-posted TLP is answered by a UR completion, enqueued to the completion
  list of the requester's port s with ``stamp_src`` f, stamp ``P_enq[s][f]``,
  ``ret_src`` s and ``ret_cls`` non-posted.
* A completion is dropped and its credits are returned. A UR completion
  dropped here still answers its request.

The link returns when f's lists are empty and nothing is in flight or in
decode, and the partner's credits are then restored as by InitFC.

3. Pipeline Model
=================

3.1 Contents
------------

The pipeline model is one egress port with its posted, non-posted and
completion lists, two enqueuers and four head cells. All cells map to one
descriptor bank, which is the worst case for bank conflicts. One rule is one
clock cycle, and its parameters are the inputs of that cycle: a new request
from each enqueuer (posted, non-posted, or a completion with or without
Relaxed Ordering) and the launch (``i_deq``) of any valid, eligible head.
Everything else follows from registered state, as in the design
specification, section 4. Partner credits are left out (section 9).

The steps of one cycle are listed in the following table. All of them read
the registers of the start of the cycle.

===== ===================================================================
Step  Action
===== ===================================================================
1     Launch of a valid, eligible head. The dequeue clears the head's
      valid flag and, when the head is not the tail, sets the list's read
      request
2     Enqueue choice by round robin over the two enqueuers, a chosen
      enqueuer not taken stays chosen
3     Enqueue taken unless a read is in flight, a read head is applied
      and the enqueue needs the head flops, or its RAM write waits for a
      read that was pending when it was first chosen. An enqueue to a list
      that is empty after the dequeue loads the head flops, any other
      writes the tail's entry. Stamp and eligibility from the registered
      posted counts and a posted departure of this cycle
4     Read issued from the registered requests by round robin over the
      three lists, unless the RAM is written or an enqueue waited for a
      read in the previous cycle
5     Read in flight: the macro output and the posted counts of its
      source are registered
6     Registered read data loaded into the head flops, eligibility from
      the registered counts, the departure seen in step 5 and a departure
      of this cycle
7     Posted counters updated, head cell of the previous cycle's launch
      freed
===== ===================================================================

A request raised by an enqueuer takes the lowest free cell and is held until
it is taken. A freed cell is reused at once, which is the hardest case for a
read that is still waiting.

The sizes are listed in the following table.

================================= ==========================
Parameter                         Value
================================= ==========================
Enqueuers                         2
TLPs per enqueuer                 2 and 3
Head cells (one bank)             4
Lists                             posted, non-posted,
                                  completion
Stamp modulus (counters start 3)  4
Wait limit of a request or read   6 cycles
================================= ==========================

Four cells and five TLPs are the smallest size at which a RAM write can reach
the entry of a read that is still waiting (counterexample 10). With three
cells and two TLPs per enqueuer the rule of decision 6 is never exercised.

3.2 Timing checked
------------------

The model follows the timing of the design specification, section 4.5. A
head loaded by the bypass is valid the cycle after its enqueue. A dequeue in
cycle t registers the read request, the read is issued from it in t+1 at the
earliest, the macro output is valid in t+2 and registered, and the next head
is valid in t+4. A posted departure in cycle t makes a waiting head eligible
in t+1, and a posted enqueue in cycle t is seen by the stamp of an enqueue in
t+1.
Eligibility is registered with the head. It is computed once when the head is
loaded and is set afterwards only by the departure that brings ``P_deq`` to
the head's stamp.

4. Properties
=============

The invariants and error checks of the message model are listed in the
following table.

========================================= ==================================================
Property                                  Check
========================================= ==================================================
Posted, non-posted, completion order      At each end beat, no TLP leaves before an earlier
                                          TLP of the same source and egress that it must not
                                          pass (interface specification, section 7)
UR completion order                       No UR completion leaves before a posted TLP or a
                                          completion from the flushed port to the same
                                          egress that was received before the UR was made
No TLP lost or duplicated                 Every TLP is in exactly one list, slot or decode
                                          stage, or finished
Every non-posted answered once            At quiescence every request is delivered, answered
                                          by a delivered UR completion, or answered by a UR
                                          completion dropped at its own port
Credits returned once, to the right       Credits held per source and class equal the TLPs
source                                    of that source still stored, at every state
Stamps consistent                         ``P_enq - P_deq`` is at most the number of posted
                                          TLPs queued, and zero at quiescence
Posted drops counted                      The drop count equals the posted TLPs flushed
Deadlock                                  No stuck state. Some rule is enabled wherever
                                          anything is queued, in flight or in decode
========================================= ==================================================

Every rule but the final idle rule moves a TLP forward or returns a credit,
so the state graph has no cycle. Freedom from stuck states therefore also
proves that quiescence is reached from every state.

An idle cycle is always possible in the pipeline model, so stuck states do
not arise there. Its progress rests on the invariants that no descriptor is
stranded and that a head is blocked only by an earlier posted TLP, and on the
wait limits of requests and reads.

The properties of the pipeline model are listed in the following table.

========================================= ==================================================
Property                                  Check
========================================= ==================================================
No descriptor stranded                    A list is empty exactly when its reference queue is
FIFO, nothing lost or duplicated          Every launch and every head load is the oldest
                                          descriptor of the reference queue
RAM links                                 The entry of each queued descriptor holds its
                                          successor, a pending read names the next head, and
                                          the tail is the newest descriptor
No stale descriptor                       A read never finds an unwritten entry
Entry kept until read                     No RAM write reaches an entry whose read is
                                          pending or whose successor is queued
Single flag                               A valid head is flagged single exactly when it is
                                          the only descriptor of its list
Freed head never relaunched               A launched head's cell is live and its TLP queued
Posted stamp                              A posted head's stamp equals ``P_deq`` of its
                                          source
Requests and completions behind posted    No non-posted launch, and no completion launch
                                          without Relaxed Ordering, while an earlier posted
                                          TLP of its source is queued
Stamp exact                               A head with no earlier posted TLP of its source
                                          queued, or a completion head with Relaxed
                                          Ordering, is eligible
Bounded waits                             No request waits for its enqueue, and no read
                                          request waits to be issued, for 6 cycles
========================================= ==================================================

5. Results
==========

The results of ``make model`` are listed in the following table.

================= ====== =========== ============ =======
Model             Result States      Rules fired  Check
================= ====== =========== ============ =======
ordering_msg      pass   2,800,318   9,456,278    140 s
ordering_pipe     pass   1,455,186   4,416,762    61 s
================= ====== =========== ============ =======

The check times were measured on eight threads of a shared, loaded machine.
Unloaded, the message model checks in about 70 s and the pipeline model in
about 20 s. Translation and compilation add about 45 s per model. The
message model uses symmetry reduction over the two ports.

6. Decisions
============

The specification left the following points open. The models check them as
decided here.

1. A non-posted or completion head is eligible when
   ``(P_enq - stamp) mod 2^11 >= (P_enq - P_deq) mod 2^11`` for its
   ``stamp_src``. The compare is exact while fewer than 2^11 posted TLPs from
   one source to one egress are stored, which the 1024-cell store ensures. A
   test for equality of ``P_deq`` and the stamp is wrong (counterexamples 2
   and 6).
2. ``P_deq[e][s]`` advances when a posted TLP leaves its list, by launch or by
   the flush. A TLP cut in mid-transmission was counted at its launch and is
   not counted again by the flush (counterexamples 3 and 4).
3. The UR completion of a flushed request has ``stamp_src`` equal to the
   flushed port, its stamp taken from ``P_enq`` of the requester's port and
   the flushed port when it is enqueued, ``ret_src`` equal to the requester,
   ``ret_cls`` non-posted and the request's data credits (counterexamples 5
   and 7). Its ``ro`` bit is 0, so it never passes a posted TLP from the
   flushed port.
4. The flush of port f makes no UR completion until ingress f has enqueued
   every TLP it received before link-down (counterexample 8). The flush
   handles the cut TLP and the three list heads in any order.
5. A UR completion enqueued to a port that is itself being flushed is dropped
   like any completion. Its request counts as answered and its non-posted
   credit is returned.
6. A RAM write takes the bank first, and a read of the same bank in that
   cycle gives way and is retried. A write waits for every read of its bank
   that was pending when its enqueue was first chosen, and its enqueue is not
   taken until then (counterexample 10). A read requested later does not
   hold the write. An enqueue that loads the head flops needs no bank.
7. A list is empty after this cycle's dequeue when it holds no head, is not
   reading one, and either is not dequeued or its launched head is its tail.
   A list whose next head is being read is not empty, and an enqueue then
   writes the tail's entry (counterexample 1). An enqueue behind a single
   head that leaves in the same cycle loads the head flops, and its write to
   the launched head's entry is never read.
8. A list holds one descriptor when its head's cell equals its tail cell, and
   a dequeue then issues no read.
9. Eligibility is a flop of the head, loaded with the head. For an enqueue
   it is computed from the registered counters and a posted departure of the
   same cycle. For a read head it is computed from the counters registered
   with the read data, a departure in the cycle the data left the macro
   (counterexample 11) and a departure in the cycle of the load. A waiting
   head becomes eligible in the cycle after the posted departure that brings
   ``P_deq`` of its source to its stamp, and stays eligible. The read path
   uses the modular compare of decision 1, not equality (counterexample 12).
   Leaving out the departure of the load cycle also fails (counterexample
   13).
10. The egress credit check uses the credit count of csw_fc, in which a
    consumption in cycle t shows in t+1, with no further register between
    them (counterexample 9).

7. Findings
===========

Both models pass with the decisions of section 6. Each alternative that the
decisions rule out was run as a variant of the model and fails, and its
counterexample is listed in section 8.

The read of the launched head's entry can wait behind other reads and
writes, while the launched head's cell is freed and reused. Decision 6 keeps
the entry until it is read. Without it a new TLP's successor overwrites the
entry, and the model finds this at four cells and five TLPs (counterexample
10). The egress holds the head cell to the end beat, which delays the reuse,
but the model does not rely on that.

Through the RAM path one list launches at most once every fourth cycle,
because the next head is valid four cycles after a dequeue. Only the bypass
lets one list launch sooner. A port whose TLPs are all one beat long and of
one class therefore reaches a quarter of its beat rate.

No request and no read request waits 6 cycles in any state of the model.
With three cells and two TLPs per enqueuer no wait reaches 3 cycles. The
skipped read after an enqueue has waited for one is not exercised at three
cells, because two lists cannot then read at once.

The model has one egress port, so the round robin over fifteen lists is
checked over three. With more lists a read can wait longer behind the reads
of other ports, which the model does not bound.

8. Counterexamples and Tests
============================

Each counterexample below is a failing trace of a model variant.
Each is a directed test of the queue or the switch, with the stimulus and the
expected result. Port numbers are those of the switch.

1. **Bypass decided before the dequeue (DR-03).** The bypass was taken only
   for a list empty at the start of the cycle. Stimulus: one posted TLP A is
   enqueued to an empty list. In the cycle A launches, the next posted TLP B
   is enqueued to the same list. The variant wrote B into A's
   slot and marked the list empty, stranding B. Expected: B is head the cycle
   after its enqueue and is launched once, after A. Repeat with B enqueued 2,
   1 and 0 cycles before A's launch and 1, 2 and 3 cycles after it, with a
   freed cell reused at once.
2. **Stamp compared for equality (pipeline).** Stimulus: a non-posted TLP from
   port 1 to port 0 waits for non-posted credits. A posted TLP from port 1 to
   port 0 is enqueued behind it and launches. Non-posted credits then return.
   Expected: the non-posted TLP launches. The variant left it ineligible for
   ever.
3. **Cut posted TLP counted twice.** Stimulus: a posted TLP from port 1 is in
   mid-transmission on port 3 when port 3's link goes down. After link-up,
   port 3's posted credits are held at zero while port 1 sends a posted write
   and then a memory read to port 3, and posted credits return after 1,000
   cycles. Expected: the read leaves port 3 after the write. The variant left
   ``P_deq`` one ahead of the posted TLPs dequeued, which fails the stamp
   invariant, so that a read stamped behind the next write is eligible at
   once.
4. **Dropped posted TLPs not counted.** Stimulus: a posted TLP from port 1 is
   queued for port 3 with posted credits held at zero, and port 3's link goes
   down. After link-up port 1 sends a memory read to port 3. Expected: the
   read is forwarded. The variant left ``P_deq`` one behind, which fails the
   stamp invariant and would block the read for ever.
5. **UR stamped against the requester.** Stimulus: port 0's posted credits are
   held at zero while the endpoint on port 3 sends a posted write to port 0. A
   memory read from port 0 waits in port 3's non-posted list, and port 3's
   link goes down. Posted credits return after 1,000 cycles. Expected: the UR
   completion leaves port 0 after the write. The variant sent it first.
6. **Equality compare at the message level.** Stimulus: as in test 5, then a
   posted write from port 3 to port 0 is enqueued after the UR completion and
   leaves first, because the UR completion waits for completion credits.
   Expected: the UR completion leaves once its credits return. The variant
   deadlocked.
7. **UR credits returned to the flushed port (DR-04).** Stimulus: a memory
   read from port 0 waits in port 3's non-posted list, and port 3's link goes
   down. Expected: when the UR completion's last beat is accepted on port 0,
   port 0's non-posted header limit grows by one and no limit of port 3
   changes. The variant returned the credit to port 3.
8. **Flush ahead of the ingress pipeline.** Stimulus: a memory read from port
   0 waits in port 3's non-posted list with port 0's posted credits held at
   zero. Port 3's link goes down one cycle after the last beat of a posted
   write from port 3 to port 0 is accepted. Expected: the UR completion
   leaves port 0 after that write. The variant made the UR completion before
   the write was enqueued and sent it first.
9. **Credits seen one cycle late (pipeline).** The credit check saw a
   consumption two cycles after it. Stimulus: port 3 has one posted header
   credit. Posted TLP A is enqueued to port 3's empty posted list, and posted
   TLP B is enqueued in the cycle A launches, so the bypass makes B head the
   next cycle. Expected: B waits for the partner's UpdateFC. The variant
   launched B in the cycle after A and overdrew the credit.
10. **Write over an entry still to be read (pipeline).** The variant let a
    RAM write go whenever its enqueue was chosen. Stimulus: port 1 enqueues
    memory reads A and B to port 3, and A launches in cycle t. In t+1 port 1
    enqueues read C, in t+2 port 2 enqueues read X, which takes A's freed
    cell, and in t+3 port 2 enqueues read Y. Each enqueue writes the RAM, and
    the read of A's entry gives way to each write. Expected: B is the next
    head, then C, X and Y in order. Seen: Y's write lands in A's entry, the
    read returns Y in place of B, and B is lost. Repeat with the three
    enqueues spread over up to six cycles and with posted and completion
    lists.
11. **Departure while the read data leaves the macro (pipeline).** The
    variant computed a read head's eligibility from the counts registered
    with the read data and a departure in the cycle of the load only.
    Stimulus: port 2 sends a posted write W and then a memory read B to port
    3, and B is queued behind a memory read A from port 1. Port 3's posted
    credits are held so that A launches in cycle t and W in t+2. Expected: B is eligible when it is head in t+4.
    Seen: B stays ineligible for ever, because the departure that reached its
    stamp fell between the counts and the load.
12. **Equality compare on the read path (pipeline).** Stimulus: memory reads
    A from port 1 and B from port 2 are queued for port 3. In the cycle A
    launches, port 2 enqueues posted write W, and W launches in the cycle
    after. Expected: B is eligible when it is head in t+4, because W came
    after it. Seen: with the equality test ``P_deq = stamp`` B never becomes
    eligible, because ``P_deq`` has moved past its stamp.
13. **Departure in the cycle a read head is loaded (pipeline).** Stimulus:
    port 2 sends completion A, posted write W and completion B to port 3,
    with port 3's posted credits held so that A launches in cycle t and W in
    t+3. Expected: B is eligible when it is head in t+4. Seen: the variant
    without the departure of the load cycle left B ineligible for ever.

The tests that reproduce each counterexample are listed in the following
table. A queue unit test drives the queue's ports cycle by cycle and follows
the trace's timing exactly. A top-level test drives the ports of ``csw_top``
with raw TLPs. The class that must wait is held by the link model, whose
partner advertises one header in that class, spent first by a TLP from port
4, and then returns one header at each grant of the test. A launch is timed
by the grant and seen as the first ``tx_valid``, 4 cycles after the launch.
An enqueue is timed by the TLP's last beat, 4 cycles earlier on an idle path
(design specification, section 4.5). Each top-level test measures the delay
from a grant to its launch in a first round, sweeps the injection over the
cycles around the trace's spacing and records the spacings reached. Which
cell a freed head returns to the free list cannot be chosen at the top level,
so the immediate reuse of counterexamples 1 and 10 is left to the queue unit
tests and to chance.

====== =========================== ================================================ ===========================
Number Queue unit test             Top-level test                                   Spacings or case (seed 1)  
====== =========================== ================================================ ===========================
1      ``enqueue_dequeue_spacing`` ``test_cex01_bypass_at_dequeue``, and on the     B enqueued 4 cycles before
                                   other lists ``test_dr03_back_to_back_one_list``  to 5 after A's launch, one
                                                                                    to three heads queued
2      ``stamp_after_credit_wait`` ``test_cex02_request_after_posted_passes``       Request launched 1 to 3
                                                                                    and 5 to 8 cycles after
                                                                                    the write
3      none                        ``test_cx3_cut_posted_counted_once``             Link-down in mid-transmission
4      none                        ``test_cx4_dropped_posted_counted``              Posted TLP queued at link-down
5      ``borrowed_stamp``, stamps  ``test_cx5_ur_behind_posted``                    Write held behind zero credits
       only
6      ``borrowed_stamp``, stamps  ``test_cx6_ur_after_later_posted``               Later write leaves first
       only
7      none                        ``test_cx7_ur_credit_to_requester``              Read queued at link-down
8      none                        ``test_cx8_flush_behind_ingress``                Link falls one cycle after
                                                                                    the write's last beat
9      none, credits lie outside   ``test_cex09_credit_seen_at_once``               B enqueued 4 cycles before
       the queue                                                                    to 5 after A's launch
10     none                        ``test_cex10_write_over_entry_to_read``          Three enqueues within 0 to
                                                                                    6 cycles of the launch, on
                                                                                    each list
11     none                        ``test_cex11_departure_while_read_leaves_macro`` W launched 1, 2, 3, 5 and 6
                                                                                    cycles after A
12     none                        ``test_cex12_equality_on_read_path``             W enqueued 3 cycles before
                                                                                    to 4 after A's launch
13     none                        ``test_cex13_departure_at_head_load``            W launched 1, 2, 3, 5 and 6
                                                                                    cycles after A
====== =========================== ================================================ ===========================

The top-level tests send from port 0 most TLPs that a trace gives to one
downstream port, because a downstream port's receive window starts at one
posted and one completion header and returns only after a credit loop.
Counterexample 2 keeps port 1 as the requester. Counterexamples 11 and 12
take A from port 2 and W and B from port 0, and counterexample 13 sends A, W
and B from port 0. Counterexample 10 takes A, B and C from port 0, X from
port 2, and Y from port 2 on the non-posted list and from port 1 on the
others. The waiting head of counterexamples 11 to 13 must
launch within 20 cycles of the cycle its eligibility allows, and every test
fails by time-out if a head is stranded or never becomes eligible.

9. Limits
=========

The models leave out the following, which the RTL tests and the formal runs
must cover:

* data credits and TLP lengths (every TLP takes one header credit),
* the weighted round robin weights (any eligible head may launch),
* more than two ports, more than one link-down, and the upstream link-down,
  which resets the switch,
* the ingress decode pipeline beyond the one TLP left in decode at
  link-down, and ingress-generated UR completions,
* Relaxed Ordering on UR completions, which decision 3 sets to 0,
* more than one egress port reading one descriptor bank, and more than two
  enqueuers (section 7),
* partner credits in the pipeline model, which were left out so that it
  checks within five minutes (4.5 million states took 250 s on four
  threads). The credit timing of decision 10 and counterexample 9 was
  checked by the earlier pipeline model and is not checked by this one. It
  is checked in simulation by ``test_cex09_credit_seen_at_once``,
* more than four cells or five TLPs in the pipeline model. With three TLPs
  from each enqueuer it ran past five minutes (9 million states and 2
  million still queued) and was cut down to two from enqueuer 0,
* a stamp stage that stamps, writes the RAM and computes eligibility in the
  cycle after the enqueue is taken. The model applies a taken enqueue in
  its own cycle.
