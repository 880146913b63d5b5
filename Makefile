SHELL := /bin/bash

TOP := crs_redbox
FLOW_HOME ?= /opt/orfs/flow
PYTHON ?= /usr/bin/python3

BUILD_JOBS ?= 2
TEST_JOBS ?= 4
TEST_TIMEOUT ?= 900
MUTANT_JOBS ?= 2
MODEL_TIMEOUT ?= 300

export TMPDIR := /tmp
export BUILD_JOBS TEST_JOBS TEST_TIMEOUT MUTANT_JOBS PYTHON

RTL_LIST ?= rtl/$(TOP).f
RTL_FLAGS := -Irtl -f $(RTL_LIST)

.PHONY: all lint elab test coverage mutants mutants-draw formal model placement syn-copy synth pnr gates gates-top clean

all: lint elab test

# LINT
lint:
	verilator -Wall --lint-only $(RTL_FLAGS) -y rtl/macros --top-module $(TOP) rtl/lint_waivers.vlt
	slang --std 1364-2005 -Wextra -Werror $(shell sed -n 's|^// slang \(-Wno-[a-z-]*\).*|\1|p' rtl/lint_waivers.vlt) \
	  -q $(RTL_FLAGS) -y rtl/macros --top $(TOP)
	$(CC) -std=c99 -Wall -Wextra -Wconversion -pedantic -Werror -fsyntax-only -x c sw/crs_regs.h
	@echo "lint clean"

# ELABORATION
# Latches are listed by their output nets before the assertion stops the run.
LATCHES := t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr
ELAB := read_verilog -lib rtl/macros/*.v;
ELAB += read_slang $(RTL_FLAGS) --top $(TOP);
ELAB += hierarchy -check -top $(TOP);
ELAB += proc;
ELAB += flatten;
ELAB += tee -o build/elab/latches.txt select -list $(LATCHES) %u %u %u %co:+[Q] w:* %i;
ELAB += select -assert-none $(LATCHES);
ELAB += check -assert

elab:
	@mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -p '$(ELAB)'
	@echo "elab clean"

# TESTS
# Every bench is built with line and cover point coverage, so make coverage only merges the data of
# these runs. The counters stop Verilator from splitting the history's slot selection block, and it
# then reports a combinational loop there that the plain build does not see.
COVERAGE_FLAGS ?= --coverage-line --coverage-user -Wno-UNOPTFLAT dv/coverage.vlt

test:
	COVERAGE_FLAGS="$(COVERAGE_FLAGS)" dv/scripts/run_tests.sh

# COVERAGE
# Lines and branches of every file of rtl/ against COVERAGE_LIMIT percent, and the cover points of
# the test plan, over the data that make test left in build/test.
coverage:
	dv/scripts/coverage.sh

# MUTANTS
mutants:
	dv/mutants/run.sh

mutants-draw:
	$(PYTHON) dv/mutants/draw.py

# FORMAL
# The history tasks and the issue wait task run side by side, and the table sweep task follows the
# history. Each is a bounded run whose depth is set in the .sby file, and a failed, undecided or
# timed-out task fails the target.
formal:
	@mkdir -p build/formal
	@TMPDIR=/tmp sby -f -j 1 --prefix build/formal/crs_issue formal/issue/crs_issue.sby header sup & issue=$$!; \
	sby -f -j 2 --prefix build/formal/crs_history formal/crs_history.sby bmc cover; history=$$?; \
	sby -f --prefix build/formal/crs_sweep formal/sweep/crs_sweep.sby; sweep=$$?; \
	wait $$issue && [ $$history -eq 0 ] && [ $$sweep -eq 0 ]

# PROTOCOL MODELS
# Each model is compiled to C by rumur and must finish within MODEL_TIMEOUT seconds.
model:
	@mkdir -p build/model
	@models=$$(ls model/*.m 2>/dev/null); \
	if [ -z "$$models" ]; then echo "FAIL no model in model/"; exit 1; fi; \
	failed=0; \
	for model in $$models; do \
	  name=$$(basename $$model .m); \
	  if rumur --deadlock-detection stuck --threads $(BUILD_JOBS) --output build/model/$$name.c $$model >build/model/$$name.log 2>&1 && \
	     cc -O2 -mcx16 -pthread -o build/model/$$name build/model/$$name.c >>build/model/$$name.log 2>&1 && \
	     timeout $(MODEL_TIMEOUT) build/model/$$name >>build/model/$$name.log 2>&1; then \
	    echo "PASS $$name: $$(grep -m1 'rules fired in' build/model/$$name.log | sed 's/^[[:space:]]*//')"; \
	  else \
	    echo "FAIL $$name, see build/model/$$name.log"; failed=$$((failed + 1)); \
	  fi; \
	done; \
	[ $$failed -eq 0 ]

# PLACEMENT STUDY
# Places named and random source populations in the history, node and proxy tables with the
# specification's hash and rules. It fails on a refused entry or an overwrite in a named population,
# and lists the study populations that overwrite as a known issue.
placement:
	$(PYTHON) dv/model/crs_placement.py

# SYNTHESIS AND LAYOUT
# The flow runs on a copy of the sources in build/syn, never in the repository.
SYN_DIR := build/syn
ORFS := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(SYN_DIR)/config.mk \
	WORK_HOME=$(CURDIR)/$(SYN_DIR) FLOW_HOME=$(FLOW_HOME) DESIGN_NAME=$(TOP)

syn-copy:
	@rm -rf $(SYN_DIR)/src
	@mkdir -p $(SYN_DIR)/src/macros
	cp $$(grep -v '^[-+]' $(RTL_LIST)) rtl/*.vh $(SYN_DIR)/src/
	cp rtl/macros/*.v $(SYN_DIR)/src/macros/
	cp syn/config.mk syn/constraints.sdc syn/*.tcl $(SYN_DIR)/

synth: syn-copy
	$(ORFS) synth
	LIB_FILES="$$($(ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  NETLIST=$(SYN_DIR)/results/asap7/$(TOP)/base/1_2_yosys.v SDC=$(SYN_DIR)/constraints.sdc TOP=$(TOP) \
	  sta -no_init -no_splash -exit $(SYN_DIR)/synth_timing.tcl >$(SYN_DIR)/synth_timing.rpt 2>&1; \
	  status=$$?; \
	  grep -m1 -E '^ +[0-9]+ +[0-9.E+]+ +cells$$' $(SYN_DIR)/reports/asap7/$(TOP)/base/synth_stat.txt || status=1; \
	  grep '^input-to-output' $(SYN_DIR)/synth_timing.rpt || status=1; \
	  grep -E '^(worst (hold|setup) slack|FAIL|setup met)' $(SYN_DIR)/synth_timing.rpt || status=1; \
	  exit $$status

# The router's DRC count comes from the detailed route, and the slack, cell and net figures from
# syn/final_checks.tcl, which runs at the end of the flow. A missing figure fails the check.
PNR_CHECK := import json, sys; \
  logs, reports = sys.argv[1:3]; \
  route = json.load(open(logs + "/5_2_route.json")); \
  final = json.load(open(reports + "/final_checks.json")); \
  drc = route["detailedroute__route__drc_errors"]; \
  corners = [(corner, final["setup_" + corner], final["hold_" + corner]) for corner in ("WC", "BC")]; \
  print("cells %d, utilization %.1f%%, hold buffers %d, unrouted nets %d, router DRC violations %d" % \
    (final["cells"], final["utilization"], final["hold_buffers"], final["unrouted_nets"], drc)); \
  [print("%s setup slack %.1f ps, hold slack %.1f ps" % corner) for corner in corners]; \
  failed = drc != 0 or final["unrouted_nets"] != 0 or min(min(c[1], c[2]) for c in corners) < 0; \
  print("FAIL" if failed else "PASS"); \
  sys.exit(failed)

pnr: syn-copy
	$(ORFS) NUM_CORES=$(BUILD_JOBS) finish
	$(PYTHON) -c '$(PNR_CHECK)' $(SYN_DIR)/logs/asap7/$(TOP)/base $(SYN_DIR)/reports/asap7/$(TOP)/base

# GATE-LEVEL CHECK
# The netlist of a unit runs in Icarus from X against its RTL. Every unit with a bench in dv/gates
# runs, or only TOP when it is given on the command line. The netlist is the unit's routed
# 6_final.v from `make pnr`, or GATE_NETLIST for a single TOP, for example a layout run elsewhere
# or the 1_2_yosys.v of `make synth TOP=<unit>`. A unit whose netlist is missing fails.
# The RTL is given file by file, because Icarus loses the macros with arguments of crs_defs.vh
# in modules it takes from a -y library.
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
GATE_FILLERS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_RTL := $(shell grep -v '^[-+]' rtl/crs_redbox.f)
GATE_UNITS := $(patsubst dv/gates/%_gates_tb.sv,%,$(wildcard dv/gates/*_gates_tb.sv))
ifeq ($(origin TOP),command line)
GATE_UNITS := $(TOP)
endif
GATE_NETLIST ?=

gates:
	@mkdir -p build/gates
	@if [ -n "$(GATE_NETLIST)" ] && [ "$(words $(GATE_UNITS))" != 1 ]; then \
	  echo "FAIL GATE_NETLIST needs a single unit in TOP"; exit 1; fi
	@failed=0; \
	for unit in $(GATE_UNITS); do \
	  bench=dv/gates/$${unit}_gates_tb.sv; \
	  netlist=$(or $(GATE_NETLIST),$(SYN_DIR)/results/asap7/$$unit/base/6_final.v); \
	  log=build/gates/$$unit.log; \
	  start=$$SECONDS; \
	  if [ ! -f $$bench ]; then echo "FAIL $$unit has no gate-level bench"; failed=1; continue; fi; \
	  if [ ! -f $$netlist ]; then echo "FAIL $$unit: $$netlist is missing, run make pnr TOP=$$unit or give GATE_NETLIST"; failed=1; continue; fi; \
	  if ! grep -q "^module $$unit\b" $$netlist; then echo "FAIL $$unit: $$netlist has no module $$unit"; failed=1; continue; fi; \
	  sed "s/^module $$unit\b/module $${unit}_gates/" $$netlist >build/gates/$${unit}_gates.v; \
	  if iverilog -g2012 -Irtl -Idv/gates -y rtl/macros -Y .v -o build/gates/$$unit -s $${unit}_gates_tb \
	       $$bench build/gates/$${unit}_gates.v $(GATE_RTL) $(GATE_CELLS) -l $(GATE_FILLERS) >$$log 2>&1 && \
	     vvp -n build/gates/$$unit >>$$log 2>&1 && tail -n 2 $$log | grep -q '^TEST PASSED'; then \
	    echo "PASS $$unit on $$netlist in $$((SECONDS - start)) s: $$(grep -B 1 '^TEST PASSED' $$log | head -n 1)"; \
	  else \
	    echo "FAIL $$unit on $$netlist, see $$log"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# GATE-LEVEL TOP
# The synthesized netlist of the whole design from `make synth` replaces the RTL. Icarus takes it
# from X through two resets, and beside it Verilator runs top-bench tests on it without the bound
# checkers, which name RTL signals. Verilator has no X, so its runs start from random flop values
# instead.
TOP_NETLIST ?= $(SYN_DIR)/results/asap7/crs_redbox/base/1_2_yosys.v
GATE_TOP_TESTS ?= reset_marker line_rate_all
GATE_TOP_SEED ?= 1
GATE_TOP_TIMEOUT ?= 14400
GATE_TOP_DIR ?= build/gates_top
# The design's C++ is compiled at -O0, because gcc at the default -Os took over 30 minutes for each
# of the largest files of the flattened netlist and -O0 takes about 20 seconds.
GATE_TOP_VERILATOR ?= verilator --binary --timing --assert -j $(BUILD_JOBS) --x-assign unique --x-initial unique \
	--timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0

# Verilator reads cell instances of the ASAP7 models too slowly for the whole design, so Yosys first
# replaces every standard cell by its Liberty function and flattens the netlist into assignments
# and flops. The clock gate cell has no Liberty function and the fakeram macros have no Liberty
# model, so they stay instances of our own models in rtl/macros. Internal net names are dropped,
# which makes the file three times smaller, so only ports keep their names.
GATE_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
	AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz \
	SIMPLE_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib)
GATE_FLAT := read_verilog -lib rtl/macros/*.v;
GATE_FLAT += $(foreach lib,$(GATE_LIBS),read_liberty -nooverwrite -ignore_miss_func $(lib);)
GATE_FLAT += read_verilog $(TOP_NETLIST);
GATE_FLAT += hierarchy -check -top crs_redbox;
GATE_FLAT += flatten -noscopeinfo;
GATE_FLAT += opt_clean -purge;
GATE_FLAT += tee -o $(GATE_TOP_DIR)/flat/stat.txt stat;
GATE_FLAT += write_verilog -noattr $(GATE_TOP_DIR)/flat/crs_redbox.v
GATE_KEPT := ^ *(ICGx1_ASAP7_75t_R|fakeram7_[0-9x]+)[[:space:]]
MEASURE := /usr/bin/time -f "%e s, %M KB"

gates-top:
	@if [ ! -f $(TOP_NETLIST) ]; then echo "FAIL $(TOP_NETLIST) is missing, run make synth"; exit 1; fi
	@rm -rf $(GATE_TOP_DIR)
	@mkdir -p $(GATE_TOP_DIR)/reset $(GATE_TOP_DIR)/flat $(GATE_TOP_DIR)/sim/top
	@failed=0; \
	( log=$(GATE_TOP_DIR)/reset/sim.log; \
	  start=$$SECONDS; \
	  sed 's/^module crs_redbox\b/module crs_redbox_gates/' $(TOP_NETLIST) >$(GATE_TOP_DIR)/reset/crs_redbox_gates.v; \
	  if iverilog -g2012 -Irtl -y rtl/macros -Y .v -o $(GATE_TOP_DIR)/reset/sim -s crs_redbox_reset_tb \
	       dv/gates/crs_redbox_reset_tb.sv $(GATE_TOP_DIR)/reset/crs_redbox_gates.v $(GATE_CELLS) \
	       >$(GATE_TOP_DIR)/reset/build.log 2>&1 && \
	     $(MEASURE) -o $(GATE_TOP_DIR)/reset/time.txt vvp -n $(GATE_TOP_DIR)/reset/sim >$$log 2>&1 && \
	     tail -n 2 $$log | grep -q '^TEST PASSED'; then \
	    echo "PASS netlist from X in $$((SECONDS - start)) s ($$(tail -n 1 $(GATE_TOP_DIR)/reset/time.txt) in vvp):" \
	      "$$(grep -B 1 '^TEST PASSED' $$log | head -n 1)"; \
	  else \
	    echo "FAIL netlist from X, see the logs in $(GATE_TOP_DIR)/reset"; \
	  fi >$(GATE_TOP_DIR)/reset/result ) & reset=$$!; \
	if $(MEASURE) -o $(GATE_TOP_DIR)/flat/time.txt yosys -q -l $(GATE_TOP_DIR)/flat/yosys.log -p '$(GATE_FLAT)' \
	     >/dev/null 2>&1 && \
	   [ "$$(grep -cE '$(GATE_KEPT)' $(TOP_NETLIST))" = "$$(grep -cE '$(GATE_KEPT)' $(GATE_TOP_DIR)/flat/crs_redbox.v)" ]; then \
	  echo "flattened the netlist to assignments in $$(tail -n 1 $(GATE_TOP_DIR)/flat/time.txt)," \
	    "$$(grep -cE '$(GATE_KEPT)' $(TOP_NETLIST)) clock gates and macros kept"; \
	  if $(MEASURE) -o $(GATE_TOP_DIR)/sim/top/time.txt $(GATE_TOP_VERILATOR) -Irtl -f dv/tb.f \
	       $(GATE_TOP_DIR)/flat/crs_redbox.v rtl/macros/*.v --top-module crs_tb --Mdir $(GATE_TOP_DIR)/sim/top/obj \
	       -o ../crs_sim >$(GATE_TOP_DIR)/sim/top/build.log 2>&1 </dev/null; then \
	    echo "built the top bench on the netlist in $$(tail -n 1 $(GATE_TOP_DIR)/sim/top/time.txt)"; \
	    for test in $(GATE_TOP_TESTS); do \
	      TEST_OUT=$(GATE_TOP_DIR) TEST_TIMEOUT=$(GATE_TOP_TIMEOUT) dv/scripts/run_tests.sh --one top $$test $(GATE_TOP_SEED); \
	      result=$$(cat $(GATE_TOP_DIR)/top_$${test}_$(GATE_TOP_SEED)/result 2>/dev/null || echo "FAIL no result"); \
	      case "$$result" in \
	        PASS*) echo "PASS top $$test $(GATE_TOP_SEED) on the netlist: $${result#PASS }";; \
	        *) echo "FAIL top $$test $(GATE_TOP_SEED) on the netlist: $$result"; failed=1;; \
	      esac; \
	    done; \
	  else \
	    echo "FAIL the top bench did not build on the netlist, see $(GATE_TOP_DIR)/sim/top/build.log"; failed=1; \
	  fi; \
	else \
	  echo "FAIL the netlist did not flatten or lost clock gates or macros, see $(GATE_TOP_DIR)/flat"; failed=1; \
	fi; \
	wait $$reset; \
	result=$$(cat $(GATE_TOP_DIR)/reset/result 2>/dev/null || echo "FAIL netlist from X, no result"); \
	echo "$$result"; \
	case "$$result" in PASS*) ;; *) failed=1;; esac; \
	exit $$failed

clean:
	rm -rf build/test build/coverage build/elab build/mutants build/model build/formal build/syn build/gates build/gates_top
