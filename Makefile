# ============================================================================
# Makefile : lint, elaboration, tests, synthesis and layout
# ============================================================================
# Every recipe runs from the repository root. Outputs go to $(BUILD).

BUILD  ?= build
PYTHON ?= python3
TOP    := dsl_top

# Test workers, and C++ compile jobs of each Verilator build
ifeq ($(CI),true)
  JOBS       ?= $(shell nproc)
  BUILD_JOBS ?= 4
else
  JOBS       ?= 2
  BUILD_JOBS ?= 2
endif

SIM_FILELIST := rtl/dsl_top.f
SYN_FILELIST := $(firstword $(wildcard rtl/dsl_top_syn.f) rtl/dsl_top.f)
MACRO_STUBS  := syn/macros_bb.v
WAIVERS      := $(sort $(wildcard rtl/lint/*.vlt))

NUM_CORES ?= $(shell nproc)
FLOW_MAKE  = $(MAKE) -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(NUM_CORES)
UNITS     ?= dsl_ob_axi dsl_ob_trk dsl_tx_pack dsl_tx_rply dsl_rx_chk dsl_rx_unpk \
             dsl_crd dsl_ib_exe dsl_lnk dsl_mgt dsl_csr
FLOP_LIMIT = 85000

# Layout partitions: the units laid out whole (syn/units) and the partitions
# of the five larger units (syn/parts). Both tag classes of dsl_ob_trk are
# instances of dsl_ob_trk_tags and share one layout.
PARTITIONS ?= dsl_tx_rply dsl_mgt dsl_lnk dsl_crd dsl_rx_chk dsl_ob_axi \
              dsl_ob_trk_tags dsl_ob_trk_part_core \
              dsl_ib_exe_part_issue dsl_ib_exe_part_ctx dsl_ib_exe_part_wdata \
              dsl_csr_part_ob dsl_csr_part_ib dsl_csr_part_regs \
              dsl_rx_unpk_part_parse dsl_rx_unpk_part_line_req \
              dsl_rx_unpk_part_line_rsp dsl_rx_unpk_part_mask_mgt \
              dsl_tx_pack_part_ctl dsl_tx_pack_part_line dsl_tx_pack_part_rsp \
              dsl_tx_pack_part_body dsl_tx_pack_part_cont_next \
              dsl_tx_pack_part_cont_rest

# Targets that CI runs, in order. The coverage run is the test run of CI.
CI_TARGETS := lint elab coverage xreset formal mutants

BUILD_ABS = $(abspath $(BUILD))

.PHONY: all ci lint lint-verilator lint-slang elab test coverage xreset formal mutants \
        model synth synth-units synth-parts pnr clean filelists netlist-gate netlist-test \
        netlist-xreset equiv

# Targets run one after another, so their logs stay readable
.NOTPARALLEL:

all: ci

ci: $(CI_TARGETS)

# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------
filelists:
	@for list in $(SIM_FILELIST) $(SYN_FILELIST); do \
	  if [ ! -f $$list ]; then echo "error: file list $$list is missing" >&2; exit 1; fi; \
	done

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# Both shipped builds are linted: simulation, and synthesis with macro stubs.
VERILATOR_LINT = verilator --lint-only -Wall --default-language 1364-2005 --top-module $(TOP) $(WAIVERS)
SLANG_LINT     = slang --std 1364-2005 -Wextra --top $(TOP)

lint: lint-verilator lint-slang

lint-verilator: filelists
	$(VERILATOR_LINT) -f $(SIM_FILELIST)
	$(VERILATOR_LINT) -DSYNTHESIS -f $(SYN_FILELIST) $(MACRO_STUBS)

# slang only warns, so its summary line must show no warning at all
lint-slang: filelists
	@mkdir -p $(BUILD)/lint
	@set -e; \
	for build in sim syn; do \
	  if [ $$build = sim ]; then args="-f $(SIM_FILELIST)"; \
	  else args="-DSYNTHESIS -f $(SYN_FILELIST) $(MACRO_STUBS)"; fi; \
	  log=$(BUILD)/lint/slang_$$build.log; \
	  echo "$(SLANG_LINT) $$args"; \
	  status=0; $(SLANG_LINT) $$args > $$log 2>&1 || status=$$?; \
	  cat $$log; \
	  if [ $$status -ne 0 ] || ! grep -q '^Build succeeded: 0 errors, 0 warnings$$' $$log; then \
	    echo "error: slang reports problems in the $$build build" >&2; exit 1; \
	  fi; \
	done

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab: filelists
	@rm -rf $(BUILD)/elab && mkdir -p $(BUILD)/elab
	DSL_FILELIST=$(SYN_FILELIST) DSL_TOP=$(TOP) DSL_ELAB_DIR=$(BUILD)/elab \
	  yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl \
	  || { grep -E -B2 -A8 'error|ERROR' $(BUILD)/elab/elab.log | tail -n 40; exit 1; }
	$(PYTHON) scripts/elab_check.py $(BUILD)/elab

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# pytest exits with 5 when it collects nothing. That is accepted only while no
# test file exists at all, so a misnamed test never passes unseen.
PYTEST      = $(PYTHON) -m pytest
PYTEST_ARGS ?= -n $(JOBS)
TEST_FILES   = $(wildcard dv/unit/*/test_*.py dv/top/test_*.py)

test:
	@status=0; \
	DSL_BUILD_DIR=$(BUILD_ABS) $(PYTEST) $(PYTEST_ARGS) dv || status=$$?; \
	if [ $$status -eq 5 ]; then \
	  if [ -n "$(TEST_FILES)" ]; then \
	    echo "error: pytest collected no test from $(TEST_FILES)" >&2; exit 1; \
	  fi; \
	  echo "test: no test files in dv/unit or dv/top yet"; exit 0; \
	fi; \
	exit $$status

# The same tests on builds with line, branch and user coverage. The check
# runs even after a failed test, so its table is always printed.
coverage:
	@rm -rf $(BUILD)/coverage && mkdir -p $(BUILD)/coverage
	@status=0; start=$$(date +%s); \
	DSL_COVERAGE=1 DSL_BUILD_JOBS=$(BUILD_JOBS) DSL_BUILD_DIR=$(BUILD_ABS)/coverage $(PYTEST) $(PYTEST_ARGS) dv || status=$$?; \
	echo "coverage: tests took $$(( $$(date +%s) - start )) s"; \
	$(PYTHON) scripts/coverage_check.py $(BUILD)/coverage || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Reset from unknown state
# ----------------------------------------------------------------------------
# Icarus starts every register at X, so a control output that depends on an
# unreset flop stays X after reset.
XRESET_BENCH := dv/xreset/tb_xreset.v

xreset: filelists
	@command -v iverilog > /dev/null || { echo "error: iverilog is not on PATH" >&2; exit 1; }
	@rm -rf $(BUILD)/xreset && mkdir -p $(BUILD)/xreset
	iverilog -g2005 -s tb_xreset -o $(BUILD)/xreset/tb_xreset.vvp -f $(SIM_FILELIST) $(XRESET_BENCH) \
	  > $(BUILD)/xreset/compile.log 2>&1 || { cat $(BUILD)/xreset/compile.log; exit 1; }
	@status=0; vvp -n $(BUILD)/xreset/tb_xreset.vvp > $(BUILD)/xreset/run.log 2>&1 || status=$$?; \
	cat $(BUILD)/xreset/run.log; \
	if [ $$status -ne 0 ] || ! grep -q '^tb_xreset: PASS' $(BUILD)/xreset/run.log; then \
	  echo "error: control outputs unknown after reset, or the run did not finish" >&2; exit 1; \
	fi

# ----------------------------------------------------------------------------
# Formal and models
# ----------------------------------------------------------------------------
FORMAL_JOBS = $(wildcard dv/formal/*.sby)

formal:
	@if [ -z "$(FORMAL_JOBS)" ]; then echo "error: no proof in dv/formal/*.sby" >&2; exit 1; fi
	@rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal
	@set -e; for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  echo "sby $$job"; \
	  sby -f -d $(BUILD)/formal/$$name $$job > $(BUILD)/formal/$$name.log 2>&1 || true; \
	  tail -n 3 $(BUILD)/formal/$$name.log; \
	  if [ "$$(cut -d" " -f1 $(BUILD)/formal/$$name/status 2>/dev/null)" != PASS ]; then \
	    echo "error: proof $$name did not pass" >&2; exit 1; \
	  fi; \
	done

model:
	@if [ ! -f model/Makefile ]; then echo "error: model/Makefile is missing" >&2; exit 1; fi
	$(MAKE) -C model run BUILD=$(BUILD_ABS)/model

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run.py --enabled dv/mutants/enabled_units.txt \
	  --work $(BUILD_ABS)/mutants --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Synthesis and layout
# ----------------------------------------------------------------------------
# The flow runs in a build folder of its own and reads syn/*.mk from here.
# ABC stalls where TERM is unset or dumb and TMPDIR is long, so both are set.
FLOW_ENV = TMPDIR=/tmp TERM=xterm

synth: filelists
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" \
	  || { echo "error: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@mkdir -p $(BUILD)/synth/$(TOP)
	cd $(BUILD)/synth/$(TOP) && $(FLOW_ENV) $(FLOW_MAKE) DESIGN_CONFIG=$(CURDIR)/syn/config.mk synth
	cd $(BUILD)/synth/$(TOP) && $(FLOW_ENV) $(FLOW_MAKE) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl
	$(PYTHON) scripts/flop_count.py --limit $(FLOP_LIMIT) \
	  $(BUILD)/synth/$(TOP)/reports/asap7/$(TOP)/base/synth_stat.txt

# Each unit or layout partition alone from its own configuration, for its
# cell count, flops and timing before placement. The flop limit applies to the
# whole design only.
synth-units: filelists
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" \
	  || { echo "error: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@set -e; for unit in $(UNITS); do \
	  config=$$(ls syn/units/$$unit.mk syn/parts/$$unit.mk 2>/dev/null | head -n 1); \
	  test -n "$$config" || { echo "error: no configuration for $$unit" >&2; exit 1; }; \
	  mkdir -p $(BUILD)/synth/$$unit; \
	  echo "synth-units: $$unit"; \
	  ( cd $(BUILD)/synth/$$unit && \
	    $(FLOW_ENV) $(FLOW_MAKE) SYNTH_HIERARCHICAL=1 DESIGN_CONFIG=$(CURDIR)/$$config synth && \
	    $(FLOW_ENV) $(FLOW_MAKE) SYNTH_HIERARCHICAL=1 DESIGN_CONFIG=$(CURDIR)/$$config \
	      run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl ) > $(BUILD)/synth/$$unit.log 2>&1 \
	    || { tail -n 40 $(BUILD)/synth/$$unit.log; exit 1; }; \
	  $(PYTHON) scripts/flop_count.py --limit $(FLOP_LIMIT) \
	    $(BUILD)/synth/$$unit/reports/asap7/$$unit/base/synth_stat.txt | head -n 1; \
	  grep -m 1 'worst slack' $(BUILD)/synth/$$unit/reports/asap7/$$unit/base/synth_timing.txt; \
	done

# Every layout partition alone, before placement
synth-parts:
	$(MAKE) synth-units UNITS="$(PARTITIONS)"

# Every partition is run even when an earlier one fails, and the target fails
# if any of them did.
pnr: filelists
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" \
	  || { echo "error: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@failed=; for part in $(PARTITIONS); do \
	  config=$$(ls syn/units/$$part.mk syn/parts/$$part.mk 2>/dev/null | head -n 1); \
	  if [ -z "$$config" ]; then echo "error: no configuration for partition $$part" >&2; failed="$$failed $$part"; continue; fi; \
	  mkdir -p $(BUILD)/pnr/$$part; \
	  echo "pnr: $$part ($$config)"; \
	  if ( cd $(BUILD)/pnr/$$part && $(FLOW_ENV) $(FLOW_MAKE) DESIGN_CONFIG=$(CURDIR)/$$config finish ) \
	      > $(BUILD)/pnr/$$part.log 2>&1; then \
	    $(PYTHON) scripts/pnr_check.py $(BUILD)/pnr/$$part $$part || failed="$$failed $$part"; \
	  else \
	    tail -n 40 $(BUILD)/pnr/$$part.log; echo "error: the flow stopped on $$part" >&2; failed="$$failed $$part"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed" >&2; exit 1; fi

# ----------------------------------------------------------------------------
# Gate-level netlist
# ----------------------------------------------------------------------------
# These targets read the results of `make synth` and `make synth-units` in the
# same BUILD folder. A missing netlist is an error. GATE_UNIT=<unit> selects
# the netlist of one unit from make synth-units for netlist-test.
GATE_UNIT     ?=
GATE_DESIGN    = $(or $(GATE_UNIT),$(TOP))
GATE_TOP       = $(GATE_DESIGN)_gate
GATE_SYNTH     = $(BUILD_ABS)/synth/$(GATE_DESIGN)/results/asap7/$(GATE_DESIGN)/base/1_2_yosys.v
GATE_DIR       = $(BUILD_ABS)/netlist/$(GATE_DESIGN)
GATE_STAMP     = $(GATE_DIR)/netlist.done
CELL_MODELS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
MACRO_MODELS   = $(sort $(wildcard syn/models/*.v))
IVERILOG      ?= iverilog
VVP           ?= vvp

# Wall time and peak memory of the long steps, where GNU time is installed
TIME = $(if $(wildcard /usr/bin/time),/usr/bin/time -f "time: %e s wall and %M kB peak memory")

# Cell netlist for Icarus with every module renamed
netlist-gate:
	@test -n "$(FLOW_HOME)" -a -d "$(CELL_MODELS)" \
	  || { echo "error: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@test -f $(GATE_SYNTH) \
	  || { echo "error: netlist $(GATE_SYNTH) is missing, run make synth BUILD=$(BUILD) first" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	@if [ -f $(GATE_STAMP) ] && [ $(GATE_STAMP) -nt $(GATE_SYNTH) ] \
	    && [ $(GATE_STAMP) -nt dv/netlist/gate_netlist.tcl ]; then \
	  echo "netlist-gate: $(GATE_DIR) is up to date"; \
	else \
	  rm -f $(GATE_STAMP); \
	  echo "netlist-gate: $(GATE_SYNTH)"; \
	  DSL_NETLIST=$(GATE_SYNTH) DSL_DESIGN=$(GATE_DESIGN) DSL_GATE_TOP=$(GATE_TOP) DSL_GATE_DIR=$(GATE_DIR) \
	    yosys -q -l $(GATE_DIR)/netlist.log -c dv/netlist/gate_netlist.tcl \
	    || { tail -n 20 $(GATE_DIR)/netlist.log; exit 1; }; \
	  touch $(GATE_STAMP); \
	fi

# rw_directed in Icarus with the netlist as instance a and the RTL as
# instance b. DSL_GATE_TEST=rw_directed_target sends the requests from b
# instead. With GATE_UNIT, instance a is the RTL with that unit's netlist.
# The integrated netlist runs for hours, so the log path is printed first.
netlist-test: netlist-gate
	@test -n "$(MACRO_MODELS)" || { echo "error: no macro model in syn/models" >&2; exit 1; }
	@echo "netlist-test: log in $(BUILD_ABS)/netlist/icarus/$(GATE_DESIGN)/$(or $(DSL_GATE_TEST),rw_directed)/sim.log"
	DSL_BUILD_DIR=$(BUILD_ABS)/netlist DSL_GATE_NETLIST=$(GATE_DIR)/$(GATE_TOP)_cells.v \
	  DSL_GATE_UNIT=$(GATE_UNIT) DSL_CELL_MODELS=$(CELL_MODELS) \
	  $(TIME) $(PYTEST) -p no:xdist dv/netlist/netlist_test.py

# Reset from unknown state in Icarus with the ASAP7 cell models. The run
# without reset must see unknown outputs, or the check proves nothing. The
# reset run takes tens of minutes on the integrated netlist, so its last
# progress line is printed every minute.
netlist-xreset: netlist-gate
	@test -z "$(GATE_UNIT)" || { echo "error: netlist-xreset runs the whole netlist, unset GATE_UNIT" >&2; exit 1; }
	@test -n "$(MACRO_MODELS)" || { echo "error: no macro model in syn/models" >&2; exit 1; }
	@if grep -qw initial $(GATE_DIR)/$(GATE_TOP)_cells.v; then \
	  echo "error: the netlist sets initial values" >&2; exit 1; \
	fi
	@mkdir -p $(GATE_DIR)/xreset
	$(TIME) $(IVERILOG) -g2012 -o $(GATE_DIR)/xreset/tb_xreset.vvp dv/netlist/tb_xreset.v \
	  $(GATE_DIR)/$(GATE_TOP)_cells.v $(MACRO_MODELS) \
	  $(sort $(wildcard $(CELL_MODELS)/asap7sc7p5t_*_RVT_TT_*.v)) $(CELL_MODELS)/empty.v \
	  > $(GATE_DIR)/xreset/build.log 2>&1 || { tail -n 20 $(GATE_DIR)/xreset/build.log; exit 1; }
	@grep '^time:' $(GATE_DIR)/xreset/build.log || true
	@set -e; \
	for run in reset no_reset; do \
	  plusarg=; if [ $$run = no_reset ]; then plusarg=+no_reset; fi; \
	  log=$(GATE_DIR)/xreset/$$run.log; \
	  echo "$(VVP) -n tb_xreset.vvp $$plusarg"; \
	  $(TIME) $(VVP) -n $(GATE_DIR)/xreset/tb_xreset.vvp $$plusarg > $$log 2>&1 & pid=$$!; \
	  while kill -0 $$pid 2> /dev/null; do \
	    sleep 60; grep '^progress:' $$log | tail -n 1; \
	  done; \
	  status=0; wait $$pid || status=$$?; \
	  grep '^xreset:' $$log | tail -n 1; \
	  grep '^time:' $$log || true; \
	  verdict=$$(grep -E '^XRESET (PASS|FAIL)$$' $$log || true); \
	  if [ $$status -ne 0 ] || [ -z "$$verdict" ]; then \
	    tail -n 20 $$log; echo "error: the $$run run did not finish" >&2; exit 1; \
	  fi; \
	  if [ $$run = reset ] && [ "$$verdict" != "XRESET PASS" ]; then \
	    cat $$log; echo "error: a control output is unknown after reset" >&2; exit 1; \
	  fi; \
	  if [ $$run = no_reset ] && [ "$$verdict" != "XRESET FAIL" ]; then \
	    echo "error: without reset every control output was known, so the check cannot fail" >&2; exit 1; \
	  fi; \
	done; \
	echo "netlist-xreset: every control output is known after reset"

# Each unit's netlist against its RTL, sequentially from reset, with yosys-abc
# on a Yosys miter whose XOR trees are rebuilt in one order. A proof that does
# not finish within EQUIV_TIMEOUT seconds is a failure. Netlists with one AND
# gate made an OR, outside the CRC and inside it, are then searched, and one
# of each kind must be found different, or the proof means nothing. Every
# unit is tried, and the target fails if one is not proved.
#
# EQUIV_UNITS may also name layout partitions (syn/parts, syn/units). The RTL
# of a partition is cut by syn/partition_cut.tcl with the DESIGN_NAME,
# DSL_PART_KEEP and DSL_PART_CUT of its configuration, as the flow cuts it,
# for example make equiv EQUIV_UNITS='$(PARTITIONS)'. The netlist of make
# synth-units is taken, and where it is missing the flat one of make pnr.
EQUIV_UNITS   ?= $(or $(EQUIV_UNIT),dsl_lnk dsl_crd dsl_mgt dsl_rx_chk dsl_ob_axi dsl_tx_rply)
EQUIV_TIMEOUT ?= 900

equiv: filelists
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" \
	  || { echo "error: FLOW_HOME does not point to the OpenROAD flow" >&2; exit 1; }
	@mkdir -p $(BUILD)/equiv
	@failed=; \
	for unit in $(EQUIV_UNITS); do \
	  netlist=; \
	  for stage in synth pnr; do \
	    candidate=$(BUILD_ABS)/$$stage/$$unit/results/asap7/$$unit/base/1_2_yosys.v; \
	    if [ -f $$candidate ]; then netlist=$$candidate; break; fi; \
	  done; \
	  if [ -z "$$netlist" ]; then \
	    echo "equiv: $$unit FAIL, no netlist in $(BUILD_ABS)/synth or $(BUILD_ABS)/pnr, run make synth-units UNITS=$$unit first"; \
	    failed="$$failed $$unit"; continue; \
	  fi; \
	  echo "equiv: $$unit $$netlist"; \
	  dv/netlist/equiv_unit.sh $$unit $$netlist $(BUILD_ABS)/equiv/$$unit $(EQUIV_TIMEOUT) $(SYN_FILELIST) \
	    || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "error: not proved equal to the RTL:$$failed" >&2; exit 1; fi; \
	echo "equiv: every unit's netlist equals its RTL"

# ----------------------------------------------------------------------------
# Clean
# ----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD)
