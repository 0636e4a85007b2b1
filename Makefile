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
	$(VERILATOR) --lint-only -Wall --top-module bs_top rtl/lint/waivers.vlt -f rtl/bs_$*.f -f rtl/bs_sva.f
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
