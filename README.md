# Clarkia-PSW

Clarkia-PSW is a five-port PCI Express switch core for ASAP7 at 600 MHz. Port 0
is the upstream port (Gen5 x4 on a 256-bit TLP stream) and ports 1 to 4 are the
downstream ports (Gen4 x4 on 128-bit streams). Every TLP is received whole into
a shared 32 KiB TLP store, decided, queued per egress port and class with
PCI Express ordering, and sent when the link partner has credits. Each virtual
bridge has its own Type 1 configuration space. The data link layers and their
clock crossings lie outside the core.

## 1. Block Diagram

The data path and the control paths between the units are shown below.

```
 RX stream --> csw_ingress[p] --cell writes--> csw_store <--cell reads-- csw_egress[e] --> TX stream
                  |  |  +--enqueue--> csw_queue --heads, eligibility--> csw_egress[e]
                  |  +--configuration request--> csw_cfg --completion--> csw_err (local writer)
                  +--local messages--> csw_svc --generated messages--> csw_err --> csw_store, csw_queue
 csw_store --occupancy--> csw_fc --UpdateFC, credit limits--> link layer
 link layer --partner InitFC/UpdateFC--> csw_fc --credits available--> csw_egress
 csw_cfg --windows, bus numbers, enables--> csw_ingress[0..4]
```

## 2. Features

## 3. Build and Test

The checks run from the repository root. Each command below exits non-zero on
any failure.

```
make lint
make test
make elab
make test BUILD="-GHOTPLUG_EN=0 -GINTX_EN=0"
make test TESTS=test_rc_enum SEED=11
make mutants
make model
```

`make lint` runs Verilator with `-Wall` and slang on the default build and on
the minimum build (`HOTPLUG_EN=0`, `INTX_EN=0`). Every waiver is in
`syn/lint_waivers.vlt` with its reason. `make test` runs every unit and
top-level test through pytest. `BUILD` passes parameters to the Verilator
build, `TESTS` selects tests by name and `SEED` fixes the random seed.
`make elab` reads both builds into Yosys with the behavioural RAM model and
fails on any latch, combinational loop, undriven or multiply driven net, or
initial value. `make mutants` applies the planted faults of
`mutants/mutants.tsv` for the units listed in `mutants/enabled.txt`, each to
its own copy of `rtl/`, and fails unless its test kills every one. A build
error or a wall-clock time-out does not count as a kill. `make model` runs
the ordering models under `model/` and is not part of CI.

CI runs `.ci/run`, which installs the Python packages of
`dv/requirements.txt` and runs `make lint test elab mutants`.

The tools used are listed in the following table.

| Tool                | Version  | Used by                 |
|---------------------|----------|-------------------------|
| Verilator           | 5.052    | lint, test, mutants     |
| slang               | 11.0     | lint, elab              |
| Yosys with slang    | 0.69     | elab                    |
| Python              | 3.11     | test, mutants           |
| cocotb              | 2.1      | test, mutants           |
| cocotbext-pcie      | 0.2.16   | test, mutants           |
| pytest              | 9        | test, mutants           |
| rumur               | packaged | model                   |

## 4. Measured Results

## 5. Known Issues
