# Huntite-TL build and check targets.

SHELL := /bin/bash
.DEFAULT_GOAL := all
BUILD ?= build
TOP := hnt_top
RTL_F := rtl/hnt_top.f
RTL_MACRO_F := rtl/hnt_top_macros.f
TEST_LISTS := $(sort $(wildcard dv/unit/*/tests.txt)) $(wildcard dv/tests/tests.txt dv/tests/directed.txt dv/tests/errors.txt dv/tests/review.txt dv/tests/review2.txt dv/tests/tx.txt)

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

.PHONY: all ci lint test elab coverage formal mutants model model-deps synth pnr gatesim clean

all: ci

ci: lint elab formal mutants test

# LINT
lint:
	verilator --lint-only -Wall lint/verilator.vlt -F $(RTL_F) --top-module $(TOP)
	verilator --lint-only -Wall lint/verilator.vlt -F $(RTL_MACRO_F) --top-module $(TOP)
	slang --quiet -F $(RTL_F) --top $(TOP)
	slang --quiet -F $(RTL_MACRO_F) --top $(TOP)

# TESTS
test:
	SIM_RUN=$(SIM_RUN) dv/run_tests.sh $(BUILD)/test dv/known_failures.txt $(TEST_LISTS)

# ELABORATION BY SYNTHESIS
elab:
	$(ELAB_CMD) -F $(RTL_F)

# The protocol models need rumur, a Debian package
model: model-deps
model-deps:
	command -v rumur >/dev/null || (apt-get update && apt-get install -y rumur)

clean:
	rm -rf $(BUILD)
