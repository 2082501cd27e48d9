==================================
Clarkia-PSW Design Review Record
==================================

1. Scope
========

The plan was reviewed before design against the requirements alone. Each
finding below was shown by a concrete failing case, and the plan was fixed
before the RTL was written. A second reading of the plan and the requirements
added the findings numbered SR-1 to SR-5. Findings made by measurement after
the RTL was written are numbered IR-1 onward. The area and timing
restructure of the store, queues, flow control, ingress and egress was
reviewed the same way before its design work, and its findings are numbered
AR-01 to AR-05. The port services were reviewed the same way before their
design work, from the requirements, the plan and the interface
specification's port services section, and those findings are numbered PS-01
to PS-13. The release change (read path without the store's return register,
shared pair decoders, write buffer sizing, pool and growth) was reviewed once
before its design work, with findings RB-01 to RB-03, and a second time from
the requirements, the plan and the design specification while its RTL was
being written, with findings RV-01 to RV-11. The stale link state (a
``link_up`` left high across a reset, interface specification, section 5.1)
was reviewed from the requirements, the interface specification and its RTL
change, with findings LR-01 to LR-03. The change of the growth judgement
to registered counts was reviewed from the requirements, the design
specification and its RTL change, with findings FR-01 to FR-05. The last
column names the test or run that covers each finding, or says what is still missing. Severity is
critical (data loss, hang or a missed target by design), major (a wrong result
in a reachable case) or minor.

2. Findings
===========

The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 34 8 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A chain read one cell every two cycles, because the next cell's address
       came from a link RAM read of two cycles. The upstream egress reached
       61% of the link rate.
     - major
     - Link entries name the next two cells, writers hold cells ahead, and
       descriptors carry the first two cells, so a reader issues one read per
       cycle.
     - Store unit test ``test_first_cycle_and_chain_rate`` (17 cells in 17
       cycles); egress unit test ``test_back_to_back``;
       ``test_target_completion_rate``.
   * - DR-02
     - Broadcast copies made by the local writer were enqueued after a later
       write from port 0 and were not counted as posted from port 0, so a
       later read could pass its copy. A broadcast with data did not fit one
       cell.
     - major
     - Ingress 0 writes one full copy per downstream port with link up, from
       a 51-cell replication reserve, and enqueues them as posted TLPs from
       port 0 before its next TLP.
     - ``test_broadcast_then_requests`` (writes and reads to every port at
       once behind a broadcast, with the ordering scoreboard),
       ``test_broadcast_vendor_sizes`` (no data, 4 and 512 bytes) and
       ``test_broadcast_reserve_full``; ingress unit cases
       ``test_broadcast_copies`` (every link mask) and
       ``test_broadcast_then_requests``.
   * - DR-03
     - Two reads to one endpoint: the second enqueue wrote the descriptor slot
       that the dequeue of the first was reading, stranding the second read or
       relaunching freed cells.
     - critical
     - An enqueue to a list that is empty after this cycle's dequeue loads the
       head flops directly. One enqueue per list per cycle. Descriptor banks
       are arbitrated between enqueue and dequeue.
     - Ordering pipeline model (``make model``); queue unit tests
       ``enqueue_dequeue_spacing`` and ``back_to_back_one_list``;
       ``test_dr03_back_to_back_one_list`` and ``test_cex01_bypass_at_dequeue``
       at the top level.
   * - DR-04
     - The first configuration read spent the only non-posted header credit,
       and its completion returned a completion credit, so enumeration hung on
       the second request.
     - critical
     - The descriptor carries the credits to return (source, class, data)
       apart from the credits needed at egress.
     - Configuration writes open every top-level test with port 0's
       non-posted class at 4 headers; ``test_rc_enum`` (several hundred
       configuration requests); the credit check at quiescence in
       ``test_errors`` and ``test_routing`` (many UR completions);
       ``test_cx7_ur_credit_to_requester``.
   * - DR-05
     - Under bank contention a configuration completion written by the local
       writer was overwritten by the ingress's pending head write, and a
       reader could read a cell before its write.
     - major
     - A cell becomes visible only after its last write has been granted.
     - Store assertion ``a_read_after_write`` in every simulation, including
       ``test_posted_raw_back_to_back`` and the store's
       ``test_bank_contention``.
   * - DR-06
     - A write cut by link-down at beat 12 had its head cell freed and reused,
       so the flush freed another TLP's cells.
     - critical
     - The egress frees the head cell only when the last beat is accepted.
     - Egress unit tests ``test_link_down_mid_tlp``,
       ``test_link_down_each_class`` (head freed after the last beat) and
       ``test_flush_request_handover`` (head kept for the UR completion);
       ``test_link_down_mid_transmission`` and
       ``test_cx3_cut_posted_counted_once`` with the cell conservation
       assertions.
   * - DR-07
     - A block reset with the links up cleared partner credits with no InitFC
       coming, and the core's limits restarted while the partner's consumed
       counts carried on.
     - critical
     - Each port's link-enable holds the link layer in DL_Inactive during
       reset, so both sides restart from InitFC.
     - ``test_reset_mid_traffic``, ``test_reset_repeated``,
       ``test_reset_config_first``, ``test_reset_upstream_link_down`` and
       ``test_reset_block_clears_counters``.
   * - DR-08
     - A 16-byte write with a 4-dword header and a digest takes 2 cells
       against 1.5 reserved. A read header followed by 16 beats of payload
       was stored whole.
     - major
     - Reserve H + floor((D + min(H, D)) / 2) cells for H header and D data
       credits. Store no more cells than the Length field implies and none
       beyond the credits.
     - ``test_errors`` (malformed, oversize and overflow TLPs on port 0 and
       port 2); ``test_dr08_odd_credits_store_nearly_full`` (odd data-credit
       counts and digests with the pool spent); store assertions
       ``a_conserve`` and ``a_refill``.
   * - DR-09
     - A starved port's link came back after 200 cycles while 280 cells of
       writes were still queued, and the old TLPs went to the new partner.
     - major
     - The flush covers everything enqueued until it drains, and link-enable
       stays low until then.
     - ``test_link_down_starved_returns_at_once`` and
       ``test_link_down_mixed_classes``.
   * - DR-10
     - Holding the head cell until the decision added 2 to 3 dead cycles per
       TLP on the upstream ingress, so the root complex stalled for credits.
     - critical
     - The ingress is a pipeline with one TLP per stage. Cells are written as
       they fill and the head is rewritten only for a Type 1 to Type 0
       conversion or a UR completion.
     - ``test_target_posted_rate``; ``test_posted_raw_back_to_back``;
       ingress unit test ``test_back_to_back_single_beats``.
   * - DR-11
     - At 0.84 cells per cycle a 300-cycle loop needs 29 posted headers, not
       27. One non-posted header per downstream port allows 32% of the
       completion target.
     - critical
     - Port 0 posted 29 / 464, port 0 completion 15 / 480, non-posted 4 / 2.
     - ``test_target_posted_rate``; ``test_initial_advertisement``.
   * - DR-12
     - With the minimum advertisements on every port, the windows need about
       760 cells from link-up against 512 in a 16 KiB store.
     - critical
     - The store holds 1024 cells in four banks.
     - Cell budget in the design specification, section 5; flow-control
       assertion ``a_pool_budget``; ``make synth`` lists the macros (four
       fakeram7_256x256 and sixteen fakeram7_256x32).
   * - DR-13
     - The hot-plug and INTx logic is about 6% of the default build, so the
       minimum build cannot be 15% smaller.
     - major
     - No fix without padding. The figure is reported as measured.
     - ``make synth`` and ``make size`` on both builds. The minimum build is
       2.0% smaller in the hierarchical count and 0.2% in the flow's, a
       listed miss.
   * - SR-1
     - After a link bounce, the credits of old TLPs still stored were returned
       to the new link on top of its InitFC, so the partner held credits that
       the store did not back.
     - critical
     - Link-enable of port n stays low until every TLP received from port n
       has left the store; then the credit counters are cleared and the
       initial limits loaded.
     - ``test_link_bounce_posted_window_spent``; assertion
       ``a_restart_rx_idle`` of ``csw_top``. Rule in the interface
       specification, section 5.2.
   * - SR-2
     - A read routed to port 2 while its link was up was enqueued after the
       link-down flush had drained, so it was never answered, or reached the
       replacement device.
     - critical
     - The flush keeps running while the link is down, and link-enable stays
       low until every TLP whose snapshot saw the old link up has been
       enqueued and flushed or dropped.
     - ``test_link_down_routed_before_fall``. Rule in the interface
       specification, section 5.2.
   * - SR-3
     - 29 four-byte writes released cells to the pool that their returned
       credits needed again, so 29 cells were promised twice.
     - critical
     - Cells are reserved for the whole credit window of each class, stored
       TLPs included (design specification, section 5).
     - ``test_target_posted_rate_after_small_writes`` (29 one-dword writes,
       the whole window returned, then the first target); assertion
       ``a_pool_budget``.
   * - SR-4
     - A flushed read's UR completion needed the flushed port for its posted
       stamp and the requester for its credit return, but the descriptor had
       one source field.
     - critical
     - The descriptor has ``stamp_src`` and ``ret_src``.
     - Ordering message model (``make model``); ``test_cx5_ur_behind_posted``
       and ``test_cx7_ur_credit_to_requester``.
   * - SR-5
     - After long DMA writes emptied the pool, each downstream non-posted
       class was left at one header, so completions reached about 32% of the
       upstream rate.
     - critical
     - Every port advertises 4 non-posted headers and 2 data credits at
       link-up, and that is its floor.
     - ``test_initial_advertisement``; ``test_completion_rate_after_writes``
       (10,000 cycles of writes from ports 1 to 3, then the second target).
   * - IR-1
     - Completions for 512-byte reads from all four endpoints filled 94.95%
       of the upstream receive rate. The completion loop was about 322
       cycles, because credits return only when each completion has left its
       downstream port, and 15 completion headers cover 306 cycles.
     - critical
     - Port 0 advertises 17 completion headers and 544 data credits (297
       cells, within the 300-cell cap). The shared pool shrinks from 244 to
       209 cells.
     - ``test_target_completion_rate``; ``test_initial_advertisement``.
   * - AR-01
     - Slimmed list heads fetched the rest of a descriptor at launch from the
       slot of the previous TLP's head cell. With port 2's posted credits
       held for longer than the store takes to recycle, that cell was freed
       and reused, and the next TLP launched with another TLP's cells and
       credits.
     - critical
     - Head descriptors stay whole in flops. The queue's area is cut in the
       enqueue path instead (one arbitrated enqueue per cycle).
     - ``test_starved_list_past_recycle`` (ten TLPs held 3,000 cycles
       while 2,660 cells of other traffic pass); queue unit test
       ``starved_list_recycle``.
   * - AR-02
     - Fetching descriptor fields at launch added two to three cycles to the
       idle path, 11 to 12 cycles against 10.
     - major
     - As AR-01. No stage was added on the idle path.
     - ``test_target_idle_latency`` and ``test_idle_latency_more_paths``:
       at most 9 cycles on every path.
   * - AR-03
     - With one credit return per source per cycle, a second return to port
       0's posted class in the same cycle was dropped, and after 29 losses
       posted traffic hung.
     - critical
     - Each returner holds its return until ``csw_fc`` takes it, returns are
       arbitrated onto one shared adder, and a full returner is held back.
       Assertion ``a_return_once`` checks that every departure is returned
       exactly once.
     - fc unit tests ``test_same_source_returns`` and
       ``test_random_returns_with_backpressure``;
       ``test_returns_across_pairs`` (ports 1 and 3 end writes in the
       same cycle 124 times at seed 1, every posted credit back once);
       ``a_return_once`` in every simulation.
   * - AR-04
     - A chain cut by link-down, or a payload shorter than its Length, ends
       without a last flag and names two preallocated cells that were never
       written. A discard walk to the last flag freed cells a writer still
       held, and the free list held a row twice.
     - critical
     - The discard engine frees exactly the cells the ingress counts as
       written and never reads the last cell's link. A cut TLP's credits are
       returned.
     - ``test_cut_and_short_tlps`` (72 cut writes, 144 short payloads,
       38,980 cells at seed 1); store unit tests ``test_cut_chains`` and
       ``test_cut_chain_reuse``; ingress unit tests ``test_link_down_cut``,
       ``test_short_payload`` and ``test_link_down_while_stalled``; the cell
       conservation assertions of ``csw_store`` in every simulation.
   * - AR-05
     - The unit shares did not fit the datapath: four 256-bit banks with six
       writers and six readers need about 10,000 cells of multiplexers, and
       the egress staging about 5,800, against shares of 9,000 and 6,500.
     - major
     - Downstream ports are paired on the bank write and read slots, and the
       shares are reset from the datapath floor. The measured figures miss
       the shares (design specification, section 10).
     - ``make size`` and ``make synth`` with the per-unit table.
   * - IR-2
     - Two downstream ports of one pair, each offered 95% of its link rate
       by 256-byte writes from port 0, deliver about 92% of what is offered,
       and port 0 stalls for posted credits about 4,000 cycles in 30,000. The
       pair's read slot must serve about 0.87 accesses per cycle, cell reads
       and head frees together, while port 0's cell writes take each bank
       first. The egress's five 128-bit halves covered the read loop only
       with almost no grant wait.
     - major
     - When a writer takes the bank of the pair member whose turn it is and
       the other member's bank is free, the other member goes first. The
       narrow egress moves a cell's upper half into its own register when the
       lower half is sent, which frees the skid cell one beat earlier. Both
       pairs then deliver 100% of the offered 95% with no stall of port 0. At
       both links' full rate port 0 still stalls (listed known failure).
     - ``test_pair_link_rate_ports12`` and ``test_pair_link_rate_ports34``;
       ``test_returns_within_pair`` at the full rate (0 stall cycles at seed
       1, a listed known issue at seeds 2 and 4).
   * - IR-3
     - Four endpoints writing 512-byte posted writes upstream together fill
       about 88% of the upstream link. The shared pool of 209 cells backs
       about 15 posted headers across ports 1 to 4, against about 16 needed
       at a 320-cycle loop.
     - minor
     - None in this build. The store's cells are set by the two targets'
       windows (DR-12). The figure is stated in the design specification,
       section 5.
     - ``test_dma_write_four_ports`` (meets the target once RV-11 was
       fixed; share in the README, section 4); ``test_dma_write_one_port``
       reaches the link rate.
   * - IR-4
     - During ``rc.enumerate()`` the root complex numbers one bridge at a
       time. While it scanned below bridge 1, bridges 2 to 4 still held bus
       numbers 0 to 0, so the endpoint's completion to the root complex (bus
       0) was routed to port 2 and lost. Only the endpoint behind port 4,
       scanned last, got its BARs.
     - critical
     - A bridge whose secondary bus number is 0 claims no bus, for
       completions, ID-routed messages and configuration requests
       (interface specification, section 6.1).
     - ``test_rc_enum`` (three tests).
   * - IR-5
     - A configuration request answered with UR by the configuration space
       itself (an absent function of the upstream bridge, an absent device
       on the internal bus) set no Device Status bit, sent no ERR_COR and was
       not counted.
     - major
     - The configuration space reports each such UR as an unsupported
       non-posted request of port 0, merged into port 0's events in a cycle
       without an ingress event.
     - ``test_err_config_ur_reported``.
   * - IR-6
     - A one-beat posted write from port 3 whose last beat was taken one
       cycle before port 3's link fell was abandoned at its parse, so the
       flush's UR completion for an earlier read left port 0 first
       (counterexample 8 of the ordering model).
     - major
     - A TLP whose end beat was transferred while the link was up is decided
       as usual. The ingress clears its receive counts only once the link is
       down and its pipeline empty, and flow control counts receipts while
       the ingress is busy.
     - ``test_cx8_flush_behind_ingress``; ingress unit test
       ``test_link_down_after_whole_tlp``.
   * - IR-7
     - A read header held in port 0's beat register before its parse took
       its link-state snapshot at the parse. When port 3's link fell and came
       back at once, the read was parsed after the flush had ended and was
       sent on the new link.
     - major
     - The link state of the other ports is sampled with the header beat,
       and a header waiting in the beat register holds the flush of the
       ports it saw up.
     - ``test_link_down_starved_returns_at_once``;
       ``test_link_down_routed_before_fall`` (a read from port 0 with the link
       falling 1 to 13 cycles after its header is taken and training again
       at once).
   * - PS-01
     - A broadcast whose Length exceeds Max_Payload_Size (up to 1024 dwords)
       needed more reserve than 51 cells and would wait at port 0 forever.
     - critical
     - A broadcast longer than 512 bytes takes no reserve and is dropped as
       malformed.
     - Ingress unit case ``test_broadcast_malformed``;
       ``test_broadcast_malformed`` (above Max_Payload_Size and wrong
       Length).
   * - PS-02
     - A broadcast waiting for the reserve holds port 0 and the flush of a
       port that fell meanwhile while a port holding an earlier copy is
       starved.
     - major
     - None in this design: the copies keep the header's snapshot, as every
       TLP does (IR-7). Listed as a limitation.
     - ``test_broadcast_reserve_full`` and
       ``test_broadcast_waiting_link_down``.
   * - PS-03
     - A port whose link fell before its PME_Turn_Off mark was set stayed
       awaited, so no PME_TO_Ack was ever sent.
     - major
     - Marks are a level rule: cleared and not set while the link is down.
     - ``csw_svc`` unit case ``test_pme_gathering``;
       ``test_pm_turn_off_link_down`` and
       ``test_pm_turn_off_starved_port``.
   * - PS-04
     - A PME_Turn_Off decided while the previous PME_TO_Ack waited for the
       writer was answered by that stale offer, or never.
     - major
     - The owed flag clears when the offer is chosen, so the later
       Turn_Off sets it again and gets its own PME_TO_Ack. A Turn_Off mark
       wins over an ack in the same cycle.
     - ``csw_svc`` unit case ``test_pme_gathering``;
       ``test_pm_turn_off_no_port`` (three Turn_Offs back to back with port
       0's egress held) and ``test_pm_turn_off_twice``.
   * - PS-05
     - A bridge's own interrupt cleared with its port's wires while the link
       was down, so an adapter inserted into an empty slot raised nothing.
     - major
     - The own interrupt is ORed in beside the message wires and does not
       depend on the link.
     - ``csw_svc`` unit case ``test_own_interrupt``;
       ``test_intx_with_hotplug`` and ``test_intx_link_down`` (bridge
       interrupt raised while the link is down); ``test_hp_events_during_flush``
       (insertion while the link is down).
   * - PS-06
     - Set_Slot_Power_Limit messages written for an idle or starved port
       used up the local writer's 8 cells and blocked error and INTx
       messages.
     - major
     - One message per port in the store at most, cleared by the local return
       of that port; none is requested while the link is down.
     - ``csw_svc`` unit cases ``test_slot_power_merge_while_offered`` and
       ``test_random_mix`` (local returns at random delays);
       ``test_hp_slot_power_limit`` (64h writes).
   * - PS-07
     - cocotbext-pcie 0.2.16 lists PME_TO_Ack as 1Ah, against 1Bh in the
       base specification, and decodes no message header.
     - major
     - 1Bh is used, and the interface specification says so. The testbench
       adapters record messages themselves.
     - ``test_pm_turn_off_acks`` and the other PME_TO_Ack cases of
       ``test_pm_msgs``.
   * - PS-08
     - Synchronizers restarting after reset set change bits and
       Set_Slot_Power_Limit for pins and links that were already high.
     - major
     - Every edge detector, the link edges included, settles for three
       cycles after reset.
     - ``csw_svc`` unit case ``test_reset_mid_traffic``;
       ``test_hp_registers_at_reset`` and ``test_hp_block_reset`` (block
       reset with inputs held).
   * - PS-09
     - INTx on port 0 and the Traffic Class check of these messages were
       neither built nor listed.
     - minor
     - Listed in the interface specification (section 11.7), because
       cocotbext-pcie implements neither.
     - ``test_pm_msgs`` (INTx on port 0 unsupported).
   * - PS-10
     - The minimum build kept the writer's MsgD path and the ingress INTx
       event fields.
     - minor
     - They are fed by constants in the minimum build and vanish when the
       flow flattens the design. ``make size`` keeps the hierarchy and
       counts them.
     - ``make synth`` on both builds.
   * - PS-11
     - In the minimum build ``power_on`` was held low, which would leave every
       slot of a board wired for the default build unpowered.
     - minor
     - The outputs hold Slot Control's reset values (power on).
     - ``csw_svc`` unit case on the minimum build.
   * - PS-12
     - A Slot Control write accepted in the cycle of an upstream link-down
       shows on the slot outputs for one cycle.
     - minor
     - None. Stated in the interface specification (section 11.7).
     - Not tested.
   * - PS-13
     - The cell budget did not count the port 0 lookahead.
     - minor
     - The shared pool is 203 cells, which still holds its 11 growth steps
       (design specification, section 5).
     - Store unit tests of the full-size store, whose monitor checks writer
       0's lookahead in every cycle (``test_random_traffic``); assertion
       ``a_pool_budget``.
   * - RB-01
     - Ports 1 to 4 lost a cell when the upper-half register went and reads
       were still paced until a cell's first beat entered the output
       register. Reads granted in three consecutive cycles with transmit
       ready low in the second and third left the third cell's macro output,
       valid for one cycle, with no storage.
     - critical
     - A cell counts from the cycle after its grant until its skid cell is
       released (design specification, section 6.3). The assertion
       ``a_skid_room`` checks that returning data never finds the skid cells
       full.
     - Egress unit case ``test_ready_drop_refill`` (ready dropped for 1 to 3
       cycles at every offset of a refill, both widths); ``a_skid_room`` in
       every simulation; ``test_pair_link_rate_ports12``.
   * - RB-02
     - The plan kept one decoder per port, although the pair's one write slot
       already limits a pair to one TLP per cycle.
     - minor
     - Ports 1 and 2, and ports 3 and 4, share one pipelined decoder of one
       header per cycle (design specification, section 3).
     - Ingress unit pair case (1.000 TLP per cycle); ``test_pair_burst_ports12``
       and ``test_pair_burst_ports34`` (1.05 TLP per cycle); every routing
       test.
   * - RB-03
     - A budget of 12,000 flops did not fit the storage that the link rates and
       the valid/ready rules force.
     - major
     - The release budget is 14,000 flops, with the 45,000-cell target
       unchanged.
     - ``make size`` prints the flops per unit. The budget is missed (README,
       section 4).
   * - RV-01
     - With a shared decoder a header can be parsed a cycle after its port's
       link fell. If the receipt were counted only while the link is up, its
       later return would take the receive counter below zero and the flush
       of the port would never end.
     - critical
     - A waiting header keeps the port's ``o_busy`` high, and ``csw_fc``
       counts a receipt while the link was up or the ingress busy in the
       cycle before.
     - Ingress unit case ``test_pair_link_down_while_waiting`` (the link
       falling 0 to 3 cycles after a header lost the decoder);
       ``test_pair_header_waiting_at_link_down`` (the same at the top level,
       1 to 4 cycles after the beat, on both ports of pair 3 and 4).
   * - RV-02
     - A header waiting for the shared decoder was not covered by
       ``o_busy``, so a flush UR could pass an earlier posted write of the
       same port.
     - major
     - The waiting header sits in the beat stage, which is part of
       ``o_busy``, and it keeps the link state sampled with its beat. An
       assertion checks that no header is pending while ``o_busy`` is low.
     - Ingress unit case ``test_pair_link_down_while_waiting`` (the waiting
       header counts as busy); ``test_pair_header_waiting_at_link_down``
       (the flush's UR completion waits behind the write) with the ordering
       scoreboard.
   * - RV-03
     - One pair's read slot was asked for 94% of its cycles at both links'
       full rate, because each head free took a cycle of it.
     - major
     - Head frees are served on the store's last reader slot beside the
       discard engine.
     - ``test_returns_within_pair`` and ``test_returns_within_pair_with_drops``
       (0 stall cycles at seed 1; port 0's posted UpdateFC spacing is 4
       cycles, which took the longest loop from 313 to 299 cycles). At seeds 2
       and 4 the plain case stalls 6 and 18 cycles, a listed known issue.
   * - RV-04
     - Four ports need about 17 posted headers together, 229 cells above
       their floors, and the pool held 203.
     - major
     - A window reserves min(R(H, D), 17H) cells, because no TLP stores more
       than 17 cells (assertion ``a_cells_bounded``). The pool is 211 cells,
       12 steps of 17.
     - ``test_dma_write_four_ports``; ``test_dr08_odd_credits_store_nearly_full``.
   * - RV-05
     - Steps kept until a port restarts made the pool's sharing depend on
       history. One endpoint writing alone first took most of the pool.
       Completion steps taken by reads are never spent again. A class grown
       while its destination is starved holds cells that cannot move.
     - major
     - Growth is shared evenly among stalled classes, and a class above its
       share gives back one step per departing 32-credit TLP while another is
       short. The completion case is a stated limitation. Growth of a spent
       class whose destination is starved is kept, because a spent window
       must grow within a few credit loops.
     - ``csw_fc`` unit cases ``test_growth_shared_evenly`` and
       ``test_reclaim_for_late_classes``, and the rate run with one endpoint
       writing alone first (``test_four_endpoints_after_one``).
   * - RV-06
     - No entry of the ingress write buffer can be removed: each covers a
       cycle between a beat's transfer and its cell's grant, or the
       registered ready.
     - major
     - None in this change. The sizing by cycle is in the design
       specification, section 3.1. Pooling a pair's lanes is left open.
     - ``make size``; ingress unit rate cases ``test_pair_alone_at_stream_rate``
       and ``test_pair_back_to_back``.
   * - RV-07
     - A pair decoder needs the comparator sets of all five bridges, and
       without a mask by source port a request in its own bridge's window
       would go back out of its own port.
     - minor
     - The parsing port's own bridge is masked.
     - Ingress unit mixed case (own window answered UR, peer-to-peer within
       the pair); ``test_routing``.
   * - RV-08
     - The interface specification took the snapshot at reception and the
       design at the parse, which can differ by a cycle on a pair.
     - minor
     - The interface specification (section 6.1) gives the decode cycle and
       its bound.
     - ``test_random_window_rewrite``.
   * - RV-09
     - The interface specification promised one beat per cycle on every
       port, which a pair cannot take for two streams of one-beat TLPs.
     - minor
     - The pair's limit is stated in the interface specification, section
       3.4.
     - ``test_pair_burst_ports12`` and ``test_pair_burst_ports34``.
   * - RV-10
     - The changes of the plan remove about 1,700 to 2,500 flops, short of the
       4,900 the budget needs.
     - major
     - None. The flops are reported per unit as measured.
     - ``make size`` (README, section 4).
   * - RV-11
     - Egress 0's read slot lost about a fifth of its requests to the writers
       of ports 1 to 4 when four endpoints wrote upstream, which held the
       upstream link near 88% whatever the credits.
     - major
     - Egress 0 goes ahead of the pair writer slots on a bank that owes
       neither group, so the two groups still alternate and no wait bound
       grows (design specification, section 2.2).
     - ``test_dma_write_four_ports`` (share in the README, section 4);
       store unit case ``test_egress0_ahead_of_pairs``.
   * - IR-8
     - A UR head rewrite waiting for its bank grant wrote buffer data that
       changed while the request was held, because the cell RAM has no write
       mask. The dwords past the completion are never read, but the request
       broke the write handshake. Found by the random traffic test (assertion
       ``a_req_held``).
     - minor
     - The dword after the completion's three dwords is written as zero.
     - Ingress unit case with the rewrite held while beats arrive;
       ``test_random_mix``.
   * - IR-9
     - A reset of the core with the links up, the downstream link layers
       dropping ``link_up`` 9 to 150 cycles after ``link_enable`` fell while
       their partners kept sending: ``rx_ready`` rose in the first cycle after
       the reset with ``link_enable`` still low, beats from the middle of TLPs
       were taken, TLPs sent with the old credits were accepted and UpdateFCs
       carried the reset limits, so a partner's limit went backwards. The late
       fall of port 0's ``link_up`` reset the core a second time. Link Disable
       left ``rx_ready`` high until ``link_up`` fell.
     - critical
     - A stale flop per port in ``csw_rst``, loaded from ``link_up`` in every
       reset cycle and cleared by a low ``link_up``. The units take the live
       link (``link_up`` and ``link_enable`` high, not stale), partner reports
       of a stale link are ignored, and a flush and the port 0 core reset start
       only from a live link.
     - ``test_stale_core_reset``, ``test_stale_block_reset``,
       ``test_stale_link_disable``, ``test_stale_first_access``; error unit
       case ``test_stale_link``.
   * - IR-10
     - A PM_PME or ``ERR_`` message from port 2 left on port 3, whose memory
       window at its reset value (0 to FFFFFh) claimed the zero address bytes
       of the message. Bytes 8 to 15 inside another window sent it there.
     - major
     - Messages routed to the root complex take port 0. Only address and ID
       routing take the port of a window or bus claim.
     - ``test_err_to_root_*``, ``test_pm_pme_*``,
       ``test_pm_routes_reserved_bytes``; ingress unit case
       ``test_messages_to_root_complex``.
   * - IR-11
     - A one-dword write behind one TLP prefix was dropped as malformed, but
       its credits were never returned, so the port's posted window stayed
       short by the write until its link restarted.
     - critical
     - The class and credits of a prefixed TLP come from the header behind its
       prefix dwords, found in the first beat or a later one, and are consumed
       and returned as for any malformed TLP.
     - ``test_prefix_credits_downstream``, ``test_prefix_credits_upstream``,
       ``test_prefix_credits_several``; ingress unit cases
       ``test_prefix_credits``, ``test_prefix_credits_later_beat``,
       ``test_prefix_mixed_traffic``.
   * - IR-12
     - With the upstream bridge's Secondary Bus Number still 0, a Type 1
       configuration read of bus 0 was answered by downstream bridge 1, and a
       write landed in it.
     - major
     - The internal bus is claimed only once the upstream bridge's Secondary
       Bus Number is non-zero, as for the downstream bridges.
     - ``test_cfg_bus_zero_unnumbered``; ingress unit case
       ``test_type1_bus0_unnamed``.
   * - IR-13
     - The UR completions of reads flushed from port 1 with Tag[9:8] of 01b
       and 11b reached their requester with Tag[9:8] of 00b. Configuration
       completions lost the same bits.
     - major
     - The request types carry the whole 10-bit tag, and the local writer
       writes T9 and T8 from it.
     - ``test_flush_ur_extended_tags``, ``test_cfg_extended_tags``; unit cases
       ``test_extended_tags`` (configuration space and local writer) and
       ``test_flush_extended_tags`` (egress).
   * - IR-14
     - ``csw_fc`` laid out alone: ``o_rx_idle``, which the RTL forms from
       flops only, missed setup by 322 ps after synthesis on a path from
       ``i_cr_hdr``, because synthesis built the stage's port decode from the
       node that also enables the limits behind the growth judgement. The
       real paths from ``i_cr_hdr`` to the step registers missed by 45 ps.
     - critical
     - The judgement reads the received counts registered one cycle earlier,
       and a per-port stage flop drives ``o_rx_idle`` and the return count.
     - ``make pnr-fc``; unit case ``test_spent_count_seen_late``;
       ``test_fc_edges``.
   * - IR-15
     - ``csw_store`` laid out alone: every grant depends on requests of the
       same cycle through the bank scheduler, and the worst input to output
       path took 835 ps after synthesis against the 667 ps between the port
       delays, and more after placement.
     - critical
     - The scheduler arbitrates each bank once per guess of the pair skips
       with one-hot round robins, proved equal to the previous scheduler
       at the default parameters by a miter outside the repository (k
       induction), and the scheduler pins are kept together
       (``syn/pins_csw_store.tcl``). The unit still misses setup, so the
       grants need a registered form (known issue).
     - ``make pnr-store`` (fails, known issue).
   * - IR-16
     - ``csw_store`` laid out alone: the free count, the fresh counter and
       the preallocated cells were updated from the late write grants in
       the grant cycle and missed setup by up to 42 ps after synthesis.
     - major
     - Each update is built with and without the pop and the grant selects
       it last, and the pops and frees are registered as they are and added
       to the count at the output. Equality with the previous free lists was
       proved outside the repository (eqy, and k induction for the count).
     - ``make pnr-store`` endpoints of ``u_free``; ``test_store`` unit
       builds; ``make formal`` store proofs.
   * - IR-17
     - With the traffic moved by a cycle, a slot power message made after a
       Secondary Bus Number write was received and before its completion
       was sent carried the old bus number, and the reference model expected
       the new one, so ``test_stale_core_reset`` failed at seeds 1, 3 and 6.
     - minor
     - The model accepts the old or the new bus number while the write's
       completion has not left port 0, as the interface specification
       allows. The RTL is unchanged.
     - ``test_stale_link`` at seeds 1 to 7; model self-checks.
   * - LR-01
     - Link Disable with the lists empty and a link layer that drops
       ``link_up`` 50 cycles after ``link_enable`` falls: the flush bound of
       the interface specification ended the flush within 6 cycles, but the
       flush waits for the raw ``link_up`` to fall.
     - minor
     - The bound of section 5.2 includes the fall of the raw ``link_up``.
     - ``test_stale_link_disable``.
   * - LR-02
     - Read with ``link_up`` standing for the usable link, the sentences on
       the link layer's own duties (``link_up`` may rise only while
       ``link_enable`` is high, the flush ends once ``link_up`` has fallen,
       InitFC reported while ``link_up`` is low) no longer said what the input
       must do.
     - minor
     - Those sentences name the raw ``link_up``.
     - Reading of the interface specification; no test.
   * - LR-03
     - ``updfc_req`` and ``hot_reset`` come from flops, so they can still be
       high in the first cycle in which ``i_rst_n`` is low, where the
       specification said they are low while ``i_rst_n`` is low.
     - minor
     - The specification gives them low from the first clock edge at which
       ``i_rst_n`` is sampled low. The RTL is unchanged.
     - ``test_reset`` (reset outputs checked from that edge) and the strict
       port checks of ``test_stale_link``.
   * - FR-01
     - Design specification section 13.4 still said that ``csw_fc`` judges
       growth from ``i_cr_hdr`` in the cycle it arrives, against sections
       5.2 and 10.
     - minor
     - Section 13.4 gives the layout of the changed RTL.
     - Reading of the design specification; ``make pnr-fc``.
   * - FR-02
     - The README's known issue still gave the unregistered growth
       judgement as the cause of the ``csw_fc`` layout miss.
     - minor
     - The known issue is removed, and the layout results give the rerun.
     - Reading of the README.
   * - FR-03
     - Section 10 and the flop figures predated the 48 count flops and the
       per-port stage flops, and the register table counts the received
       count's bit 0 beside the receive idle's bit, which synthesis merges.
     - minor
     - The figures are measured again (``make size``, ``make synth``), and
       the register table notes the shared bit.
     - ``make size``, ``make synth``.
   * - FR-04
     - The interface specification gave a growth deadline of 288 cycles,
       while the judgement sees every count reached within 280 cycles (224
       after a raise) and only may see one reached up to 288 (232), so a
       test written from it could expect growth that need not come.
     - minor
     - Section 4.1 of the interface specification gives both bounds.
     - Reading of the interface specification; ``test_fc_edges``.
   * - FR-05
     - Section 10 of the design specification stated the registered counts
       twice.
     - minor
     - One sentence is kept.
     - Reading of the design specification.
