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
	COVERAGE=1 bash dv/run_tests.sh

# the bank's unit bench runs beside the top-level suite
test-ct:
	mkdir -p build
	bash dv/ct/unit/bank/run.sh >build/ct-unit-bank.log 2>&1 & unit=$$!; status=0; \
	COVERAGE=1 bash dv/ct/run_tests.sh || status=1; wait $$unit || status=1; \
	echo "bank unit bench:"; cat build/ct-unit-bank.log; exit $$status

# merges the data of the last make test, which runs again when its data is missing or stale
COVERAGE_DATA := build/test/coverage
COVERAGE_SOURCES := rtl/cza_acl.f rtl/cza_acl_top.sv rtl/pkg rtl/prim rtl/lookup rtl/update \
  dv/tb dv/tests dv/model dv/unit dv/formal dv/coverage/cza_cover_points.sv dv/run_tests.sh \
  lint/verilator.vlt

# both blocks are reported even when the first one fails
coverage:
	status=0; $(MAKE) --no-print-directory coverage-acl || status=1; \
	$(MAKE) --no-print-directory coverage-ct || status=1; exit $$status

coverage-acl:
	@if [ ! -f $(COVERAGE_DATA)/complete ] || \
	    [ -n "$$(find $(COVERAGE_SOURCES) -type f -newer $(COVERAGE_DATA)/complete 2>/dev/null | head -1)" ]; then \
	  echo "coverage data missing or older than the sources, running make test-acl"; \
	  $(MAKE) test-acl; \
	fi
	mkdir -p build/coverage
	verilator_coverage --write build/coverage/merged.dat $(COVERAGE_DATA)/*.dat
	python3 dv/coverage/report.py build/coverage/merged.dat $(COVERAGE_DATA)/jobs.txt \
	  | tee build/coverage/report.txt; exit $${PIPESTATUS[0]}

# the flow table's data comes from the coverage run of make test-ct
CT_COVERAGE_RUN := build/ct-dv/run

coverage-ct:
	@python3 dv/ct/coverage/report.py --fresh $(CT_COVERAGE_RUN) >/dev/null || { \
	  echo "flow table coverage data missing or older than the sources, running make test-ct"; \
	  $(MAKE) test-ct; \
	}
	mkdir -p build/coverage
	python3 dv/ct/coverage/report.py $(CT_COVERAGE_RUN) \
	  | tee build/coverage/ct_report.txt; exit $${PIPESTATUS[0]}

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
	TESTS=dv/ct/tests/churn.txt OUT_DIR=build/ct-churn bash dv/ct/run_tests.sh

model:
	status=0; bash dv/murphi/run.sh || status=1; bash dv/ct/murphi/run.sh || status=1; exit $$status

# both blocks run even when the first one fails
formal:
	status=0; bash dv/formal/run.sh acl || status=1; bash dv/formal/run.sh ct || status=1; exit $$status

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

# gate-level checks on a reduced build, because the shipped netlist is too large to simulate.
# it keeps the shipped rows, Bloom words and default sets, so every RAM still maps to a macro
GATE_TUPLES ?= 4
GATE_BANKS ?= 2
GATE_CAM ?= 4
GATE_DIR := build/gate/$(GATE_TUPLES)_$(GATE_BANKS)_$(GATE_CAM)
GATE_NETLIST := $(GATE_DIR)/synth/results/asap7/cza_gate_top/base/1_2_yosys.v
GATE_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(GATE_DIR)/synth NUM_CORES=2 DESIGN_NAME=cza_gate_top \
  CZA_FILE_LIST=$(CURDIR)/$(GATE_DIR)/synth.f \
  VERILOG_TOP_PARAMS="TUPLES $(GATE_TUPLES) BANKS $(GATE_BANKS) CAM_ENTRIES $(GATE_CAM)"
GATE_ENV = GATE_DIR=$(GATE_DIR) GATE_NETLIST=$(GATE_NETLIST) FLOW_HOME=$(FLOW_HOME) \
  GATE_TUPLES=$(GATE_TUPLES) GATE_BANKS=$(GATE_BANKS) GATE_CAM=$(GATE_CAM)

# both checks run even when the first one fails
gates: gate-synth
	status=0; $(MAKE) gate-sim || status=1; $(MAKE) gate-reset || status=1; exit $$status

gate-synth:
	mkdir -p $(GATE_DIR)
	{ sed -e 's|//.*||' $(FILES); echo dv/gate/cza_gate_top.sv; } | awk 'NF' >$(GATE_DIR)/synth.f
	$(GATE_FLOW) synth
	grep -i "cells" $(GATE_DIR)/synth/reports/asap7/cza_gate_top/base/synth_stat.txt | head -1

gate-sim:
	$(GATE_ENV) bash dv/gate/run_sim.sh

gate-reset:
	$(GATE_ENV) bash dv/gate/run_reset.sh

# the flow table's gate-level checks on 2 banks of 64 rows with an event FIFO of 16. the proof
# build's 4 rows and 4 event FIFO entries are below the simulated range and fail bound checks of
# the RTL testbench. a way RAM of 64 rows still maps to macros, in the low words of one macro row
CT_GATE_BANKS ?= 2
CT_GATE_ROWS ?= 64
CT_GATE_EVENTS ?= 16
CT_GATE_INFLIGHT ?= 64
CT_GATE_DIR := build/ct-gate/$(CT_GATE_BANKS)_$(CT_GATE_ROWS)_$(CT_GATE_EVENTS)_$(CT_GATE_INFLIGHT)
CT_GATE_NETLIST := $(CT_GATE_DIR)/synth/results/asap7/cza_ct_gate_top/base/1_2_yosys.v
CT_GATE_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(CT_GATE_DIR)/synth NUM_CORES=2 DESIGN_NAME=cza_ct_gate_top \
  CZA_FILE_LIST=$(CURDIR)/$(CT_GATE_DIR)/synth.f \
  VERILOG_TOP_PARAMS="BANKS $(CT_GATE_BANKS) ROWS $(CT_GATE_ROWS) EVENT_FIFO $(CT_GATE_EVENTS) INFLIGHT $(CT_GATE_INFLIGHT)"
CT_GATE_ENV = CT_GATE_DIR=$(CT_GATE_DIR) CT_GATE_NETLIST=$(CT_GATE_NETLIST) FLOW_HOME=$(FLOW_HOME) \
  CT_GATE_BANKS=$(CT_GATE_BANKS) CT_GATE_ROWS=$(CT_GATE_ROWS) CT_GATE_EVENTS=$(CT_GATE_EVENTS) \
  CT_GATE_INFLIGHT=$(CT_GATE_INFLIGHT)

# both checks run even when the first one fails
ct-gates: ct-gate-synth
	status=0; $(MAKE) ct-gate-sim || status=1; $(MAKE) ct-gate-reset || status=1; exit $$status

# the last cell count of the report is the design total, also in a hierarchical report
ct-gate-synth:
	mkdir -p $(CT_GATE_DIR)
	{ sed -e 's|//.*||' $(CT_FILES); echo dv/ct/gate/cza_ct_gate_top.sv; } | awk 'NF' >$(CT_GATE_DIR)/synth.f
	$(CT_GATE_FLOW) synth
	awk '/ cells$$/ {count = $$1} END {if (count == "") exit 1; print "cells:", count}' \
	  $(CT_GATE_DIR)/synth/reports/asap7/cza_ct_gate_top/base/synth_stat.txt

ct-gate-sim:
	$(CT_GATE_ENV) bash dv/ct/gate/run_sim.sh

ct-gate-reset:
	$(CT_GATE_ENV) bash dv/ct/gate/run_reset.sh

clean:
	rm -rf build
