SHELL := /bin/bash
TOP := cza_acl_top
FILES := rtl/cza_acl.f
export TMPDIR := /tmp

.PHONY: lint lint-shipped lint-ct test test-acl test-ct elab coverage coverage-acl coverage-ct mutants model ct-churn formal synth pnr \
  gates gate-synth gate-sim gate-reset ct-gates ct-gate-synth ct-gate-sim ct-gate-reset clean

# the shipped build, then the ends of the parameter ranges and the proof build
RANGES := 8,4,16 32,4,16 8,16,64 24,12,32 4,2,4

# connection-tracking flow table: banks, rows per way, event FIFO entries, requests in flight
CT_TOP := cza_ct_top
CT_FILES := rtl/ct/cza_ct.f
CT_RANGES := 4,64,16,64 16,512,64,64 8,128,32,32 2,4,4,16

# the shipped build and each range lint as their own targets, so they run side by side
LINT_JOBS ?= $(shell nproc)
comma := ,
LINT_TARGETS := lint-shipped $(addprefix lint-range-,$(subst $(comma),_,$(RANGES))) \
  lint-ct $(addprefix lint-ct-range-,$(subst $(comma),_,$(CT_RANGES)))

lint:
	@$(MAKE) --no-print-directory -j $(LINT_JOBS) -O $(LINT_TARGETS)

lint-shipped:
	verilator --lint-only -Wall lint/verilator.vlt -f $(FILES) --top-module $(TOP)
	slang -q -f $(FILES) --top $(TOP)

lint-range-%:
	@IFS=_ read -r tuples banks cam <<< "$*"; \
	echo "lint at $$tuples tuples, $$banks banks, $$cam CAM entries"; \
	verilator --lint-only -Wall lint/verilator.vlt -f $(FILES) lint/cza_lint_top.sv \
	  --top-module cza_lint_top -GTUPLES=$$tuples -GBANKS=$$banks -GCAM_ENTRIES=$$cam && \
	slang -q -f $(FILES) lint/cza_lint_top.sv --top cza_lint_top \
	  -G TUPLES=$$tuples -G BANKS=$$banks -G CAM_ENTRIES=$$cam

lint-ct:
	verilator --lint-only -Wall lint/verilator.vlt lint/ct_verilator.vlt -f $(CT_FILES) --top-module $(CT_TOP)
	slang -q -f $(CT_FILES) --top $(CT_TOP)

lint-ct-range-%:
	@IFS=_ read -r banks rows events inflight <<< "$*"; \
	echo "lint at $$banks banks, $$rows rows, $$events event FIFO entries, $$inflight in flight"; \
	verilator --lint-only -Wall lint/verilator.vlt lint/ct_verilator.vlt -f $(CT_FILES) \
	  lint/cza_ct_lint_top.sv --top-module cza_ct_lint_top -GBANKS=$$banks -GROWS=$$rows \
	  -GEVENT_FIFO=$$events -GINFLIGHT=$$inflight && \
	slang -q -f $(CT_FILES) lint/cza_ct_lint_top.sv --top cza_ct_lint_top \
	  -G BANKS=$$banks -G ROWS=$$rows -G EVENT_FIFO=$$events -G INFLIGHT=$$inflight

# both suites run even when the first one fails
test:
	status=0; $(MAKE) --no-print-directory test-acl || status=1; \
	$(MAKE) --no-print-directory test-ct || status=1; exit $$status

test-acl:
	COVERAGE=1 bash dv/run_tests.sh acl

test-ct:
	COVERAGE=1 bash dv/run_tests.sh ct

# both blocks are reported even when the first one fails
coverage:
	status=0; $(MAKE) --no-print-directory coverage-acl || status=1; \
	$(MAKE) --no-print-directory coverage-ct || status=1; exit $$status

# merges the data of the last make test-acl or test-ct, which runs again when its data is
# missing or older than the sources
coverage-acl coverage-ct: coverage-%:
	@python3 dv/coverage/report.py --block $* --fresh >/dev/null || { \
	  echo "$* coverage data missing or older than the sources, running make test-$*"; \
	  $(MAKE) test-$*; \
	}
	mkdir -p build/coverage
	python3 dv/coverage/report.py --block $* | tee build/coverage/$*_report.txt; exit $${PIPESTATUS[0]}

elab:
	mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -s syn/elab.ys
	@! grep -n "asynchronous load value missing" build/elab/yosys.log
	yosys -q -l build/elab/ct_yosys.log -s syn/ct_elab.ys
	@! grep -n "asynchronous load value missing" build/elab/ct_yosys.log
	@echo "elab: no latch, loop, undriven or multiply driven net, every reset flop has its value"

# both blocks run even when the first one fails
mutants:
	status=0; bash dv/mutants/run_mutants.sh || status=1; \
	BLOCK=ct bash dv/mutants/run_mutants.sh || status=1; exit $$status

# churn at 90% occupancy on three seeds, 40,000 creations each, outside CI
ct-churn:
	TESTS=dv/ct/tests/churn.txt OUT_DIR=build/ct-churn SKIP_UNITS=1 bash dv/run_tests.sh ct

model:
	status=0; bash dv/murphi/run.sh acl || status=1; bash dv/murphi/run.sh ct || status=1; exit $$status

# both blocks' tasks share one job pool (FORMAL_JOBS, by default the number of cores)
formal:
	bash dv/formal/run.sh acl ct

FLOW_HOME ?= /opt/orfs/flow
# another top (DESIGN_NAME=cza_ct_bank), folder (SYNTH_HOME) or core count (NUM_CORES) can be given
SYNTH_TOP = $(or $(DESIGN_NAME),$(TOP))
SYNTH_HOME ?= build/synth
NUM_CORES ?= $(shell nproc)
SYNTH_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(abspath $(SYNTH_HOME)) NUM_CORES=$(NUM_CORES) DESIGN_NAME=$(SYNTH_TOP)

synth:
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl
	python3 syn/report.py synth $(SYNTH_HOME)/reports/asap7/$(SYNTH_TOP)/base $(SYNTH_TOP)

# one unit per run, named by DESIGN_NAME, see syn/config.mk for the reduced builds
PNR_HOME = $(CURDIR)/build/pnr/$(DESIGN_NAME)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(PNR_HOME)

pnr:
	@test -n "$(DESIGN_NAME)" || { echo "pnr: set DESIGN_NAME to a unit module"; exit 1; }
	$(PNR_FLOW)
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl
	python3 syn/report.py layout $(PNR_HOME)/reports/asap7/$(DESIGN_NAME)/base $(DESIGN_NAME)

# gate-level checks on reduced builds, because the shipped netlists are too large to simulate.
# the lookup engine's keeps the shipped rows, Bloom words and default sets, so every RAM still
# maps to a macro
GATE_TUPLES ?= 4
GATE_BANKS ?= 2
GATE_CAM ?= 4

# the flow table's runs on 2 banks of 64 rows with an event FIFO of 16. the proof build's 4
# rows and 4 event FIFO entries are below the simulated range and fail bound checks of the RTL
# testbench. a way RAM of 64 rows still maps to macros, in the low words of one macro row
CT_GATE_BANKS ?= 2
CT_GATE_ROWS ?= 64
CT_GATE_EVENTS ?= 16
CT_GATE_INFLIGHT ?= 64

gates gate-synth gate-sim gate-reset: BLOCK := acl
ct-gates ct-gate-synth ct-gate-sim ct-gate-reset: BLOCK := ct

GATE_acl := gate
GATE_DIR_acl := build/gate/$(GATE_TUPLES)_$(GATE_BANKS)_$(GATE_CAM)
GATE_TOP_acl := cza_gate_top
GATE_FILES_acl := $(FILES) dv/gate/cza_gate_top.sv
GATE_PARAMS_acl := TUPLES=$(GATE_TUPLES) BANKS=$(GATE_BANKS) CAM_ENTRIES=$(GATE_CAM)

GATE_ct := ct-gate
GATE_DIR_ct := build/ct-gate/$(CT_GATE_BANKS)_$(CT_GATE_ROWS)_$(CT_GATE_EVENTS)_$(CT_GATE_INFLIGHT)
GATE_TOP_ct := cza_ct_gate_top
GATE_FILES_ct := $(CT_FILES) dv/ct/gate/cza_ct_gate_top.sv
GATE_PARAMS_ct := BANKS=$(CT_GATE_BANKS) ROWS=$(CT_GATE_ROWS) EVENT_FIFO=$(CT_GATE_EVENTS) \
  INFLIGHT=$(CT_GATE_INFLIGHT)

GATE_DIR = $(GATE_DIR_$(BLOCK))
GATE_TOP = $(GATE_TOP_$(BLOCK))
GATE_PARAMS = $(GATE_PARAMS_$(BLOCK))
GATE_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(GATE_DIR)/synth NUM_CORES=2 DESIGN_NAME=$(GATE_TOP) \
  CZA_FILE_LIST=$(CURDIR)/$(GATE_DIR)/synth.f VERILOG_TOP_PARAMS="$(subst =, ,$(GATE_PARAMS))"
GATE_ENV = GATE_DIR=$(GATE_DIR) GATE_NETLIST=$(GATE_DIR)/synth/results/asap7/$(GATE_TOP)/base/1_2_yosys.v \
  GATE_PARAMS="$(GATE_PARAMS)" FLOW_HOME=$(FLOW_HOME)

# both checks run even when the first one fails
gates: gate-synth
ct-gates: ct-gate-synth
gates ct-gates:
	status=0; $(MAKE) $(GATE_$(BLOCK))-sim || status=1; $(MAKE) $(GATE_$(BLOCK))-reset || status=1; \
	exit $$status

# the file list is written out with the gate top, and the last cell count of the report is
# the design total, also in a hierarchical report
gate-synth ct-gate-synth:
	mkdir -p $(GATE_DIR)
	{ sed -e 's|//.*||' $(firstword $(GATE_FILES_$(BLOCK))); echo $(lastword $(GATE_FILES_$(BLOCK))); } \
	  | awk 'NF' >$(GATE_DIR)/synth.f
	$(GATE_FLOW) synth
	awk '/ cells$$/ {count = $$1} END {if (count == "") exit 1; print "cells:", count}' \
	  $(GATE_DIR)/synth/reports/asap7/$(GATE_TOP)/base/synth_stat.txt

gate-sim ct-gate-sim:
	$(GATE_ENV) bash dv/gate/run_sim.sh $(BLOCK)

gate-reset ct-gate-reset:
	$(GATE_ENV) bash dv/gate/run_reset.sh $(BLOCK)

clean:
	rm -rf build
