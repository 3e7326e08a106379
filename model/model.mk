# Murphi protocol models, run by "make model" outside CI.

MODEL_SRC     := model
MODEL_BUILD   := build/model
MODELS        := hnt_tag_msgs hnt_tag_pipe hnt_cpl_lines hnt_cpl_banks \
                 hnt_dll_acknak hnt_dll_replay_pipe
MODEL_SECONDS := 300
RUMUR_FLAGS   := --deadlock-detection stuck --pack-state off
MODEL_CFLAGS  := -O2 -mcx16
# Models whose clock rule is always enabled: a state is a deadlock when
# every enabled rule leads back to it.
STUTTERING_MODELS := hnt_dll_replay_pipe

.PHONY: model model-variants
model:
	@mkdir -p $(MODEL_BUILD)
	@set -e; for name in $(MODELS); do \
	  flags="$(RUMUR_FLAGS)"; \
	  case " $(STUTTERING_MODELS) " in *" $$name "*) flags="$$flags --deadlock-detection stuttering";; esac; \
	  rumur $$flags --output $(MODEL_BUILD)/$$name.c $(MODEL_SRC)/$$name.m; \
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

# Planted faults, each a patch applied to a copy of its model in
# $(MODEL_BUILD)/variants. The patch names its model before "--" and holds
# the expected message on its first line. A variant passes when the
# verifier reports that message, so every check it names can fail.
# Variants run on one thread. A fault can break two checks, and with several
# threads the one reported changed from run to run.
MODEL_VARIANTS := $(wildcard $(MODEL_SRC)/variants/*.patch)

model-variants: model-deps
	@mkdir -p $(MODEL_BUILD)/variants
	@set -e; for patch in $(MODEL_VARIANTS); do \
	  name=$$(basename $$patch .patch); \
	  base=$${name%%--*}; \
	  copy=$(MODEL_BUILD)/variants/$$name; \
	  expect=$$(sed -n '1s/^Expect: //p' $$patch); \
	  patch -s -o $$copy.m $(MODEL_SRC)/$$base.m < $$patch; \
	  flags="$(RUMUR_FLAGS) --threads 1"; \
	  case " $(STUTTERING_MODELS) " in *" $$base "*) flags="$$flags --deadlock-detection stuttering";; esac; \
	  rumur $$flags --output $$copy.c $$copy.m; \
	  cc $(MODEL_CFLAGS) -o $$copy $$copy.c -lpthread; \
	  timeout $(MODEL_SECONDS) $$copy > $$copy.log 2>&1 || true; \
	  if [ -z "$$expect" ] || ! grep -qF "$$expect" $$copy.log; then \
	    echo "$$name: expected failure not reported, see $$copy.log"; \
	    exit 1; \
	  fi; \
	  echo "$$name: $$expect"; \
	done
