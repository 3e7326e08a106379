# Random regression of the churn test, or of REGRESS_TEST, included by the top Makefile. Outside CI.

REGRESS_SEEDS ?= 100
REGRESS_FIRST_SEED ?= 1
REGRESS_TEST ?= random_churn

.PHONY: regress
regress:
	SIM_RUN=$(SIM_RUN) SEEDS=$(REGRESS_SEEDS) FIRST_SEED=$(REGRESS_FIRST_SEED) \
	  TEST=$(REGRESS_TEST) dv/regress/regress.sh $(BUILD)/regress

# Long variants of the transmit tests
.PHONY: regress-tx
regress-tx:
	SIM_RUN=$(SIM_RUN) dv/run_tests.sh $(BUILD)/regress_tx dv/regress/known_failures.txt \
	  dv/regress/tx_long.txt
