# Gate-level simulation of the synthesized hnt_top with the kit's cell models
# and the macros' models. Included by the top Makefile after synth.mk.

GATE_DIR ?= $(BUILD)/gate
GATE_NETLIST ?= $(SYNTH_DIR)/hnt_top.v
GATE_JOBS ?= 2
# The whole netlist runs some 2,000 times slower than the RTL, so each test
# gets an hour of wall time before it counts as failed.
GATE_TIMEOUT ?= 3600
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GATE_CELL_DIR)/empty.v
GATE_MACRO_MODELS = $(addprefix $(CURDIR)/rtl/macros/,$(filter %.sv,$(shell cat rtl/macros/hnt_macros.f)))
GATE_ABS_DIR = $(abspath $(GATE_DIR))
GATE_TESTS ?= syn/gate/tests.txt

.PHONY: gatesim

gatesim:
	@test -f $(GATE_NETLIST) || { echo "gatesim: $(GATE_NETLIST) is missing, run make synth first"; exit 1; }
	rm -rf $(GATE_DIR)
	mkdir -p $(GATE_DIR)
	python3 syn/gate/make_shell.py rtl/hnt_top.sv $(GATE_NETLIST) \
		$(GATE_DIR)/hnt_top_gates.v $(GATE_DIR)/hnt_top_shell.sv
	{ echo $(CURDIR)/rtl/hnt_pkg.sv; \
	  for cells in $(GATE_CELLS); do echo "-v $$cells"; done; \
	  for model in $(GATE_MACRO_MODELS); do echo $$model; done; \
	  echo $(GATE_ABS_DIR)/hnt_top_gates.v; \
	  echo $(GATE_ABS_DIR)/hnt_top_shell.sv; \
	} > $(GATE_DIR)/gates.f
	{ echo "-F $(GATE_ABS_DIR)/gates.f"; \
	  echo $(CURDIR)/dv/tb/hnt_tb_pkg.sv; \
	  echo $(CURDIR)/dv/tb/hnt_ref_model.sv; \
	  echo $(CURDIR)/dv/tb/hnt_tb.sv; \
	  echo +incdir+$(CURDIR)/dv/tb; \
	} > $(GATE_DIR)/gate_tb.f
	python3 syn/gate/make_random_tb.py dv/tb/hnt_tb.sv $(GATE_DIR)/hnt_tb_random.sv
	sed -e 's#^$(CURDIR)/dv/tb/hnt_tb.sv$$#$(GATE_ABS_DIR)/hnt_tb_random.sv#' \
		$(GATE_DIR)/gate_tb.f > $(GATE_DIR)/gate_random_tb.f
	grep -qx '$(GATE_ABS_DIR)/hnt_tb_random.sv' $(GATE_DIR)/gate_random_tb.f
	{ echo "-F $(GATE_ABS_DIR)/gates.f"; \
	  echo $(CURDIR)/syn/gate/hnt_gate_reset_tb.sv; \
	  echo +incdir+$(CURDIR)/dv/tb; \
	} > $(GATE_DIR)/gate_reset.f
	sed -e 's#GATE_TB_F#$(GATE_ABS_DIR)/gate_tb.f#' -e 's#GATE_RESET_F#$(GATE_ABS_DIR)/gate_reset.f#' \
		-e 's#GATE_RANDOM_TB_F#$(GATE_ABS_DIR)/gate_random_tb.f#' \
		$(GATE_TESTS) > $(GATE_DIR)/tests.txt
	SIM_RUN=$(CURDIR)/tools/gate_run.sh JOBS=$(GATE_JOBS) TEST_TIMEOUT=$(GATE_TIMEOUT) \
		dv/run_tests.sh $(GATE_DIR)/run dv/known_failures.txt $(GATE_DIR)/tests.txt
