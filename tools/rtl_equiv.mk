# Equivalence of two RTL versions of one module, for a rework that must keep
# its behaviour (a module split, say). The old version is synthesized by
# gatesyn with same-polarity registers, and eqcheck proves the new RTL equal to
# that netlist. Included by tools.mk; the libraries and macros are synth.mk's.
#
#   make rtl-equiv EQUIV_TOP=hnt_tx_arb EQUIV_OLD_F=old/rtl/hnt_top_macros.f \
#     EQUIV_NEW_F=rtl/hnt_top_macros.f
#
# Both lists must reach the macros' files and define HNT_MACROS, as
# rtl/hnt_top_macros.f does, so that both sides see the same black boxes.
# Only exit 0 of the checker counts as a pass. An undecided or timed-out check
# fails the target.

EQUIV_TOP ?=
EQUIV_OLD_F ?=
EQUIV_NEW_F ?=
EQUIV_DIR ?= $(BUILD)/rtl_equiv/$(EQUIV_TOP)
EQUIV_THREADS ?= 4
EQUIV_WALL ?= 1800
EQUIV_ABS_DIR = $(abspath $(EQUIV_DIR))
equiv_empty :=
equiv_comma := ,
EQUIV_LIB_LIST = $(subst $(equiv_empty) ',$(equiv_comma) ',$(foreach lib,$(SYNTH_LIBS),'$(lib)'))

.PHONY: rtl-equiv

# synth.tcl keeps every register in its own polarity, which the check needs,
# and the grep stops the target if that setting is ever dropped.
rtl-equiv:
	@test -n "$(EQUIV_TOP)" || { echo "rtl-equiv: EQUIV_TOP is not set"; exit 1; }
	@test -f "$(EQUIV_OLD_F)" || { echo "rtl-equiv: EQUIV_OLD_F '$(EQUIV_OLD_F)' is missing"; exit 1; }
	@test -f "$(EQUIV_NEW_F)" || { echo "rtl-equiv: EQUIV_NEW_F '$(EQUIV_NEW_F)' is missing"; exit 1; }
	rm -rf $(EQUIV_ABS_DIR)
	mkdir -p $(EQUIV_ABS_DIR)/old $(EQUIV_ABS_DIR)/eq/in
	set -o pipefail; $(SYNTH_CMD) tools/synth.tcl \
		-top $(EQUIV_TOP) \
		-f $(abspath $(EQUIV_OLD_F)) \
		-sdc $(SYNTH_SDC) \
		-out $(EQUIV_ABS_DIR)/old \
		-stages $(EQUIV_ABS_DIR)/old/stages \
		-threads $(EQUIV_THREADS) \
		-memory_limit $(SYNTH_MEMORY_LIMIT) \
		-reset rst_n \
		$(foreach lib,$(SYNTH_LIBS),-lib $(lib)) \
		$(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
		$(foreach macro,$(SYNTH_MACROS),-blackbox $(macro)) \
		> $(EQUIV_ABS_DIR)/old/synth.log 2>&1
	grep -q -- '-same_polarity' tools/synth.tcl
	gatesyn ref --top $(EQUIV_TOP) \
		$(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
		$(foreach macro,$(SYNTH_MACROS),--blackbox $(macro)) \
		--findings $(EQUIV_ABS_DIR)/eq/in/findings.txt \
		-o $(EQUIV_ABS_DIR)/eq/in/ref.v -F $(abspath $(EQUIV_NEW_F)) \
		> $(EQUIV_ABS_DIR)/eq/ref.log 2>&1
	cp $(EQUIV_ABS_DIR)/old/$(EQUIV_TOP).v $(EQUIV_ABS_DIR)/eq/in/old.v
	cp -r $(EQUIV_ABS_DIR)/old/stages $(EQUIV_ABS_DIR)/eq/in/stages
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/old.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQUIV_TOP)'"; \
	  echo "verilog_design2_top: '$(EQUIV_TOP)'"; \
	  echo "liberty_files: [$(EQUIV_LIB_LIST)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(EQUIV_THREADS)"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "report_json: report.json"; \
	} > $(EQUIV_ABS_DIR)/eq/job.yaml
	cd $(EQUIV_ABS_DIR)/eq && $(EQ_CMD) --config job.yaml > check.log 2>&1; \
	status=$$?; echo "exit $$status" > exit.txt; tail -n 20 check.log; \
	echo "rtl-equiv $(EQUIV_TOP): checker exit $$status"; exit $$status
