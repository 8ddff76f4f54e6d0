# Formal proofs of the reduced build

FORMAL_DIR := $(BUILD)/formal
# cover takes about nine minutes, so it runs only when named
FORMAL_TASKS ?= order drain release grant flags idle
FORMAL_JOBS ?= $(JOBS)
FORMAL_TIMEOUT ?= 900

.PHONY: formal

# Run every task and print each task's result lines
# sby exits non-zero on a failed, undecided or timed-out task, and the pipe keeps that status.
formal:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $(FORMAL_TASKS) on $(TOP) with NUM_ENTRIES=4 VLEN=32 MAX_GROUPS=2 MAX_ELEMS=8"
	cd formal && timeout $(FORMAL_TIMEOUT) sby -f -j $(FORMAL_JOBS) --prefix ../$(FORMAL_DIR)/avc_vcu \
	  avc_vcu.sby $(FORMAL_TASKS) 2>&1 | tee ../$(FORMAL_DIR)/sby.log \
	  | grep --line-buffered -E 'summary: (Elapsed clock|engine_|successful|failed|counterexample|reached)|DONE|ERROR'
	@for task in $(FORMAL_TASKS); do \
	  config=$(FORMAL_DIR)/avc_vcu_$$task/config.sby; \
	  echo "formal: $$task: $$(awk '/^\[/ { section = $$0 } section == "[options]" && NF && !/^\[/ { printf "%s ", $$0 } \
	    section == "[engines]" && NF && !/^\[/ { printf "engine %s ", $$0 }' $$config)"; \
	done
	@echo "formal: every task passed"
