# Balasore-SURF build and test entry points
BUILDS      := default upright octave1 layout
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
PYTHON      ?= python3
JOBS        ?= $(shell nproc)

.PHONY: all lint elab test ci clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module bs_top rtl/lint/waivers.vlt $(wildcard rtl/lint/waivers_$*.vlt) -f rtl/bs_$*.f -f rtl/bs_sva.f
	$(SLANG) --quiet --top bs_top -Werror -f rtl/bs_$*.f -f rtl/bs_sva.f

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	mkdir -p build/elab
	BS_FLIST=rtl/bs_$*.f $(YOSYS) -q -l build/elab/$*.log -c syn/elab.tcl

test:
	$(PYTHON) dv/scripts/run_tests.py --jobs $(JOBS)

ci: lint elab test

clean:
	rm -rf build

# Formal proofs, one SymbiYosys file per line of dv/formal/proofs.txt
.PHONY: formal
formal:
	@test -s dv/formal/proofs.txt || { echo "no proofs listed in dv/formal/proofs.txt"; exit 1; }
	@mkdir -p build/formal
	@fail=0; for p in $$(grep -v '^#' dv/formal/proofs.txt); do \
	  echo "sby $$p"; \
	  sby -f --prefix build/formal/$$(basename $$p .sby) $$p > build/formal/$$(basename $$p .sby).log 2>&1 \
	    && tail -1 build/formal/$$(basename $$p .sby).log || { echo "FAILED $$p"; tail -5 build/formal/$$(basename $$p .sby).log; fail=1; }; \
	done; exit $$fail

# Layout and synthesis with the OpenROAD flow on ASAP7 (outside the per-landing CI)
FLOW_HOME     ?= /opt/orfs/flow
LAYOUT_PARAMS := NUM_STREAMS 2 NUM_ENGINES 1 MAX_WIDTH 320 DET_LANES 1
PNR_TOP       ?= bs_top
PNR_PARAMS    ?= $(LAYOUT_PARAMS)
PNR_NAME      ?= bs_layout
PNR_JOBS      ?= 2
ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk BS_ROOT=$(CURDIR) \
       WORK_HOME=$(CURDIR)/build/pnr/$(PNR_NAME) NUM_CORES=$(PNR_JOBS)

.PHONY: pnr synth
pnr:
	$(ORFS) BS_TOP=$(PNR_TOP) BS_NICKNAME=$(PNR_NAME) BS_PARAMS="$(PNR_PARAMS)"
	python3 syn/pnr_check.py build/pnr/$(PNR_NAME) $(PNR_NAME)

# The full-size build is synthesized unit by unit, because one flat run is several
# million cells. Memory is capped per run.
SYNTH_MEM_KB ?= 10000000
synth:
	ulimit -v $(SYNTH_MEM_KB) && NUM_CORES=$(PNR_JOBS) syn/synth_units.sh $(SYNTH_UNITS)

# Gate-level runs of unit netlists from make synth, in Icarus with the ASAP7 cell models.
# Each unit has a directed testbench in dv/gate that also checks its outputs after reset.
GATE_UNITS ?= bs_wr bs_regs bs_nms
STDCELL_V   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
.PHONY: gate
gate:
	@mkdir -p build/gate
	@fail=0; for unit in $(GATE_UNITS); do \
	  net=build/synth/$$unit/results/asap7/$$unit/base/1_2_yosys.v; \
	  tb=tb_$${unit#bs_}_gate; \
	  if [ ! -s $$net ]; then echo "FAILED $$unit: no netlist $$net (make synth)"; fail=1; continue; fi; \
	  iverilog -g2012 -o build/gate/$$unit.vvp -s $$tb rtl/pkg/bs_pkg.sv $(STDCELL_V) \
	    syn/models/asap7_fakeram_models.sv $$net dv/gate/$$tb.sv > build/gate/$$unit.log 2>&1 \
	    && vvp -n build/gate/$$unit.vvp >> build/gate/$$unit.log 2>&1; \
	  if grep -q "^PASS $$tb" build/gate/$$unit.log; then echo "PASS   $$unit"; \
	  else echo "FAILED $$unit, see build/gate/$$unit.log"; tail -5 build/gate/$$unit.log; fail=1; fi; \
	done; exit $$fail

.PHONY: pnr-synth
pnr-synth:
	$(ORFS) BS_TOP=bs_top BS_NICKNAME=$(PNR_NAME) BS_PARAMS="$(PNR_PARAMS)" synth
	syn/synth_report.sh build/pnr/$(PNR_NAME) $(PNR_NAME)

# Line and branch coverage of every test list, with the test plan's cover points
.PHONY: coverage
coverage:
	$(PYTHON) dv/scripts/coverage.py --jobs 4
