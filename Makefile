# =============================================================================
# Makefile : build, lint, test and implementation targets
# =============================================================================

SHELL       := /bin/bash
BUILD       ?= build
TOP         := opd_top
RTL_F       := rtl/opd_top.f
JOBS        ?= $(shell nproc)
MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$((n < 3 ? n : 3)))

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

.PHONY: all ci lint test unit coverage elab synth pnr netlist model formal mutants clean

all: lint test elab

# Per-landing CI
# The test binary is built once with coverage, so its logs serve test,
# coverage and the mutant reference. Lint, elab, formal and the unit
# testbenches run beside it from the start, and their output is printed at
# the end. The mutant builds start from its objects after the test list. A
# coverage miss named in the known-issues list is reported without failing
# the run.
ci:
	@mkdir -p $(BUILD)
	@for target in lint elab formal unit; do \
	  start=$$SECONDS; $(MAKE) --no-print-directory $$target || echo "ci: $$target failed"; \
	  echo "ci: $$target took $$((SECONDS - start)) s"; \
	done > $(BUILD)/ci_checks.log 2>&1 & checks=$$!; \
	status=0; start=$$SECONDS; \
	COVERAGE=1 BUILD_DIR=$(BUILD)/tb JOBS=$(JOBS) dv/run_tests.sh || status=1; \
	echo "ci: test build and list took $$((SECONDS - start)) s"; start=$$SECONDS; \
	python3 dv/coverage.py --known dv/tests/cases/known_issues.list $(BUILD)/tb || status=1; \
	echo "ci: coverage report took $$((SECONDS - start)) s"; start=$$SECONDS; \
	MUTANT_BASE=$(BUILD)/tb MUTANT_REFERENCE=$(BUILD)/tb MUTANT_JOBS=$(MUTANT_JOBS) \
	  $(MAKE) --no-print-directory mutants || status=1; \
	echo "ci: mutants took $$((SECONDS - start)) s"; \
	wait $$checks || status=1; \
	cat $(BUILD)/ci_checks.log; \
	! grep -q '^ci: .* failed$$' $(BUILD)/ci_checks.log || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	$(SLANG) -f $(RTL_F) --top $(TOP)
	$(VERILATOR) --lint-only -Wall -DOPD_ASAP7_MACROS -f rtl/opd_top_asap7.f --top-module $(TOP)
	$(SLANG) -DOPD_ASAP7_MACROS -f rtl/opd_top_asap7.f --top $(TOP)
	@echo "lint: clean"

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------

test: unit
	BUILD_DIR=$(BUILD)/tb JOBS=$(JOBS) dv/run_tests.sh

unit:
	dv/unit/bank_timing/run.sh $(BUILD)/unit_bank_timing
	dv/unit/cmd_queue/run.sh $(BUILD)/unit_cmd_queue
	dv/unit/maint/run.sh $(BUILD)/unit_maint
	dv/unit/axi_port/run.sh $(BUILD)/unit_axi_port

# Coverage of rtl/ over the test list
coverage:
	@status=0; \
	COVERAGE=1 BUILD_DIR=$(BUILD)/cov JOBS=$(JOBS) dv/run_tests.sh || status=1; \
	python3 dv/coverage.py $(BUILD)/cov || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: clean"

# -----------------------------------------------------------------------------
# Synthesis, timing and layout for ASAP7
# -----------------------------------------------------------------------------

synth:
	syn/run_synth.sh $(BUILD)/synth

# Unit netlists in the RTL top for smoke, and each from X in Icarus
netlist:
	dv/netlist/run.sh $(BUILD)/netlist

# Layout of each unit in syn/pnr_units.txt at both corners
pnr:
	syn/run_pnr.sh $(BUILD)/pnr

# -----------------------------------------------------------------------------
# Protocol models, formal proofs and mutants
# -----------------------------------------------------------------------------

model:
	model/run.sh $(BUILD)/model

formal:
	formal/bank_timing/run.sh $(BUILD)/formal prove
	formal/rd_queue/run.sh $(BUILD)/formal_rd_queue
	formal/age_matrix/run.sh $(BUILD)/formal_age_matrix

mutants:
	mutants/run.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
