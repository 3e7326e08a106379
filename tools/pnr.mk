# Layout of each unit under the OpenROAD flow scripts, with synthesis and
# equivalence checking around it. Included by the top Makefile after synth.mk.

PNR_DIR ?= $(BUILD)/pnr
PNR_TL_UNITS = hnt_cfg_ctl hnt_msg_err hnt_rx_parse hnt_completer hnt_tx_req hnt_tx_arb hnt_rx_fc hnt_tag_cpl
PNR_DLL_UNITS = hnt_dll_ctl hnt_dll_rx_dllp hnt_dll_fc hnt_dll_tx_frame hnt_dll_lcrc hnt_dll_replay \
	hnt_dll_lcrc_rx hnt_dll_rx_check hnt_dll_tx_mux
PNR_ALL_UNITS = $(PNR_TL_UNITS) $(PNR_DLL_UNITS)
PNR_UNITS ?= $(PNR_ALL_UNITS)
PNR_CORES ?= 4
PNR_JOBS ?= 1
PNR_CONFIG := $(CURDIR)/syn/layout/config.mk
PNR_EQ_WALL ?= 1800
PNR_UNIT_DIR = $(abspath $(PNR_DIR)/$(PNR_UNIT))
PNR_EQ_LIBS = $(SYNTH_LIBS)
PNR_RESULTS = $(PNR_UNIT_DIR)/results/asap7/$(PNR_UNIT)/base
# A unit of Huntite-DLL is read with the layout's file list, which adds the
# receive-side LCRC unit as hnt_dll_top sets its parameters.
PNR_UNIT_F = $(if $(filter $(PNR_UNIT),$(PNR_TL_UNITS)),$(RTL_MACRO_F),$(DLL_LAYOUT_F))
pnr_empty :=
pnr_comma := ,
PNR_EQ_LIB_LIST = $(subst $(pnr_empty) ',$(pnr_comma) ',$(foreach lib,$(PNR_EQ_LIBS),'$(lib)'))

.PHONY: pnr pnr-unit pnr-synth pnr-flow pnr-eq

# PNR_JOBS units run at once, each with PNR_CORES cores, and they start in the
# order of PNR_UNITS. A unit that fails still lets the others run, and the
# summary then reads every unit's reports. PNR_UNITS may reorder the units but
# must name each of them, and pnr-unit lays out one alone.
pnr:
	@if [ "$(sort $(PNR_UNITS))" != "$(sort $(PNR_ALL_UNITS))" ]; then \
	  echo "pnr: PNR_UNITS must name every unit: $(PNR_ALL_UNITS)" >&2; exit 1; fi
	mkdir -p $(PNR_DIR)
	set -o pipefail; status=0; \
	printf '%s\n' $(PNR_UNITS) \
	  | xargs -P $(PNR_JOBS) -I '{}' $(MAKE) --no-print-directory pnr-unit PNR_UNIT='{}' \
	  || status=1; \
	python3 syn/layout/read_reports.py --require-met $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)) \
	  | tee $(PNR_DIR)/summary.txt || status=1; \
	exit $$status

pnr-unit:
	test -n "$(PNR_UNIT)"
	rm -rf $(PNR_UNIT_DIR)
	mkdir -p $(PNR_UNIT_DIR)
	status=0; \
	$(MAKE) --no-print-directory pnr-synth || status=1; \
	if [ $$status = 0 ]; then $(MAKE) --no-print-directory pnr-flow || status=1; fi; \
	$(MAKE) --no-print-directory pnr-eq || status=1; \
	exit $$status

# SYNTHESIS OF ONE UNIT
pnr-synth:
	mkdir -p $(PNR_UNIT_DIR)/synth
	start=$$(date +%s); \
	set -o pipefail; $(SYNTH_CMD) tools/synth.tcl \
		-top $(PNR_UNIT) \
		-f $(PNR_UNIT_F) \
		-sdc $(SYNTH_SDC) \
		-out $(PNR_UNIT_DIR)/synth \
		-stages $(PNR_UNIT_DIR)/synth/stages \
		-threads $(PNR_CORES) \
		-memory_limit $(SYNTH_MEMORY_LIMIT) \
		-reset rst_n \
		$(foreach lib,$(SYNTH_LIBS),-lib $(lib)) \
		$(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
		$(foreach macro,$(SYNTH_MACROS),-blackbox $(macro)) \
		> $(PNR_UNIT_DIR)/synth/synth.log 2>&1; \
	status=$$?; echo "synthesis $$(( $$(date +%s) - start ))" >> $(PNR_UNIT_DIR)/seconds.txt; exit $$status

# PLACE AND ROUTE
# The flow runs in a make of its own, so none of this project's variables
# reach it.
pnr-flow:
	start=$$(date +%s); \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(PNR_CONFIG) \
		DESIGN_NAME=$(PNR_UNIT) \
		WORK_HOME=$(PNR_UNIT_DIR) \
		SYNTH_NETLIST_FILES=$(PNR_UNIT_DIR)/synth/$(PNR_UNIT).v \
		NUM_CORES=$(PNR_CORES) \
		> $(PNR_UNIT_DIR)/flow.log 2>&1; \
	status=$$?; echo "layout $$(( $$(date +%s) - start ))" >> $(PNR_UNIT_DIR)/seconds.txt; exit $$status

# EQUIVALENCE
# The checker refuses inputs in its working folder, so they sit one folder
# below it. Each check writes its exit code, and only 0 counts as a pass.
pnr-eq:
	rm -rf $(PNR_UNIT_DIR)/eq
	mkdir -p $(PNR_UNIT_DIR)/eq/in
	start=$$(date +%s); \
	gatesyn ref --top $(PNR_UNIT) \
		$(foreach lib,$(PNR_EQ_LIBS),--lib $(lib)) \
		$(foreach macro,$(SYNTH_MACROS),--blackbox $(macro)) \
		--findings $(PNR_UNIT_DIR)/eq/in/findings.txt \
		-o $(PNR_UNIT_DIR)/eq/in/ref.v -F $(PNR_UNIT_F) > $(PNR_UNIT_DIR)/eq/ref.log 2>&1 \
		|| echo "reference 1" >> $(PNR_UNIT_DIR)/eq/exit.txt; \
	test -d $(PNR_UNIT_DIR)/synth/stages && cp -r $(PNR_UNIT_DIR)/synth/stages $(PNR_UNIT_DIR)/eq/in/stages; \
	for netlist in synthesized routed; do \
	  case $$netlist in \
	    synthesized) source=$(PNR_UNIT_DIR)/synth/$(PNR_UNIT).v ;; \
	    routed) source=$(PNR_RESULTS)/6_final.v ;; \
	  esac; \
	  if [ ! -f $$source ]; then echo "$$netlist missing" >> $(PNR_UNIT_DIR)/eq/exit.txt; continue; fi; \
	  cp $$source $(PNR_UNIT_DIR)/eq/in/$$netlist.v; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/$$netlist.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: '$(PNR_UNIT)'"; \
	    echo "verilog_design2_top: '$(PNR_UNIT)'"; \
	    echo "liberty_files: [$(PNR_EQ_LIB_LIST)]"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['clk']"; \
	    echo "hints: ['in/stages']"; \
	    echo "threads: $(PNR_CORES)"; \
	    echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	  } > $(PNR_UNIT_DIR)/eq/$$netlist.yaml; \
	  (cd $(PNR_UNIT_DIR)/eq && $(EQ_CMD) --config $$netlist.yaml > $$netlist.log 2>&1); \
	  echo "$$netlist $$?" >> $(PNR_UNIT_DIR)/eq/exit.txt; \
	done; \
	echo "equivalence $$(( $$(date +%s) - start ))" >> $(PNR_UNIT_DIR)/seconds.txt; \
	! grep -qv ' 0$$' $(PNR_UNIT_DIR)/eq/exit.txt
