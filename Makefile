SHELL := /bin/bash
TOP := cza_acl_top
FILES := rtl/cza_acl.f
export TMPDIR := /tmp

.PHONY: lint test elab mutants model formal synth pnr clean

# the shipped build, then the ends of the parameter ranges and the proof build
RANGES := 8,4,16 32,4,16 8,16,64 16,8,32 4,2,4

lint:
	verilator --lint-only -Wall lint/verilator.vlt -f $(FILES) --top-module $(TOP)
	slang -q -f $(FILES) --top $(TOP)
	for range in $(RANGES); do \
	  IFS=, read -r tuples banks cam <<< "$$range"; \
	  echo "lint at $$tuples tuples, $$banks banks, $$cam CAM entries"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f $(FILES) lint/cza_lint_top.sv \
	    --top-module cza_lint_top -GTUPLES=$$tuples -GBANKS=$$banks -GCAM_ENTRIES=$$cam || exit 1; \
	  slang -q -f $(FILES) lint/cza_lint_top.sv --top cza_lint_top \
	    -G TUPLES=$$tuples -G BANKS=$$banks -G CAM_ENTRIES=$$cam || exit 1; \
	done

test:
	bash dv/run_tests.sh

elab:
	mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -s syn/elab.ys
	@! grep -n "asynchronous load value missing" build/elab/yosys.log
	@echo "elab: no latch, loop, undriven or multiply driven net, every reset flop has its value"

mutants:
	bash dv/mutants/run_mutants.sh

model:
	bash dv/murphi/run.sh

formal:
	bash dv/formal/run.sh

FLOW_HOME ?= /opt/orfs/flow
SYNTH_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/build/synth NUM_CORES=$(shell nproc)

synth:
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl
	python3 syn/report.py synth build/synth/reports/asap7/$(TOP)/base $(TOP)

# one unit per run, named by DESIGN_NAME, see syn/config.mk for the reduced builds
PNR_HOME = $(CURDIR)/build/pnr/$(DESIGN_NAME)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(PNR_HOME)

pnr:
	@test -n "$(DESIGN_NAME)" || { echo "pnr: set DESIGN_NAME to a unit module"; exit 1; }
	$(PNR_FLOW)
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl
	python3 syn/report.py layout $(PNR_HOME)/reports/asap7/$(DESIGN_NAME)/base $(DESIGN_NAME)

clean:
	rm -rf build
