# Stanger-TTCC build and test

export STG_ROOT := $(CURDIR)
export TMPDIR ?= /tmp
BUILD := $(CURDIR)/build

UNITS := $(sort $(notdir $(wildcard dv/unit/*)))
FILELISTS := rtl/stg_ttcc.f

.PHONY: all lint elab test test-unit test-top test-cluster formal mutants synth pnr gls clean ci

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

# Unit testbenches and top-level tests
test:
	@BUILD=$(BUILD) bash scripts/test_all.sh $(UNITS)

test-unit:
	@bash scripts/run_tests.sh dv/unit/$(UNIT) tb_$(UNIT) $(BUILD)/$(UNIT) $(TEST)

test-top:
	@bash scripts/run_tests.sh dv/top tb_top $(BUILD)/top $(TEST)

test-cluster:
	@bash scripts/run_tests.sh dv/cluster tb_top $(BUILD)/cluster $(TEST)

# SymbiYosys proofs: decoder single flipped sample, guardian windows
formal:
	@mkdir -p $(BUILD)/formal
	@echo "== formal chan_dec_flip"
	@cd dv/unit/chan_dec/formal && sby -f --prefix $(BUILD)/formal/chan_dec_flip chan_dec_flip.sby >$(BUILD)/formal/chan_dec_flip.log 2>&1 || { tail -20 $(BUILD)/formal/chan_dec_flip.log; exit 1; }
	@grep -h "DONE" $(BUILD)/formal/chan_dec_flip.log
	@echo "== formal guardian_window"
	@cd dv/formal/guardian && sby -f --prefix $(BUILD)/formal/guardian_window guardian_window.sby >$(BUILD)/formal/guardian_window.log 2>&1 || { tail -20 $(BUILD)/formal/guardian_window.log; exit 1; }
	@grep -h "DONE" $(BUILD)/formal/guardian_window.log
	@echo "formal passed"

mutants:
	@python3 scripts/mutants.py run

# rumur model of startup, integration and membership, outside CI
.PHONY: model
model:
	@bash scripts/run_model.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

# Everything CI runs, ending with one summary line
ci:
	@bash scripts/ci.sh

# Full-size synthesis with the SRAM macros, timed after floorplan at both corners
ORFS_ARGS = -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(BUILD)/syn FLOW_VARIANT=base
synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
	TMPDIR=/tmp TERM=$${TERM:-dumb} $(MAKE) --no-print-directory $(ORFS_ARGS) floorplan
	TMPDIR=/tmp bash scripts/timing_report.sh $(ORFS_ARGS)

# Layout of the blocks at 80 MHz, checked at both corners, outside CI
PNR_BLOCKS ?= guardian msg_handler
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
