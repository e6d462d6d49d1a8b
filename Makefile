# =============================================================================
# Makefile
# Lint, tests, structural check and mutants of Lorgues-RoIB
# =============================================================================

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(ROOT)/tools/tools.mk

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

# -----------------------------------------------------------------------------
# Builds: top module, file list, further files or defines
# -----------------------------------------------------------------------------

BUILD_d       := lrb_top rtl/lrb_d.f
BUILD_r       := lrb_top rtl/lrb_r.f
BUILD_reduced := lrb_top rtl/lrb_d.f +define+LRB_CFG_REDUCED
BUILD_reduced_r := lrb_top rtl/lrb_r.f +define+LRB_CFG_REDUCED
BUILD_formal  := lrb_top rtl/lrb_d.f +define+LRB_CFG_FORMAL
BUILD_regfile_block := regfile_block syn/pnr/regfile_block/regfile_block.f

LINT_BUILDS := d r reduced reduced_r formal
ELAB_BUILDS := d r reduced reduced_r

# -----------------------------------------------------------------------------
# Options
# -----------------------------------------------------------------------------

# One test or a comma-separated list: make test T=wrappers
T ?=
# SIM=verilator runs the tests in Verilator instead of the default simulator
SIM ?=
JOBS ?= $(shell nproc)

FORMAT_FILES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' 2> /dev/null | sort)

.PHONY: all ci lint test test-long elab model mutants coverage formal synth synth-unit pnr pnr-antenna pnr-block \
        format format-check tool-versions clean print-tools

all: ci

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------

# Every step runs even after a failure, so one run reports them all.
ci:
	@failed=""; \
	for step in lint test elab mutants coverage formal; do \
	  echo "=== make $$step"; \
	  $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "=== ci FAILED:$$failed"; exit 1; fi; \
	echo "=== ci passed"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint:
	@failed=""; \
	for build in $(LINT_BUILDS); do \
	  case $$build in \
	    d) args="$(BUILD_d)" ;; \
	    r) args="$(BUILD_r)" ;; \
	    reduced) args="$(BUILD_reduced)" ;; \
	    reduced_r) args="$(BUILD_reduced_r)" ;; \
	    formal) args="$(BUILD_formal)" ;; \
	  esac; \
	  scripts/lint $$build $$args || failed="$$failed $$build"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "lint FAILED:$$failed"; exit 1; fi

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

test:
	SIM=$(SIM) scripts/run_tests --jobs $(JOBS) $(T)

# Long runs, outside continuous integration
test-long:
	SIM=$(SIM) scripts/run_tests --manifest long_tests.txt --timeout 3600 \
	  --build-dir build/test-long --jobs $(JOBS) $(T)

# -----------------------------------------------------------------------------
# Structural check by synthesis
# -----------------------------------------------------------------------------

elab:
	@failed=""; \
	for build in $(ELAB_BUILDS); do \
	  case $$build in \
	    d) args="$(BUILD_d)" ;; \
	    r) args="$(BUILD_r)" ;; \
	    reduced) args="$(BUILD_reduced)" ;; \
	    reduced_r) args="$(BUILD_reduced_r)" ;; \
	  esac; \
	  $(ELAB_CMD) $$build $$args || failed="$$failed $$build"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "elab FAILED:$$failed"; exit 1; fi

# -----------------------------------------------------------------------------
# Protocol models, mutants, synthesis
# -----------------------------------------------------------------------------

model:
	$(MAKE) -C model

mutants:
	scripts/run_mutants --jobs $(JOBS) --timeout 120

# Line and branch coverage of the RTL over dv/**/tests.txt, in Verilator
coverage:
	scripts/coverage --jobs $(JOBS) $(T)

# SymbiYosys proofs at the formal configuration
formal:
	scripts/formal

# Full-size builds at the slow corner, against syn/lrb_top.sdc
include $(ROOT)/syn/asap7.mk

synth:
	@failed=""; \
	for build in $(SYN_BUILDS); do \
	  case $$build in \
	    d) args="$(BUILD_d)" ;; \
	    r) args="$(BUILD_r)" ;; \
	  esac; \
	  $(SYNTH_CMD) $$build $$args || failed="$$failed $$build"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "synth FAILED:$$failed"; exit 1; fi

# One unit alone at the full configuration: make synth-unit UNIT=lrb_dispatch
UNIT ?=

synth-unit:
	@if [[ -z "$(UNIT)" || ! -f syn/unit/$(UNIT).f ]]; then \
	  echo "synth-unit: set UNIT to a unit with a file list in syn/unit"; exit 1; \
	fi
	SYN_UNIT=1 $(SYNTH_CMD) unit_$(UNIT) $(UNIT) syn/unit/$(UNIT).f

# Layout of the reduced builds with its sign-off checks, equivalence of each
# routed netlist and the netlist tests, outside continuous integration
PNR_BUILDS := reduced reduced_r

pnr:
	@failed=""; start=$$(date +%s); \
	for build in $(PNR_BUILDS); do \
	  case $$build in \
	    reduced) args="$(BUILD_reduced)"; units="$(SYN_UNITS)" ;; \
	    reduced_r) args="$(BUILD_reduced_r)"; units="$(SYN_UNITS_R)" ;; \
	  esac; \
	  if SYN_UNITS="$$units" $(PNR_CMD) $$build $$args; then \
	    syn/pnr/check_reports build/pnr/$$build/flow/reports/asap7/$$build/base \
	      build/pnr/$$build/flow/logs/asap7/$$build/base $$build || failed="$$failed $$build"; \
	    $(EQUIV_CMD) $$build $$args || failed="$$failed $$build-equivalence"; \
	  else \
	    failed="$$failed $$build"; \
	    [[ ! -s build/pnr/$$build/synth/netlist.v ]] || \
	      EQUIV_PARTS=synth $(EQUIV_CMD) $$build $$args || failed="$$failed $$build-equivalence"; \
	  fi; \
	done; \
	$(GATE_SIM_CMD) reduced build/pnr/reduced/synth/netlist.v dv/gate/gate_tb.f lrb_gate_tb || \
	  failed="$$failed netlist-test"; \
	$(GATE_SIM_CMD) reduced_r build/pnr/reduced_r/synth/netlist.v dv/gate/gate_r_tb.f lrb_gate_r_tb || \
	  failed="$$failed netlist-test-r"; \
	echo "pnr: wall time $$(($$(date +%s) - start)) s"; \
	if [[ -n "$$failed" ]]; then echo "pnr FAILED:$$failed"; exit 1; fi; \
	echo "pnr passed"

# Antenna sign-off of the layouts that make pnr left: the judgement of make
# pnr and a rule to check against on some layer and a gate area on some pin
pnr-antenna:
	@failed=""; \
	for build in $(PNR_BUILDS); do \
	  syn/pnr/check_reports --antenna-signoff build/pnr/$$build/flow/reports/asap7/$$build/base \
	    build/pnr/$$build/flow/logs/asap7/$$build/base $$build || failed="$$failed $$build"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "pnr-antenna FAILED:$$failed"; exit 1; fi

# Register files ringed by flops, laid out with the settings of the reduced
# builds, to check their pin access in a minute or two
pnr-block:
	@SYN_UNITS=regfile_block_ring $(PNR_CMD) regfile_block $(BUILD_regfile_block)
	@syn/pnr/check_reports build/pnr/regfile_block/flow/reports/asap7/regfile_block/base \
	  build/pnr/regfile_block/flow/logs/asap7/regfile_block/base regfile_block
	@$(EQUIV_CMD) regfile_block $(BUILD_regfile_block)

# -----------------------------------------------------------------------------
# Formatting
# -----------------------------------------------------------------------------

format:
	verible-verilog-format --inplace $(FORMAT_FILES)

format-check:
	@verible-verilog-format --verify --inplace $(FORMAT_FILES) || \
	  { echo "format-check: files above need make format"; exit 1; }
	@echo "format-check: clean"

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------

tool-versions:
	@$(TOOL_VERSIONS)
	@verilator --version
	@slang --version
	@sby --version
	@verible-verilog-format --version | head -1

clean:
	rm -rf build

print-tools:
	@echo $(TOOLS_NEEDED)
