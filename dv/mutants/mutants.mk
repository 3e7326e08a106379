# MUTANTS
# Every row of both tables runs.
.PHONY: mutants

mutants:
	SIM_RUN=$(SIM_RUN) dv/mutants/run.sh $(BUILD)/mutants
	BLOCK=dll SIM_RUN=$(SIM_RUN) dv/mutants/run.sh $(BUILD)/mutants-dll
