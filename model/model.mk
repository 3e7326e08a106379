# Murphi protocol models, run by "make model" outside CI.

MODEL_SRC     := model
MODEL_BUILD   := build/model
MODELS        := hnt_tag_msgs hnt_tag_pipe hnt_cpl_lines hnt_cpl_banks
MODEL_SECONDS := 300
RUMUR_FLAGS   := --deadlock-detection stuck --pack-state off
MODEL_CFLAGS  := -O2 -mcx16

.PHONY: model
model:
	@mkdir -p $(MODEL_BUILD)
	@set -e; for name in $(MODELS); do \
	  rumur $(RUMUR_FLAGS) --output $(MODEL_BUILD)/$$name.c $(MODEL_SRC)/$$name.m; \
	  cc $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread; \
	  if ! timeout $(MODEL_SECONDS) $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1; then \
	    echo "$$name: failed or ran over $(MODEL_SECONDS) s, see $(MODEL_BUILD)/$$name.log"; \
	    exit 1; \
	  fi; \
	  if ! grep -q "No error found" $(MODEL_BUILD)/$$name.log; then \
	    echo "$$name: no clean result in $(MODEL_BUILD)/$$name.log"; \
	    exit 1; \
	  fi; \
	  echo "$$name: $$(grep -E 'states, .* rules fired' $(MODEL_BUILD)/$$name.log)"; \
	done
