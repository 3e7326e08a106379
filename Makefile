# Huntite-TL and Huntite-DLL build and check targets.

SHELL := /bin/bash
.DEFAULT_GOAL := all
BUILD ?= build
TOP := hnt_top
RTL_F := rtl/hnt_top.f
RTL_MACRO_F := rtl/hnt_top_macros.f
DLL_TOP := hnt_dll_top
DLL_F := rtl/hnt_dll_top.f
DLL_MACRO_F := rtl/hnt_dll_top_macros.f
DLL_LAYOUT_F := syn/layout/hnt_dll_units.f
DLL_TEST_LISTS := $(sort $(wildcard dv/dll/unit/*/tests.txt)) $(wildcard dv/dll/tests.txt dv/dll/tests_extra.txt)
DLL_KNOWN := $(wildcard dv/dll/known_failures.txt)
TEST_LISTS := $(sort $(wildcard dv/unit/*/tests.txt)) $(wildcard dv/tests/tests.txt dv/tests/directed.txt dv/tests/errors.txt dv/tests/review.txt dv/tests/review2.txt dv/tests/review3.txt dv/tests/tx.txt)

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gatesim.mk
-include formal/formal.mk
-include dv/coverage/coverage.mk
-include dv/mutants/mutants.mk
-include model/model.mk
-include dv/vectors/vectors.mk
-include dv/regress/regress.mk

TEST_LISTS += $(wildcard dv/tests/log.txt)

.PHONY: all ci ci-checks ci-coverage lint test test-dll elab coverage formal mutants model model-deps synth synth-tl synth-dll pnr gatesim clean

all: ci

# CONTINUOUS INTEGRATION
# The targets run one after another and each prints its time. With
# CI_COVERAGE=1, coverage runs beside them on CI_COVERAGE_JOBS cores, because
# the build of its top-level model is the longest single step.
CI_COVERAGE ?= 1
CI_COVERAGE_JOBS ?= 4
CI_TARGETS := lint elab formal mutants test

ifeq ($(CI_COVERAGE),1)
ci:
	$(MAKE) --no-print-directory -j 2 --output-sync=recurse ci-coverage ci-checks
else
ci: ci-checks
endif

ci-checks:
	@for target in $(CI_TARGETS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$target || exit 1; \
	  echo "ci: $$target took $$(( $$(date +%s) - start )) s"; \
	done

ci-coverage:
	@start=$$(date +%s); \
	JOBS=$(CI_COVERAGE_JOBS) $(MAKE) --no-print-directory coverage; \
	status=$$?; \
	echo "ci: coverage took $$(( $$(date +%s) - start )) s"; \
	exit $$status

# LINT
lint:
	verilator --lint-only -Wall lint/verilator.vlt -F $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall lint/verilator.vlt -F $(RTL_MACRO_F) --top-module $(TOP)
	slang --quiet -F $(RTL_F) --top $(TOP)
	slang --quiet -F $(RTL_MACRO_F) --top $(TOP)
	verilator --lint-only -Wall lint/verilator.vlt -F $(DLL_F) --top-module $(DLL_TOP)
	verilator --lint-only -Wall lint/verilator.vlt -F $(DLL_MACRO_F) --top-module $(DLL_TOP)
	slang --quiet -F $(DLL_F) --top $(DLL_TOP)
	slang --quiet -F $(DLL_MACRO_F) --top $(DLL_TOP)
	verilator --lint-only -Wall lint/verilator.vlt -F $(DLL_LAYOUT_F) --top-module hnt_dll_lcrc_rx
	slang --quiet -F $(DLL_LAYOUT_F) --top hnt_dll_lcrc_rx

# TESTS
# Both blocks run in one call, with one list of known failures.
KNOWN_ALL := $(BUILD)/known_failures.txt

$(KNOWN_ALL): dv/known_failures.txt $(DLL_KNOWN)
	mkdir -p $(BUILD)
	cat $^ > $@

test: $(KNOWN_ALL)
	SIM_RUN=$(SIM_RUN) dv/run_tests.sh $(BUILD)/test $(KNOWN_ALL) $(TEST_LISTS) $(DLL_TEST_LISTS)

test-dll: $(KNOWN_ALL)
	SIM_RUN=$(SIM_RUN) dv/run_tests.sh $(BUILD)/test-dll $(KNOWN_ALL) $(DLL_TEST_LISTS)

# ELABORATION BY SYNTHESIS
elab:
	$(ELAB_CMD) -F $(RTL_F)
	$(ELAB_DLL_CMD) -F $(DLL_F)

# The protocol models need rumur, a Debian package
model: model-deps
model-deps:
	command -v rumur >/dev/null || (apt-get update && apt-get install -y rumur)

clean:
	rm -rf $(BUILD)
