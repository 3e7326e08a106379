# Formal proofs, included by the top Makefile. The .sby files run side by
# side, and a failed, undecided or timed-out task fails the target.

BUILD ?= build
FORMAL_DIR := formal
FORMAL_OUT := $(abspath $(BUILD))/formal
FORMAL_PROOFS := hnt_tx_arb hnt_tx_arb_drr hnt_tx_arb_drr_progress hnt_tx_req hnt_append hnt_tag_table \
  hnt_dll_replay_acknak hnt_dll_tx_frame

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_OUT)
	@cd $(FORMAL_DIR) && pids=""; \
	for proof in $(FORMAL_PROOFS); do \
	  sby -f -j 4 $$proof.sby --prefix $(FORMAL_OUT)/$$proof > $(FORMAL_OUT)/$$proof.log 2>&1 & \
	  pids="$$pids $$!"; \
	done; \
	status=0; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	grep -h "DONE" $(addprefix $(FORMAL_OUT)/,$(addsuffix .log,$(FORMAL_PROOFS))); \
	exit $$status
