# Stanger-TTCC build and test

export STG_ROOT := $(CURDIR)
export TMPDIR ?= /tmp
BUILD := $(CURDIR)/build

UNITS := $(sort $(notdir $(wildcard dv/unit/*)))
FILELISTS := rtl/stg_ttcc.f

.PHONY: all lint elab test test-extra test-unit test-top test-cluster formal mutants synth pnr gls clean ci

all: lint elab test

# Verilator and slang lint on every shipped file list
lint:
	@for f in $(FILELISTS); do \
	  echo "== verilator lint $$f"; \
	  verilator --lint-only -Wall rtl/lint.vlt -f $$f --top-module stg_ttcc || exit 1; \
	  echo "== slang $$f"; \
	  slang -q --top stg_ttcc -f $$f || exit 1; \
	done
	@echo "lint passed"

# Yosys elaboration checks: latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@yosys -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl
	@echo "elab passed"

# Unit testbenches and top-level tests, built with line and user coverage of the RTL
# (STG_COVERAGE=0 leaves it out), each run writing build/<testbench>/cov/<test>.dat
test:
	@STG_COVERAGE=$${STG_COVERAGE-1} BUILD=$(BUILD) bash scripts/test_all.sh $(UNITS)

# Runs outside CI, listed in tests_extra.txt: the armed precision and restart runs, 16-byte noise
test-extra:
	@STG_TEST_LIST=tests_extra.txt BUILD=$(BUILD)/extra bash scripts/test_all.sh $(UNITS)

test-unit:
	@bash scripts/run_tests.sh dv/unit/$(UNIT) tb_$(UNIT) $(BUILD)/$(UNIT) $(TEST)

test-top:
	@bash scripts/run_tests.sh dv/top tb_top $(BUILD)/top $(TEST)

test-cluster:
	@bash scripts/run_tests.sh dv/cluster tb_top $(BUILD)/cluster $(TEST)

# SymbiYosys proofs of dv/formal/proofs.txt, in parallel, with one summary line
formal:
	@BUILD=$(BUILD) bash scripts/formal.sh $(PROOF)

# One mutant per job (STG_JOBS, default all cores), each build on one core
mutants:
	@STG_BUILD_JOBS=1 python3 scripts/mutants.py run --jobs $${STG_JOBS:-$$(nproc)}

# Line, branch and cover point coverage from the data of the last make test
.PHONY: coverage
coverage:
	@python3 scripts/coverage.py --build $(BUILD)

# rumur model of startup, integration and membership, outside CI
.PHONY: model
model:
	@bash scripts/run_model.sh $(BUILD)/model

# Deliberate test bugs from dv/faults/planted.tsv, each on a copy, outside CI
.PHONY: planted
planted:
	@bash scripts/planted_fault.sh $(FAULT) $(TEST)

clean:
	rm -rf $(BUILD)

# Everything CI runs, ending with one summary line
ci:
	@STG_COVERAGE=$${STG_COVERAGE-1} bash scripts/ci.sh

# Full-size synthesis with the SRAM macros, timed after floorplan at both corners
ORFS_ARGS = -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(BUILD)/syn FLOW_VARIANT=base
synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	TMPDIR=/tmp TERM=$${TERM:-dumb} $(MAKE) --no-print-directory $(ORFS_ARGS) floorplan
	TMPDIR=/tmp bash scripts/timing_report.sh $(ORFS_ARGS)

# Layout of the blocks at 80 MHz, checked at both corners, outside CI
PNR_BLOCKS ?= guardian msg_handler time_base clock_sync media_access poc membership frame_proc \
  chan_dec chan_enc host_if
PNR_CORES ?= 3
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	@failed=""; \
	for block in $(PNR_BLOCKS); do \
	  args="-C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(BUILD)/syn FLOW_VARIANT=$$block STG_BLOCK=$$block"; \
	  echo "== layout of block $$block"; \
	  TMPDIR=/tmp TERM=$${TERM:-dumb} $(MAKE) --no-print-directory $$args NUM_CORES=$(PNR_CORES) || failed="$$failed $$block"; \
	  TMPDIR=/tmp bash scripts/timing_report.sh --signoff $$args || failed="$$failed $$block"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr FAILED:$$failed"; exit 1; fi; \
	echo "pnr passed"

# Gate-level simulation of the full-size synthesized netlist, outside CI
gls:
	@BUILD=$(BUILD) bash scripts/gls.sh
