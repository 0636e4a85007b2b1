# Balasore-SURF build and test entry points
BUILDS      := default upright octave1 layout
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
PYTHON      ?= python3
JOBS        ?= $(shell nproc)

.PHONY: all lint elab test coverage formal mutants ci clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

# Count of the builds that left a stamp in folder $(1)
count_stamps = passed=0; failed=0; for b in $(BUILDS); do \
	  if [ -f $(1)/$$b.ok ]; then echo "PASS   $$b"; passed=$$((passed + 1)); \
	  else echo "FAIL   $$b, see $(1)/$$b.log"; failed=$$((failed + 1)); fi; done; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

all: lint elab test

# Each build's check leaves a stamp, so the count covers every build even with -k
lint:
	@mkdir -p build/lint && rm -f build/lint/*.ok
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix lint-,$(BUILDS)) || true
	@$(call count_stamps,build/lint)

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p build/lint
	$(VERILATOR) --lint-only -Wall --top-module bs_top rtl/lint/waivers.vlt $(wildcard rtl/lint/waivers_$*.vlt) -f rtl/bs_$*.f -f rtl/bs_sva.f > build/lint/$*.log 2>&1 || { cat build/lint/$*.log; exit 1; }
	$(SLANG) --quiet --top bs_top -Werror -f rtl/bs_$*.f -f rtl/bs_sva.f >> build/lint/$*.log 2>&1 || { cat build/lint/$*.log; exit 1; }
	@touch build/lint/$*.ok

elab:
	@mkdir -p build/elab && rm -f build/elab/*.ok
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix elab-,$(BUILDS)) || true
	@$(call count_stamps,build/elab)

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p build/elab
	BS_FLIST=rtl/bs_$*.f $(YOSYS) -q -l build/elab/$*.log -c syn/elab.tcl > /dev/null || { tail -20 build/elab/$*.log; exit 1; }
	@touch build/elab/$*.ok

# One coverage build per file list serves both test and coverage: make test leaves a
# coverage file per test, and make coverage merges those of the tests that passed. Set
# COVERAGE_BUILD= for a plain build.
COVERAGE_BUILD ?= --coverage
test:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS) $(COVERAGE_BUILD)

coverage:
	$(PYTHON) dv/scripts/coverage.py --jobs $(JOBS) $(COVERAGE_ARGS)

formal:
	$(PYTHON) dv/scripts/formal.py --jobs $(JOBS)

mutants:
	$(PYTHON) dv/scripts/mutants.py run --jobs $(JOBS)

# The six CI targets with one closing count
ci:
	$(PYTHON) dv/scripts/ci.py --jobs $(JOBS)

clean:
	rm -rf build

# Layout and synthesis with the OpenROAD flow on ASAP7 (outside the per-landing CI). The
# layout build is far over 40,000 cells, so make pnr lays it out unit by unit, as the runs
# of syn/pnr_runs.txt, several at once, and fails if any run misses a sign-off check.
# PNR_RUNS names some of them, and make pnr-run lays out one module by hand.
FLOW_HOME     ?= /opt/orfs/flow
LAYOUT_PARAMS := NUM_STREAMS 2 NUM_ENGINES 1 MAX_WIDTH 320 DET_LANES 1 MATCH_PTS 256
PNR_TOP       ?= bs_top
PNR_PARAMS    ?= $(LAYOUT_PARAMS)
PNR_NAME      ?= bs_layout
PNR_JOBS      ?= 2
PNR_GLUE      ?=
PNR_RUNS      ?=
PNR_PARALLEL  ?= 0
PNR_OVERBOOK  ?= 0.5
ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk BS_ROOT=$(CURDIR) \
       WORK_HOME=$(CURDIR)/build/pnr/$(PNR_NAME) NUM_CORES=$(PNR_JOBS)

.PHONY: pnr pnr-run pnr-check synth
pnr:
	$(PYTHON) syn/pnr_all.py --jobs $(PNR_JOBS) --parallel $(PNR_PARALLEL) --overbook $(PNR_OVERBOOK) $(PNR_RUNS)

# Sign-off checks of finished runs again
pnr-check:
	$(PYTHON) syn/pnr_all.py --check-only $(PNR_RUNS)

pnr-run:
	$(ORFS) BS_TOP=$(PNR_TOP) BS_NICKNAME=$(PNR_NAME) BS_PARAMS="$(PNR_PARAMS)" BS_GLUE="$(PNR_GLUE)"
	python3 syn/pnr_check.py build/pnr/$(PNR_NAME) $(PNR_NAME)

# Slack per corner of a run that finished before the flow printed it
.PHONY: pnr-corners
pnr-corners:
	$(ORFS) BS_TOP=$(PNR_TOP) BS_NICKNAME=$(PNR_NAME) BS_PARAMS="$(PNR_PARAMS)" run \
	  RUN_SCRIPT=$(CURDIR)/syn/corner_slack.tcl RUN_LOG_NAME_STEM=6_corner_slack
	python3 syn/pnr_check.py build/pnr/$(PNR_NAME) $(PNR_NAME)

# The full-size build is synthesized unit by unit, because one flat run is several
# million cells. Memory is capped per run.
SYNTH_MEM_KB ?= 10000000
synth:
	ulimit -v $(SYNTH_MEM_KB) && NUM_CORES=$(PNR_JOBS) syn/synth_units.sh $(SYNTH_UNITS)

# Gate-level runs of unit and sub-unit netlists in Icarus with the ASAP7 cell models. A
# run's netlist is its finished layout in GATE_PNR_DIR (layout build), else the synthesis of
# that layout run, else its make synth netlist in GATE_SYNTH_DIR (full-size build).
# dv/gate/runs.txt gives each run's testbench, which also checks its control outputs
# after reset from X.
GATE_PNR_DIR   ?= build/pnr
GATE_SYNTH_DIR ?= build/synth
GATE_UNITS  ?= $(shell awk '!/^\#/ && NF { print $$1 }' dv/gate/runs.txt)
STDCELL_V    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
.PHONY: gate
gate:
	@fail=0; for run in $(GATE_UNITS); do \
	  GATE_PNR_DIR=$(GATE_PNR_DIR) GATE_SYNTH_DIR=$(GATE_SYNTH_DIR) STDCELL_V="$(STDCELL_V)" \
	    VERILATOR=$(VERILATOR) \
	    dv/gate/gate.sh gate $$run || fail=1; \
	done; exit $$fail

# The same testbenches on the RTL at the layout-build sizes in Verilator. Units with
# interface ports go through a wrapper in dv/gate/flat that flattens them as synthesis
# does. A testbench that compares a netlist with the RTL writes its vectors here.
GATE_RTL_UNITS ?= $(GATE_UNITS)
.PHONY: gate-rtl
gate-rtl:
	@fail=0; for run in $(GATE_RTL_UNITS); do \
	  VERILATOR=$(VERILATOR) dv/gate/gate.sh rtl $$run || fail=1; \
	done; exit $$fail

# The same netlists in Verilator, each rewritten with one statement per cell as for make
# gate-top (GATE_CELLS=models keeps the cell instances), with the time and peak memory of
# each step. GATE_VERILATOR_ARGS adds Verilator options
.PHONY: gate-verilator
gate-verilator:
	@fail=0; for run in $(GATE_UNITS); do \
	  GATE_PNR_DIR=$(GATE_PNR_DIR) GATE_SYNTH_DIR=$(GATE_SYNTH_DIR) FLOW_HOME=$(FLOW_HOME) \
	    VERILATOR=$(VERILATOR) \
	    dv/gate/gate.sh verilator $$run || fail=1; \
	done; exit $$fail

# The synthesized bs_top of the layout build (BS_NAME=bs_top_gate syn/unit.sh bs_top synth
# with the layout parameters): top_streams in Verilator, then reset from X in Icarus.
# Each step runs under a memory cap of GATE_TOP_MEM_KB.
GATE_TOP_MEM_KB ?= 8000000
.PHONY: gate-top
gate-top:
	GATE_PNR_DIR=$(GATE_PNR_DIR) GATE_TOP_MEM_KB=$(GATE_TOP_MEM_KB) FLOW_HOME=$(FLOW_HOME) \
	  VERILATOR=$(VERILATOR) dv/gate/gate_top.sh both

# Every cell that gate-top and gate-verilator rewrite, the rewritten form against the
# platform's models in Icarus
.PHONY: gate-cells
gate-cells:
	ulimit -v 1000000 && FLOW_HOME=$(FLOW_HOME) $(PYTHON) dv/gate/gate_cells.py

.PHONY: pnr-synth
pnr-synth:
	$(ORFS) BS_TOP=bs_top BS_NICKNAME=$(PNR_NAME) BS_PARAMS="$(PNR_PARAMS)" synth
	syn/synth_report.sh build/pnr/$(PNR_NAME) $(PNR_NAME)
