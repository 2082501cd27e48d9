# Clarkia-PSW

Clarkia-PSW is a five-port PCI Express switch core for ASAP7 at 600 MHz. Port 0
is the upstream port (Gen5 x4 on a 256-bit TLP stream) and ports 1 to 4 are the
downstream ports (Gen4 x4 on 128-bit streams). Every TLP is received whole into
a shared 32 KiB TLP store, decided, queued per egress port and class with
PCI Express ordering, and sent when the link partner has credits. Each virtual
bridge has its own Type 1 configuration space. The port services add hot-plug
slots, INTx virtual wires, power management messages and the broadcast of
messages from the root complex. The data link layers and their clock crossings
lie outside the core.

## 1. Block Diagram

The data path and the control paths between the units are shown below.

```
 RX stream --> csw_ingress[p] --cell writes--> csw_store <--cell reads-- csw_egress[e] --> TX stream
                  |  |                             ^                        ^
                  |  +--enqueue--> csw_queue ------+--heads, eligibility----+
                  +--configuration request--> csw_cfg --completion--> csw_err (local writer)
                  |                               ^  slot registers       ^     |--> csw_store, csw_queue
                  +--local message events--> csw_svc --generated messages-+
 slot pins <--> csw_svc
 csw_fc --credit limits, UpdateFC--> link layer --partner InitFC/UpdateFC--> csw_fc --> csw_egress
 csw_cfg --windows, bus numbers, enables--> csw_ingress[0..4]
```

## 2. Features

The following is built and tested.

- Five ports: port 0 on a 256-bit TLP stream, ports 1 to 4 on 128-bit
  streams, each with valid/ready, dword enables, start and end markers,
  credit limits with UpdateFC request and acknowledge, partner InitFC and
  UpdateFC input, link-up, link-enable and (ports 1 to 4) hot-reset request.
- Store-and-forward through a shared store of 1024 cells of 32 bytes in four
  banks, with a two-ahead link RAM so a chain is read at one cell per cycle.
  Ports 1 and 2 share one bank write slot and one read slot, and so do ports
  3 and 4. A bank's macro output goes through the bank-to-slot multiplexer
  straight into the reader's own storage, so the store holds no read data,
  and the egress head frees share the discard engine's reader slot. Free cells are kept on a free list per bank in a RAM macro, handed
  out from a counter after reset, so the store needs no initialization.
  Cells are reserved for each class's whole credit window, so a TLP received
  within credits always finds its cells.
- Pipelined ingress decode with one TLP per stage, one decoder for port 0 and
  one shared by each pair of downstream ports: malformed checks, receiver
  overflow, address routing with a per-TLP configuration snapshot and a
  two-stage 64-bit window compare, inverse decode, peer to peer, ID routing of
  completions, Type 1 to Type 0 conversion, UR completions for unsupported
  non-posted requests, and the configuration write barrier.
- Ordering queues per egress port and class with posted stamps, Relaxed
  Ordering for completions and posted bypass, with one arbitrated enqueue per
  cycle and whole head descriptors in flops, model-checked (`make model`).
- Flow control with serialized credit returns (each returner holds its
  return until it is taken, so none is lost), windows reserved at
  min(R(H, D), 17H) cells, and credit growth judged from the limit the
  partner has heard of, shared evenly among the stalled classes, taken back
  from a class above its share, and given at once to a class that has spent
  its window, so one endpoint or four writing upstream reach the link rate.
- Egress with weighted round robin over the classes, a credit check before
  launch, two skid cells paced from the cycle after each read grant,
  256-to-128 conversion and no gap between TLPs.
- The configuration space of the five virtual bridges: Type 1 headers with
  bus number capture, windows, Command and Bridge Control, the PCI Power
  Management capability (D0 and D3hot, with a bridge in D3hot refusing to
  forward requests), the PCI Express capability of an upstream or downstream
  switch port (device, link and second-generation registers, Max_Payload_Size
  applied to the ingress check, link status, Link Disable), and a
  vendor-specific extended capability holding each bridge's drop and UR
  counters. Secondary Bus Reset drives the hot-reset request of the ports
  below. `include/csw_regs.h` lists every register and field for software.
  cocotbext-pcie's `rc.enumerate()` finds the switch and the four endpoints
  (`test_rc_enum`).
- Error containment: UR completions for unroutable non-posted requests,
  unroutable posted requests and completions dropped and counted, poisoned
  TLPs forwarded with the bridges' status bits, malformed TLPs and receiver
  overflows dropped and counted, ERR_COR, ERR_NONFATAL and ERR_FATAL sent by
  the detecting bridge under the reporting enables, and ERR_ messages from the
  downstream ports forwarded under the SERR# enables.
- Link-down flush of ports 1 to 4: queued posted TLPs and completions are
  dropped and counted, each queued non-posted request is answered by one UR
  completion ordered behind the earlier posted TLPs of the flushed port, and
  link-enable stays low until every TLP of the old link has left, so the new
  link starts from InitFC alone. The upstream link going down resets the core
  except the sticky registers and requests a hot reset of ports 1 to 4. A
  `link_up` still high after a reset belongs to the old link and is ignored
  until the link layer has dropped it, and Link Disable closes the port's
  streams in the cycle `link_enable` falls.
- Port services (`csw_svc`): with `HOTPLUG_EN=1`, the slot capability,
  control and status registers of the four downstream bridges, synchronized
  slot inputs (attention button, presence detect, MRL sensor, power fault),
  slot outputs (power controller, attention and power indicators), Command
  Completed, Data Link Layer State Changed, slot events raising the bridge's
  own INTA, and Set_Slot_Power_Limit sent at link-up. With `INTX_EN=1`,
  Assert_INTx and Deassert_INTx from ports 1 to 4 and the bridges' own
  interrupts kept as virtual wires, swizzled by device number, ORed and sent
  upstream on each change, behind the posted writes that preceded them. In
  every build: broadcast messages from the root complex (PME_Turn_Off,
  vendor-defined with and without data) copied by ingress 0 to every
  downstream port with link up from a 51-cell replication reserve and
  ordered as posted TLPs of port 0, PME_TO_Ack gathered into one, PM_PME
  forwarded, and Set_Slot_Power_Limit captured by the upstream bridge. The
  minimum build (`HOTPLUG_EN=0 INTX_EN=0`) keeps only the power management
  part of `csw_svc` (75 cells).

The interface specification (`doc/interface.rst`) gives every port, the
stream and flow-control contracts, reset and link-down behaviour, routing and
the ordering table. The design specification (`doc/design.rst`) describes the
units. The verification plan (`doc/verification.rst`), the design review
record (`doc/design_review.rst`) and the ordering model report
(`doc/ordering_model.rst`) complete the documents.

## 3. Build and Test

The checks run from the repository root. Each command below exits non-zero on
any failure.

```
make lint
make test
make elab
make test BUILD="-GHOTPLUG_EN=0 -GINTX_EN=0"
make test TESTS=test_rc_enum SEED=11
make coverage
make formal
make mutants
make model
make size
make synth
make pnr
make gate-reset
make gate-test
```

`make lint` runs Verilator with `-Wall` and slang on the default build and on
the minimum build (`HOTPLUG_EN=0`, `INTX_EN=0`), compiles the register
header with gcc, and checks every RTL file with `verible-verilog-format
--verify` and the flags of `syn/verible.flags`, failing on any file that
differs or does not parse. Every waiver is in `syn/lint_waivers.vlt` or
beside its line, with its reason.

`make test` runs every top-level test through pytest and, beside them, the
unit testbenches and the reference model's self-checks. `BUILD` passes
parameters to the Verilator build, `TESTS` selects top-level cocotb tests or
modules by name (the unit testbenches are then left out) and `SEED` fixes the
random seed (default 1). A test case listed in `dv/known_failures.txt` still
runs, and its failure is reported as an expected failure (pytest's xfailed)
with its reason; each is a known issue below. `make test-minimum` runs, on the
minimum build, the top-level modules whose behaviour depends on the build
(`test_cfg_space`, `test_hotplug`, `test_intx`, `test_rc_enum`).

`make elab` reads both builds into Yosys with the behavioural RAM model and
fails on any latch, combinational loop, undriven or multiply driven net, or
initial value.

`make coverage` runs `make test` and `make test-minimum` with Verilator line,
branch and cover-point coverage (`COVERAGE=1`), merges the data and prints
line and branch figures per unit. It fails below 90% of lines or branches,
on a cover point of `dv/cover/csw_cover.sv` never hit, on missing data and on
a failing test, so it also serves as the test run of both builds. Every
exclusion is listed with its reason in `dv/coverage/exclusions.txt`.

`make formal` runs the SymbiYosys proofs of `formal/` (store cell
conservation, queue ordering and posted progress at two ports) and fails on
any result other than a pass. `make mutants` applies the deliberate test bugs
of `mutants/mutants.tsv` for the units listed in `mutants/enabled.txt`, each
to its own copy of `rtl/`, and fails unless its test kills every one, apart
from at most two rows proved equivalent or waived with their reason in
`mutants/waived.tsv`. A build error or a wall-clock time-out does not count
as a kill.

`make model` runs the ordering models under `model/`, needs Debian's `rumur`
package (`apt-get install rumur`), and is not part of CI. `make size` prints
the hierarchical cell and flop count of every unit for both builds (Yosys
generic cells, macros as black boxes). `make synth` runs
OpenROAD-flow-scripts on ASAP7 at 600 MHz (`syn/config.mk`,
`syn/constraints.sdc`) through the floorplan stage for both builds, with all
payload in fakeram7 macros, and prints the standard cell count, the macro
list and the worst setup slack at the slow corner. `make pnr` lays out every
unit of the default build alone from the same config and SDC (section 4).
`make gate-reset` and `make gate-test` simulate the synthesized netlist of the
default build in Icarus Verilog with the platform's cell models and the macro
models of `dv/gate/`. `make size`, `make synth`, `make pnr` and the gate-level
targets need `FLOW_HOME` and are not part of CI.

CI runs `.ci/run`, which installs the Python packages of
`dv/requirements.txt` and runs `make lint elab coverage formal mutants`.

The tools used are listed in the following table.

| Tool                      | Version  | Used by                                 |
|---------------------------|----------|-----------------------------------------|
| Verilator                 | 5.052    | lint, test, coverage, mutants           |
| slang                     | 11.0     | lint, elab                              |
| Yosys with slang          | 0.69     | elab, formal, size                      |
| SymbiYosys                | 0.68     | formal, mutants (equivalence)           |
| Python                    | 3.11     | test, coverage, mutants, gate-level     |
| cocotb                    | 2.1      | test, coverage, mutants, gate-level     |
| cocotbext-pcie            | 0.2.16   | test, coverage, mutants                 |
| pytest                    | 9        | test, coverage, mutants                 |
| gcc                       | 12       | lint (register header)                  |
| Verible                   | head, built 2026-06 | lint (format)                |
| OpenROAD-flow-scripts     | 26Q2     | synth, pnr, gate-level netlist          |
| Icarus Verilog            | 13.0     | gate-level                              |
| rumur                     | packaged | model                                   |

## 4. Measured Results

The figures below are printed by the make target named beside them. The
test figures are from seed 1.

| Figure                                                   | Target        | Measured                 | Make target   |
|----------------------------------------------------------|---------------|--------------------------|---------------|
| 256-byte writes at 126 Gb/s over four ports, credit stalls of port 0 in 50,000 cycles | 0 | 0 | `make test` |
| Same run, rate accepted by port 0                        | 124.7 Gb/s    | 126.0 Gb/s               | `make test`   |
| Same, after 29 one-dword writes from port 0 to the downstream ports filled its posted window before the 256-byte stream | 0 stalls | 0 stalls, 126.0 Gb/s | `make test` |
| Idle latency, last ingress beat to first egress beat     | 10 cycles     | 8 cycles (posted and peer paths, both directions, one and many beats, pairs included), 9 cycles (read and completion paths) | `make test` |
| Completions of 512-byte reads from four endpoints, share of the upstream receive rate | 95% | 99.8% | `make test` |
| Same after 10,000 cycles of writes from ports 1 to 3     | 95%           | 99.9%                    | `make test`   |
| One class of one port starved for 20,000 cycles (posted of port 1, non-posted of port 2, completions of port 3, completions of port 0), other classes keep moving, apart from entries held behind a waiting list head (interface specification, section 7) | every case | all four cases | `make test` |
| One endpoint writing 512-byte posted writes upstream, share of its link | 95% | 100% (62.1 Gb/s) | `make test` |
| Four endpoints writing upstream together, share of the upstream link | 95% | 99.6% (123.6 Gb/s) | `make test` |
| Same run, each port's share of an equal split            | 80%           | 99.7% to 100.1%          | `make test`   |
| Port 0 writing to both ports of one pair at 95% of each link, share delivered | 95% | 99.8% to 100.1% (both pairs), 0 stalls of port 0 | `make test` |
| Port 0 writing 126 Gb/s to both ports of one pair, posted credit stalls of port 0 in 30,000 cycles | 0 | 0 at seed 1 (also with unroutable writes mixed in), 6 and 18 at seeds 2 and 4 before the latest fixes (not rerun) | `make test` |
| Spent downstream window, cycles to an UpdateFC with a grown limit | 1,500 | 9 (posted), 10 (completion), 11 (after a 5,000-cycle hold) | `make test` |
| Both ports of a pair offering their whole windows at once, TLPs taken per cycle | 0.9 | 1.05 | `make test` |
| Both ports of a pair offering one-beat TLPs for 5,000 cycles, TLPs taken per cycle | 0.9 | 0.056 (writes), 0.032 (reads), listed known failures | `make test` |
| Mutants killed                                            | 30, at most 2 waived | 28 of 30 killed, 1 proved equivalent (M06), 1 waived (M52) | `make mutants` |
| Line and branch coverage of both builds' tests, RTL as a whole | 90% each | 100% of 2,811 lines and 1,038 branches after 104 line and 26 branch points excluded with reasons | `make coverage` |
| Cover points of the verification plan hit                 | every one     | 63 of 63                 | `make coverage` |
| Store cell conservation and exclusive ownership, 2 ports, 4 cells | proved | proved without a bound (abc pdr); 8 cells bounded at 14 cycles | `make formal` |
| Queue ordering, 2 ports, 4 cells                          | proved        | bounded at 9 cycles (see known issues) | `make formal` |
| Posted progress, egress of port 0 and port 1              | proved within a bound | a waiting posted head launches by the fourth cycle with launch room, proved without a bound | `make formal` |
| Random traffic, seeds 1 to 22 per build                   | pass          | on the final RTL seeds 1 to 7 of the default build pass and seed 12 stops at time 0 (see known issues); seeds 8 to 22 and the minimum build were not rerun | `make test TESTS=test_random SEED=n` |
| Ordering message model                                    | pass          | pass, 2,800,318 states (not rerun after the latest RTL changes) | `make model` |
| Ordering pipeline model                                   | pass          | pass, 1,455,186 states (not rerun after the latest RTL changes) | `make model` |
| Cells per unit, hierarchical count, default build         | under 45,000 in all | 73,064 (table below) | `make size` |
| Same, minimum build                                       | 15% below default | 71,636 (2.0% smaller), 16,857 flops | `make size` |
| Flops, default build                                      | 14,000        | 17,060                   | `make size`   |
| Standard cells, default build, payload in 4 fakeram7_256x256 and 16 fakeram7_256x32 | under 45,000 | 118,894 | `make synth` |
| Standard cells, minimum build                             | 15% below default | 116,659 (1.9% smaller) | `make synth` |
| Worst setup slack at the slow corner after floorplan, 600 MHz, default build | 0 ps or more | +212 ps | `make synth` |
| Same, minimum build                                       | 0 ps or more  | +253 ps                  | `make synth`  |
| Layout of every unit alone at 600 MHz: all nets routed, no router DRC violation, no negative setup or hold slack at WC and BC | every unit | 10 of 11 pass; `csw_store` misses setup by 72 ps after global routing (layout table below) | `make pnr` |
| Synthesized netlist from X in Icarus, control outputs known after reset | every output | 76 of 76 known in the 2,000 cycles after reset | `make gate-reset` |
| Synthesized netlist, posted writes end to end on all five ports with the scoreboards | pass | pass, 649 TLPs in 15,139 cycles | `make gate-test` |

The hierarchical count of `make size` per unit is listed in the following
table against the unit's share of the area target (design specification,
section 10). The minimum build differs in `csw_svc` (75 cells, 24 flops) and
`csw_cfg` (4,330 cells, 1,225 flops).

| Unit          | Share   | Cells  | Flops  |
|---------------|---------|--------|--------|
| `csw_ingress` | 10,000  | 27,061 | 6,971  |
| `csw_store`   | 10,000  | 12,204 | 624    |
| `csw_egress`  | 7,500   | 10,885 | 4,406  |
| `csw_queue`   | 4,000   | 6,714  | 1,864  |
| `csw_fc`      | 3,000   | 7,924  | 1,361  |
| `csw_cfg`     | 5,500   | 4,605  | 1,261  |
| `csw_err`     | 1,500   | 2,321  | 372    |
| `csw_rst`     | -       | 52     | 10     |
| `csw_svc`     | 2,500   | 1,228  | 191    |
| Top glue      | -       | 70     | 0      |
| Total         | 45,000  | 73,064 | 17,060 |

The default build maps to about 119,000 ASAP7 cells, more than one machine
here can route (60,000 cells take about 18 GB), so `make pnr` lays out every
unit of the default build alone, each distinct parameter set once, with its
macros, from `syn/config.mk` and `syn/constraints.sdc`. Every port of a unit
has 30% of the period as input delay and 30% as output delay, referenced to
the clock at a flop of the unit. The minimum build's units, which are subsets
of these, were not laid out, and neither were the wiring, floorplan and clock
tree of `csw_top` (design specification, section 13). The results are listed
in the following table, with setup slack at WC and hold slack at the corner
named.

| Target             | Cells  | Macros | Setup    | Hold         | DRC, unrouted | Result |
|--------------------|--------|--------|----------|--------------|---------------|--------|
| `pnr-rst`          | 101    | 0      | +534.8 ps | +11.3 ps BC | 0, 0          | pass   |
| `pnr-svc`          | 1,693  | 0      | +452.3 ps | +5.2 ps BC  | 0, 0          | pass   |
| `pnr-err`          | 4,508  | 0      | +258.0 ps | +0.0 ps WC  | 0, 0          | pass   |
| `pnr-cfg`          | 10,787 | 0      | +135.9 ps | +9.3 ps BC  | 0, 0          | pass   |
| `pnr-fc`           | 11,629 | 0      | +87.6 ps  | +1.3 ps BC  | 0, 0          | pass   |
| `pnr-queue`        | 16,245 | 8      | +74.3 ps  | +1.7 ps BC  | 0, 0          | pass   |
| `pnr-store`        | 20,601 | 12     | -72.2 ps  | +17.6 ps BC | not reached   | fail, setup after global routing |
| `pnr-egress_up`    | 5,577  | 0      | +105.8 ps | +8.3 ps BC  | 0, 0          | pass   |
| `pnr-egress_dn`    | 5,699  | 0      | +57.2 ps  | +5.4 ps BC  | 0, 0          | pass   |
| `pnr-ingress_up`   | 12,872 | 0      | +56.3 ps  | +3.8 ps BC  | 0, 0          | pass   |
| `pnr-ingress_pair` | 19,229 | 0      | +59.1 ps  | +14.6 ps BC | 0, 0          | pass   |

Every row is from the RTL of this release, each unit laid out alone with
`make pnr-<unit>` on a clean checkout whose RTL of that unit is the
release's (design specification, section 13.4). Plain `make pnr` lays out
the units one after another, goes on past a failed unit and fails at the end
naming it; it was not run end to end on the final commit.

`.ci/run` on a clean clone of the final RTL with an empty HOME took 36
minutes on 8 cores shared with a layout, a synthesis and gate-level and
random-traffic simulations (lint 19 s, elab 14 s, coverage 1,149 s, formal
369 s, mutants 607 s). The coverage step is led by the unit testbenches,
which run one after another beside the top-level pool (15 minutes). A
machine with 2 cores was not measured.

## 5. Known Issues

Each line is an open item and its reason. No known issue is a data
corruption or a hang.

- `make pnr` fails for `csw_store`: setup -72.2 ps at WC after global routing, because its grants depend on requests of the same cycle through the bank scheduler and must fit the 667 ps between the 30% port delays. The scheduler restructure (proved equal to the previous one), the late-pop free lists and the pin constraints took it from -147 ps after floorplan to -7 ps, but not to 0 after placement; serving the head frees from registers gained nothing and was taken back. Closing it needs grants from flops with requests presented a cycle ahead, a change of the store's interface and of the ingress, egress and local writer, not made (design specification, section 13.4).
- `csw_store`'s detailed routing needs about 15 GB and over an hour. On the final RTL its first pass ended with 12,134 violations after about 33 minutes, and the run was still in its second pass after an hour, so whether it ends clean is not known.
- Store of 32 KiB, not 16 KiB: the two throughput targets need about 760 cells of 32 bytes over the 240-cycle credit loop (design review record, DR-12).
- Area: 73,064 cells (`make size`) and 118,894 standard cells (`make synth`) against 45,000, because three full-width window decoders, the cell buffers the link rates need, two skid cells per egress and 40-bit partner counters exceed their shares (design specification, section 10).
- Flops: 17,060 against the release budget of 14,000 (`make size`), for the same reasons; pooling each pair's cell buffers and slot tables (about 1,400 flops) is the largest lever left.
- Minimum build 2.0% smaller (`make size`) and 1.9% (`make synth`) against 15%, because the hot-plug and INTx logic it removes is only about 1,400 cells (DR-13).
- Both ports of a pair offering one-beat TLPs back to back are taken at 0.056 writes or 0.032 reads per cycle against 0.9 (`test_pair_rate_*`, listed failures), because the downstream credit windows over the credit loop set the rate.
- Port 0 writing at full rate to both ports of one pair stalls for posted credits for 6 and 18 cycles in 30,000 at seeds 2 and 4 (0 at seed 1), because gaps inside TLPs on the pair lengthen the credit loop.
- A broadcast waiting for the replication reserve holds port 0 while a port holding an earlier copy withholds posted credits, because copies are ordered as posted TLPs of port 0 (interface specification, section 11.6).
- Credit growth meets its deadline for link loops up to about 280 cycles, and completion steps grown for reads that have ended are never taken back, because reclaim needs returns (design specification, section 12).
- A request from port k to a window outside the upstream bridge's windows leaves upstream instead of getting UR, because port k does not compare its own bridge's windows (interface specification, section 6.1).
- AtomicOps are routed as memory requests although Device Capabilities 2 reports no AtomicOp routing, because the capability fields were left at zero; the random traffic holds none.
- Completions made by the switch keep the whole 10-bit tag, but Device Capabilities 2 does not report 10-Bit Tag Completer Supported, for the same reason.
- A TLP with a reserved Fmt or Type encoding, prefixed or not, consumes and returns no credits, because it has no class; a partner that counted credits for it loses them until its link restarts (interface specification, section 6.3).
- A locked memory read (MRdLk) is answered with a UR completion of type Cpl, not CplLk, and a configuration write completion carries Byte Count 0 as cocotbext-pcie's completers do, where the base specification gives 4; neither was changed.
- A UR completion made by ingress 0, or one of a flush sent to port 0, can pass a message that the switch queued on port 0 before it, because only configuration completions are ordered behind the switch's own messages (interface specification, section 7).
- The flush drains about one TLP per two to three cycles and writes each UR completion in at least three cycles, because one local writer serves it; no rate is specified.
- At `SEED=12` and `SEED=20` every top-level module stops at time 0, because an assertion is evaluated on Verilator's random initial state before the testbench drives any input; on the final RTL seed 12 still stops there (on `a_restart_rx_idle`) and seeds 1 to 7 of `test_random` pass; the other seeds passed on earlier RTL and were not rerun.
- Mutant M52 (reset value of the queue's read starvation flag) is waived, not proved equivalent, because no list can have a read pending in the first cycle after reset (`mutants/waived.tsv`).
- The queue ordering proof is bounded at depth 9, and posted progress is proved in cycles with launch room only, because the unbounded ordering proof and the room bound did not converge (verification plan, section 8).
- The store proof at four cells exercises only writer 0 and no list RAM write, and the eight-cell check is bounded at 14 cycles (verification plan, section 8.1).
- The unbounded store proof took 368 s in the clean-clone run of the final RTL and 520 to 640 s on the previous one, and ran past 600 s on a loaded machine, because `abc pdr` gives up on single properties by wall-clock time and starts again; its timeout is 1,800 s.
- The ordering models were not rerun after the read-path, queue split and reset changes; the pipeline model predates the queue's stamp stage (ordering model report).
- `rtl/csw_ingress_port.sv` holds about 750 lines of logic, above the 600-line split, because the port's intake, credits, TLP tracking and slot table share registers closely.
- Verible wraps many assertions at the brackets of `$past` and `$stable`, which reads worse than hand layout; its output stands because `make lint` checks it.
