# MUTANTS
.PHONY: mutants mutants-all

mutants:
	SIM_RUN=$(SIM_RUN) dv/mutants/run.sh $(BUILD)/mutants
	BLOCK=dll SIM_RUN=$(SIM_RUN) dv/mutants/run.sh $(BUILD)/mutants-dll

mutants-all:
	SIM_RUN=$(SIM_RUN) dv/mutants/run.sh --all $(BUILD)/mutants
	BLOCK=dll SIM_RUN=$(SIM_RUN) dv/mutants/run.sh --all $(BUILD)/mutants-dll
