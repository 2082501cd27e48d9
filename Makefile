# =============================================================================
# Makefile : lint, test and elaboration of Clarkia-PSW
# =============================================================================

SHELL          := bash
.SHELLFLAGS    := -euo pipefail -c
.DEFAULT_GOAL  := help

# =============================================================================
# Settings
# =============================================================================

TOP            := csw_top
FILE_LIST      := rtl/csw.f
WAIVERS        := syn/lint_waivers.vlt
REGS_HEADER    := include/csw_regs.h
FLOW_DIR       := build/flow

# Shipped builds
BUILDS         := default minimum
PARAMS_default :=
PARAMS_minimum := -GHOTPLUG_EN=0 -GINTX_EN=0

# Test selection, passed to the testbench through the environment
BUILD          ?=
TESTS          ?=
SEED           ?=

# Sources under test, a copy for mutants
CSW_RTL_DIR    ?= $(CURDIR)/rtl

# A cast to the same width at the default size changes width at the small
# formal sizes, so slang's useless-cast warning is off.
VERILATOR_LINT := verilator --lint-only --quiet -Wall --top-module $(TOP)
SLANG_LINT     := slang -q --top $(TOP) -Wextra -Wno-useless-cast -Werror
SLANG_DRIVERS  := slang -q --top $(TOP) -DSYNTHESIS \
                  -Werror=unassigned-variable -Werror=undriven-port -Werror=inferred-latch
HEADER_LINT    := gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c
FORMAT         := verible-verilog-format --flagfile=$(CURDIR)/syn/verible.flags

LINT_TARGETS   := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS   := $(addprefix elab-,$(BUILDS))

.PHONY: help lint lint-regs lint-format test test-minimum elab model mutants clean $(LINT_TARGETS) $(ELAB_TARGETS)

help:
	@echo "targets: lint test test-minimum elab coverage formal mutants model size synth pnr gate-reset gate-test clean"
	@echo "test options: BUILD=\"-GHOTPLUG_EN=0 -GINTX_EN=0\" TESTS=<name>[,<name>] SEED=<n> COVERAGE=1"

# =============================================================================
# Lint
# =============================================================================

lint: $(LINT_TARGETS) lint-regs lint-format

$(LINT_TARGETS): lint-%:
	$(VERILATOR_LINT) $(PARAMS_$*) $(WAIVERS) -F $(FILE_LIST)
	$(SLANG_LINT) $(PARAMS_$*) -F $(FILE_LIST)
	@echo "lint $*: clean"

# The register header is compiled alone, so it must stand without includes
lint-regs:
	$(HEADER_LINT) $(REGS_HEADER)
	@echo "lint regs: clean"

# Verible exits 0 on a file it cannot parse when run with --verify, so every
# file is formatted once without it to catch parse errors
lint-format:
	@command -v verible-verilog-format >/dev/null \
	  || { echo "lint format: verible-verilog-format is not on PATH"; exit 1; }
	@failed=0; \
	for file in $$(sed 's://.*::' $(FILE_LIST) | awk 'NF { print "$(dir $(FILE_LIST))" $$1 }'); do \
	  if ! $(FORMAT) $$file >/dev/null; then \
	    echo "lint format: $$file does not parse"; failed=1; \
	  elif ! $(FORMAT) --verify $$file 2>/dev/null; then \
	    echo "lint format: $$file differs from verible-verilog-format"; failed=1; \
	  fi; \
	done; \
	test $$failed = 0
	@echo "lint format: clean"

# =============================================================================
# Simulation
# =============================================================================

# pytest exits 5 when it collects nothing, which fails the target as intended.
# An empty parametrized list would only be skipped, so it is made an error.
PYTEST         := PYTHONDONTWRITEBYTECODE=1 python3 -m pytest -q -p no:cacheprovider \
                  -o empty_parameter_set_mark=fail_at_collect
UNIT_LOG       := build/unit-tests.log

# The unit testbenches and the model's self-checks run one after another, so
# they run beside the top-level pool instead of after it. TESTS selects
# top-level tests only, and then the unit testbenches are left out.
test:
	@mkdir -p build
	@status=0; units=; \
	if [ -z "$(TESTS)" ]; then \
	  BUILD="$(BUILD)" SEED="$(SEED)" CSW_RTL_DIR="$(CSW_RTL_DIR)" \
	  $(PYTEST) dv --ignore=dv/test_top.py >$(UNIT_LOG) 2>&1 & units=$$!; \
	fi; \
	BUILD="$(BUILD)" TESTS="$(TESTS)" SEED="$(SEED)" CSW_RTL_DIR="$(CSW_RTL_DIR)" \
	$(PYTEST) dv/test_top.py || status=1; \
	if [ -n "$$units" ]; then \
	  wait $$units || status=1; \
	  echo "unit testbenches and model self-checks:"; cat $(UNIT_LOG); \
	fi; \
	exit $$status

# The minimum build differs from the default only in the slot registers and
# outputs, INTx and the capability and interrupt fields that report them, so
# only the top-level modules that check those run on it. The unit tests cover
# every build already and are not run again.
MINIMUM_TESTS  := test_cfg_space test_hotplug test_intx test_rc_enum

test-minimum:
	BUILD="$(PARAMS_minimum)" TESTS="$(MINIMUM_TESTS)" SEED="$(SEED)" CSW_RTL_DIR="$(CSW_RTL_DIR)" \
	$(PYTEST) dv/test_top.py

# =============================================================================
# Coverage
# =============================================================================

# COVERAGE=1 builds and runs every test with line, branch and cover-point
# coverage; the data of each module lands beside its results file.
COVERAGE       ?=
COV_DIR        := build/coverage
COV_MIN        := 90
COV_DATA       := $(wildcard build/sim-*/coverage/*.dat build/unit-coverage/*/coverage.dat)

# cocotb takes COVERAGE in the environment as a request for Python coverage
# of the testbench, so the make variable is passed on under another name.
unexport COVERAGE
ifneq ($(COVERAGE),)
export CSW_COVERAGE := 1
endif

.PHONY: coverage coverage-clean coverage-report

# Both shipped builds run as test and test-minimum define them, so CI can run
# this target in place of those two. The report runs even when a test fails.
coverage: coverage-clean
	@status=0; \
	$(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory test-minimum COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	test $$status = 0 || { echo "coverage: failed"; exit 1; }

# Data and results of earlier coverage runs would be merged with this one
coverage-clean:
	rm -rf $(COV_DIR)
	rm -f build/sim-*/coverage/*.dat build/unit-coverage/*/coverage.dat build/unit-coverage/*/results.xml
	for dir in build/sim-*/coverage; do [ -d "$$dir" ] && rm -f "$${dir%/coverage}"/*.results.xml; done; true

coverage-report:
	@mkdir -p $(COV_DIR)
	@test -n "$(COV_DATA)" || { echo "coverage: no coverage data, run make coverage"; exit 1; }
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA)
	@verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat
	@python3 dv/coverage/report.py --rtl $(CSW_RTL_DIR) --min $(COV_MIN) \
	  --exclusions dv/coverage/exclusions.txt --merged $(COV_DIR)/merged.dat $(COV_DATA)

# =============================================================================
# Elaboration
# =============================================================================

elab: $(ELAB_TARGETS)

# slang finds undriven variables and ports before Yosys sees the netlist,
# because read_slang ties every undriven bit to x and Yosys then counts it
# as driven.
$(ELAB_TARGETS): elab-%:
	@mkdir -p $(FLOW_DIR)
	@$(SLANG_DRIVERS) $(PARAMS_$*) -F $(FILE_LIST) \
	  || { echo "elab $*: undriven signal or latch"; exit 1; }
	@TMPDIR=/tmp yosys -q -l $(FLOW_DIR)/elab-$*.log \
	  -p "read_slang -DSYNTHESIS --top $(TOP) $(PARAMS_$*) -F $(FILE_LIST); hierarchy -check -top $(TOP); script syn/elab.ys" \
	  >/dev/null 2>&1 \
	  || { sed -n '/Executing CHECK pass/,/^Found and reported/p;/^ERROR/p' $(FLOW_DIR)/elab-$*.log; \
	       echo "elab $*: failed, log in $(FLOW_DIR)/elab-$*.log"; exit 1; }
	@echo "elab $*: clean, $$(grep -oE '^ +[0-9]+ +cells$$' $(FLOW_DIR)/elab-$*.log | tail -1 | tr -s ' ' | sed 's/^ //')"

# =============================================================================
# Synthesis
# =============================================================================

# OpenROAD flow runs through floorplan, so the slow-corner timing report exists
SYNTH_DIR      := build/synth
SYNTH_CONFIG   := syn/config.mk
SYNTH_TARGETS  := $(addprefix synth-,$(BUILDS))
SIZE_DIR       := build/size
SIZE_TARGETS   := $(addprefix size-,$(BUILDS))

.PHONY: synth size $(SYNTH_TARGETS) $(SIZE_TARGETS)

synth: $(SYNTH_TARGETS)

# Hierarchical count per unit: generic Yosys cells and flops with the macros
# as black boxes, beside the flow's flat count of mapped standard cells
size: $(SIZE_TARGETS)

$(SIZE_TARGETS): size-%:
	@mkdir -p $(SIZE_DIR)
	@TMPDIR=/tmp yosys -q -l $(SIZE_DIR)/$*.log \
	  -p "read_verilog syn/fakeram_stubs.v; read_slang -DSYNTHESIS -DCSW_ASAP7_MACROS --keep-hierarchy --top $(TOP) $(PARAMS_$*) -F $(FILE_LIST); synth -top $(TOP) -noabc; stat" \
	  >/dev/null 2>&1 || { echo "size $*: Yosys failed, log in $(SIZE_DIR)/$*.log"; exit 1; }
	@echo "size $*: hierarchical count of cells and flops"
	@awk -f syn/size.awk $(SIZE_DIR)/$*.log

# TMPDIR is kept short because abc inside Yosys can hang under a long one
$(SYNTH_TARGETS): synth-%: size-%
	@test -n "$(FLOW_HOME)" || { echo "synth $*: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/$*
	cd $(SYNTH_DIR)/$* && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(SYNTH_CONFIG) WORK_HOME=$(CURDIR)/$(SYNTH_DIR)/$* \
	  VERILOG_TOP_PARAMS="$(subst =, ,$(patsubst -G%,%,$(PARAMS_$*)))" \
	  NUM_CORES=$$(nproc) floorplan 2>&1 | tee $(CURDIR)/$(SYNTH_DIR)/$*/flow.log
	@awk '/ cells$$/ && !total { total = $$1 } /fakeram/ { macros += $$1; list = list " " $$1 " " $$3 } \
	  END { print "synth $*: " total - macros " standard cells, macros" list }' \
	  $(SYNTH_DIR)/$*/reports/asap7/$(TOP)/base/synth_stat.txt
	@sed -n 's/^worst slack max /synth $*: worst setup slack at WC after floorplan /p' \
	  $(SYNTH_DIR)/$*/reports/asap7/$(TOP)/base/2_floorplan_final.rpt

# =============================================================================
# Formal
# =============================================================================

# Every formal/*.sby runs once in build/formal, FORMAL_JOBS at a time, and
# anything but PASS fails
FORMAL_JOBS    ?= $(or $(CSW_JOBS),$(shell nproc))

.PHONY: formal

formal:
	FORMAL_JOBS=$(FORMAL_JOBS) bash formal/run.sh

# =============================================================================
# Layout
# =============================================================================

# The default build is too large to route on one machine, so every unit of
# csw_top is laid out alone, one per distinct parameter set, from the same
# config and SDC. Each entry is the module and then its parameters.
PNR_DIR          := build/pnr
PNR_CORES        ?= $(shell nproc)

PNR_rst          := csw_rst
PNR_svc          := csw_svc      HOTPLUG_EN 1 INTX_EN 1
PNR_err          := csw_err
PNR_cfg          := csw_cfg      HOTPLUG_EN 1 INTX_EN 1
PNR_fc           := csw_fc
PNR_queue        := csw_queue
PNR_store        := csw_store
PNR_egress_up    := csw_egress   PORT_ID 0 BEAT_DW 8
PNR_egress_dn    := csw_egress   PORT_ID 1 BEAT_DW 4
PNR_ingress_up   := csw_ingress  PORT_ID 0 MEMBERS 1 BEAT_DW 8
PNR_ingress_pair := csw_ingress  PORT_ID 1 MEMBERS 2 BEAT_DW 4

PNR_UNITS        := rst svc err cfg fc queue store egress_up egress_dn ingress_up ingress_pair
PNR_TARGETS      := $(addprefix pnr-,$(PNR_UNITS))

.PHONY: pnr $(PNR_TARGETS)

# Every unit is laid out even after one fails, one at a time, so that each
# flow gets the machine's cores
pnr:
	@failed=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL in$$failed"; exit 1; fi; \
	echo "pnr: every unit passes"

$(PNR_TARGETS): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr $*: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $*: $(strip $(PNR_$*)), log in $(PNR_DIR)/$*/flow.log"
	@cd $(PNR_DIR)/$* && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(SYNTH_CONFIG) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* \
	  DESIGN_NAME=$(firstword $(PNR_$*)) DESIGN_NICKNAME=csw_$* \
	  VERILOG_TOP_PARAMS="$(wordlist 2,$(words $(PNR_$*)),$(PNR_$*))" \
	  NUM_CORES=$(PNR_CORES) finish >$(CURDIR)/$(PNR_DIR)/$*/flow.log 2>&1 \
	  || { tail -20 $(CURDIR)/$(PNR_DIR)/$*/flow.log; echo "pnr $*: flow failed"; exit 1; }
	@bash syn/pnr_check.sh $(PNR_DIR)/$* csw_$*

# =============================================================================
# Ordering models, outside CI
# =============================================================================

model:
	bash model/run.sh

# =============================================================================
# Mutants
# =============================================================================

mutants:
	bash mutants/run.sh

clean:
	rm -rf build

# =============================================================================
# Gate-level checks, outside CI
# =============================================================================

GATE_DIR       := build/gate
GATE_FLOW      := $(GATE_DIR)/flow
GATE_NETLIST   := $(CURDIR)/$(GATE_FLOW)/results/asap7/$(TOP)/base/1_2_yosys.v

.PHONY: gate-netlist gate-reset gate-test

# Only the Yosys step of the flow runs, on the default build
gate-netlist: $(GATE_NETLIST)

$(GATE_NETLIST): $(FILE_LIST) $(shell sed 's://.*::' $(FILE_LIST) | awk 'NF { print "rtl/" $$1 }') $(SYNTH_CONFIG)
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(GATE_FLOW)
	cd $(GATE_FLOW) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(SYNTH_CONFIG) WORK_HOME=$(CURDIR)/$(GATE_FLOW) \
	  NUM_CORES=2 $@ 2>&1 | tee $(CURDIR)/$(GATE_FLOW)/flow.log

# The netlist starts from X: no flop or macro word is initialized
gate-reset: $(GATE_NETLIST)
	python3 dv/gate/run.py gate_reset --netlist $(GATE_NETLIST) --build $(GATE_DIR)/sim

gate-test: $(GATE_NETLIST)
	python3 dv/gate/run.py gate_posted --netlist $(GATE_NETLIST) --build $(GATE_DIR)/sim --seed $(or $(SEED),1)
