SYNTH_DIR ?= $(BUILD)/synth
SYNTH_SDC ?= syn/hnt_top.sdc
SYNTH_THREADS ?= 8
SYNTH_MEMORY_LIMIT ?= 4096
# Built for speed: at a given clock the build trades for area all the time
# that its estimate of the layout leaves, and the netlist as written, whose
# wide nets layout would buffer, then misses the clock.
SYNTH_GOAL ?= speed
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(SYNTH_PLATFORM)/lib/NLDM

# Slow corner, RVT. The macros are those that the macro file list models, and
# their libraries come last because the first library sets the time unit.
SYNTH_MACROS = $(basename $(notdir $(filter %.sv,$(shell cat rtl/macros/hnt_macros.f))))
SYNTH_LIBS = \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_LEFS = \
	$(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
	$(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
	$(foreach macro,$(SYNTH_MACROS),$(SYNTH_PLATFORM)/lef/$(macro).lef)
SYNTH_UNITS = u_rx_parse u_rx_fc u_completer u_tx_req u_tx_arb u_tag_cpl u_cfg_ctl u_msg_err
SYNTH_SYNCHRONIZER = u_rst_sync

# gatesyn times recovery but neither hold nor removal, so laypnr times both
# checks at the top's own flops on the netlist, with the same libraries and
# the LEF views for its buffering, and lists the flops behind rst_n.
# Arguments: top, folder, units.
define synth_reset_checks
RESET_TOP=$(1) RESET_NETLIST=$(2)/$(1).v RESET_SDC=$(SYNTH_SDC) \
	RESET_LEFS="$(SYNTH_LEFS)" RESET_LIBS="$(SYNTH_LIBS)" RESET_DONT_USE="$(SYNTH_DONT_USE)" \
	RESET_SYNCHRONIZER=$(SYNTH_SYNCHRONIZER) RESET_UNITS="$(3)" RESET_OUT=$(2) \
	$(STA_CMD) -threads $(SYNTH_THREADS) syn/reset_checks.tcl > $(2)/reset_checks.log 2>&1
endef

# Both blocks are synthesized even when the first fails.
synth:
	status=0; \
	$(MAKE) --no-print-directory synth-tl || status=1; \
	$(MAKE) --no-print-directory synth-dll || status=1; \
	exit $$status

synth-tl:
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	set -o pipefail; $(SYNTH_CMD) tools/synth.tcl \
		-top $(TOP) \
		-f $(RTL_MACRO_F) \
		-sdc $(SYNTH_SDC) \
		-out $(SYNTH_DIR) \
		-threads $(SYNTH_THREADS) \
		-memory_limit $(SYNTH_MEMORY_LIMIT) \
		-goal $(SYNTH_GOAL) \
		-reset rst_n \
		$(foreach lib,$(SYNTH_LIBS),-lib $(lib)) \
		$(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
		$(foreach macro,$(SYNTH_MACROS),-blackbox $(macro)) \
		$(foreach unit,$(SYNTH_UNITS),-unit $(unit)) \
		2>&1 | tee $(SYNTH_DIR)/synth.log
	status=0; $(call synth_reset_checks,$(TOP),$(SYNTH_DIR),$(SYNTH_UNITS)) || status=1; \
	set -o pipefail; python3 syn/timing_report.py --require-met $(SYNTH_DIR) \
		| tee $(SYNTH_DIR)/timing.txt || status=1; \
	exit $$status

# Huntite-DLL, the same flow on its own top and file list
SYNTH_DLL_DIR ?= $(BUILD)/synth-dll
SYNTH_DLL_UNITS = u_ctl u_rx_dllp u_fc u_tx_frame u_lcrc_tx u_replay u_lcrc_rx u_rx_check u_tx_mux

synth-dll:
	rm -rf $(SYNTH_DLL_DIR)
	mkdir -p $(SYNTH_DLL_DIR)
	set -o pipefail; $(SYNTH_CMD) tools/synth.tcl \
		-top $(DLL_TOP) \
		-f $(DLL_MACRO_F) \
		-sdc $(SYNTH_SDC) \
		-out $(SYNTH_DLL_DIR) \
		-threads $(SYNTH_THREADS) \
		-memory_limit $(SYNTH_MEMORY_LIMIT) \
		-goal $(SYNTH_GOAL) \
		-reset rst_n \
		$(foreach lib,$(SYNTH_LIBS),-lib $(lib)) \
		$(foreach cell,$(SYNTH_DONT_USE),-dont_use '$(cell)') \
		$(foreach macro,$(SYNTH_MACROS),-blackbox $(macro)) \
		$(foreach unit,$(SYNTH_DLL_UNITS),-unit $(unit)) \
		2>&1 | tee $(SYNTH_DLL_DIR)/synth.log
	status=0; $(call synth_reset_checks,$(DLL_TOP),$(SYNTH_DLL_DIR),$(SYNTH_DLL_UNITS)) || status=1; \
	set -o pipefail; python3 syn/timing_report.py --require-met $(SYNTH_DLL_DIR) \
		| tee $(SYNTH_DLL_DIR)/timing.txt || status=1; \
	exit $$status
