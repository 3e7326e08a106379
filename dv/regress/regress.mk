# Random regression of the churn test, included by the top Makefile. Outside CI.

REGRESS_SEEDS ?= 100
REGRESS_FIRST_SEED ?= 1

.PHONY: regress
regress:
	SIM_RUN=$(SIM_RUN) SEEDS=$(REGRESS_SEEDS) FIRST_SEED=$(REGRESS_FIRST_SEED) \
	  dv/regress/regress.sh $(BUILD)/regress

# Long variants of the transmit tests
.PHONY: regress-tx
regress-tx:
	SIM_RUN=$(SIM_RUN) dv/run_tests.sh $(BUILD)/regress_tx dv/regress/known_failures.txt \
	  dv/regress/tx_long.txt
