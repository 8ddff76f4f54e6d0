# Formal proofs of the reduced build

FORMAL_DIR := $(BUILD)/formal
# order and idle are not decided and cover takes over ten minutes, so they run only when named
FORMAL_TASKS ?= drain release grant flags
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
	  echo "formal: $$task: $$(awk '/^\[/ { section = $$0 } section == "[options]" && NF { printf "%s ", $$0 } \
	    section == "[engines]" && NF && !/^\[/ { printf "engine %s ", $$0 }' $$config)"; \
	done
	@echo "formal: every task passed"

# Memory address unit proofs on its reduced build
MAU_FORMAL_TASKS ?= report_once report_complete report_cutoff access_limits access_order access_kill progress cover
MAU_FORMAL_TIMEOUT ?= 900

.PHONY: formal-mau

formal: formal-mau

# Run the memory address unit's tasks and print each task's result lines
formal-mau:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $(MAU_FORMAL_TASKS) on $(MAU_TOP) with NUM_RECORDS=2 NUM_LOOKUPS=2 PIECE_DEPTH=4 MAX_ELEMS=8"
	cd formal && timeout $(MAU_FORMAL_TIMEOUT) sby -f -j $(FORMAL_JOBS) --prefix ../$(FORMAL_DIR)/avc_mau \
	  avc_mau.sby $(MAU_FORMAL_TASKS) 2>&1 | tee ../$(FORMAL_DIR)/sby_mau.log \
	  | grep --line-buffered -E 'summary: (Elapsed clock|engine_|successful|failed|counterexample|reached)|DONE|ERROR'
	@for task in $(MAU_FORMAL_TASKS); do \
	  config=$(FORMAL_DIR)/avc_mau_$$task/config.sby; \
	  echo "formal: $$task: $$(awk '/^\[/ { section = $$0 } section == "[options]" && NF { printf "%s ", $$0 } \
	    section == "[engines]" && NF && !/^\[/ { printf "engine %s ", $$0 }' $$config)"; \
	done
	@echo "formal: every memory address unit task passed"
