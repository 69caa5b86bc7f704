SHELL := /bin/bash
TOP := cza_acl_top
FILES := rtl/cza_acl.f
export TMPDIR := /tmp

.PHONY: lint test test-full elab mutants model clean

lint:
	verilator --lint-only -Wall lint/verilator.vlt -f $(FILES) --top-module $(TOP)
	slang -q -f $(FILES) --top $(TOP)

test:
	bash dv/run_tests.sh

test-full:
	TESTS=dv/tests/tests_full.txt bash dv/run_tests.sh

elab:
	mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -s syn/elab.ys
	@! grep -n "asynchronous load value missing" build/elab/yosys.log
	@echo "elab: no latch, loop, undriven or multiply driven net, every reset flop has its value"

mutants:
	bash dv/mutants/run_mutants.sh

model:
	bash dv/murphi/run.sh

clean:
	rm -rf build
