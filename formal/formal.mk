# Formal proofs of the reduced build

FORMAL_DIR := $(BUILD)/formal
# cover takes about nine minutes and idle_bmc repeats the idle property to a fixed depth, so both
# run only when named
FORMAL_TASKS ?= order drain release grant flags idle
# Tasks whose failure is a listed known issue, reported without failing the run
FORMAL_KNOWN ?=
FORMAL_JOBS ?= $(JOBS)
FORMAL_TIMEOUT ?= 900

.PHONY: formal

# Run every task, print each task's result lines, then judge each task by its status file
# A task without a status file, such as one ended by the time-out, fails like a failed proof.
formal:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $(FORMAL_TASKS) on $(TOP) with NUM_ENTRIES=4 VLEN=32 MAX_GROUPS=2 MAX_ELEMS=8"
	@rm -f $(foreach task,$(FORMAL_TASKS),$(FORMAL_DIR)/avc_vcu_$(task)/status)
	-cd formal && timeout $(FORMAL_TIMEOUT) sby -f -j $(FORMAL_JOBS) --prefix ../$(FORMAL_DIR)/avc_vcu \
	  avc_vcu.sby $(FORMAL_TASKS) 2>&1 | tee ../$(FORMAL_DIR)/sby.log \
	  | grep --line-buffered -E 'summary: (Elapsed clock|engine_|successful|failed|counterexample|reached)|DONE|ERROR'
	@failed=0; \
	for task in $(FORMAL_TASKS); do \
	  config=$(FORMAL_DIR)/avc_vcu_$$task/config.sby; \
	  status=$$(cut -d ' ' -f 1 $(FORMAL_DIR)/avc_vcu_$$task/status 2> /dev/null || echo MISSING); \
	  setup=$$(awk '/^\[/ { section = $$0 } section == "[options]" && NF && !/^\[/ && !/^vcd_sim/ { printf "%s ", $$0 } \
	    section == "[engines]" && NF && !/^\[/ { printf "engine %s ", $$0 }' $$config 2> /dev/null); \
	  case " $(FORMAL_KNOWN) " in \
	    *" $$task "*) \
	      if [ "$$status" = PASS ]; then echo "formal: $$task: PASS, a known issue that now passes: $$setup"; \
	      else echo "formal: $$task: KNOWN $$status: $$setup"; fi ;; \
	    *) \
	      echo "formal: $$task: $$status: $$setup"; \
	      [ "$$status" = PASS ] || failed=1 ;; \
	  esac; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: a task failed, was not decided or did not finish"; exit 1; fi
	@echo "formal: every task passed$(if $(FORMAL_KNOWN), but the known issues ($(FORMAL_KNOWN)))"

# Memory address unit proofs on its reduced build
MAU_FORMAL_TASKS ?= report_once report_complete report_cutoff access_limits access_order access_kill limit_pipeline progress cover \
  finish finish_cover
# The finish task spends most of its 20-odd minutes in step 20, where its deepest bound can
# first be overrun, so the run limit leaves room for it on a loaded machine
MAU_FORMAL_TIMEOUT ?= 2700

.PHONY: formal-mau

formal: formal-mau

# Run the memory address unit's tasks, print each task's result lines, then judge each task by its
# status file
# A task without a PASS status, such as one ended by the time-out, fails the run here.
formal-mau:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $(MAU_FORMAL_TASKS) on $(MAU_TOP) with NUM_RECORDS=2 NUM_LOOKUPS=2 PIECE_DEPTH=4 MAX_ELEMS=8"
	@rm -f $(foreach task,$(MAU_FORMAL_TASKS),$(FORMAL_DIR)/avc_mau_$(task)/status)
	-cd formal && timeout $(MAU_FORMAL_TIMEOUT) sby -f -j $(FORMAL_JOBS) --prefix ../$(FORMAL_DIR)/avc_mau \
	  avc_mau.sby $(MAU_FORMAL_TASKS) 2>&1 | tee ../$(FORMAL_DIR)/sby_mau.log \
	  | grep --line-buffered -E 'summary: (Elapsed clock|engine_|successful|failed|counterexample|reached)|DONE|ERROR'
	@failed=0; \
	for task in $(MAU_FORMAL_TASKS); do \
	  config=$(FORMAL_DIR)/avc_mau_$$task/config.sby; \
	  status=$$(cut -d ' ' -f 1 $(FORMAL_DIR)/avc_mau_$$task/status 2> /dev/null || echo MISSING); \
	  setup=$$(awk '/^\[/ { section = $$0 } section == "[options]" && NF && !/^\[/ { printf "%s ", $$0 } \
	    section == "[engines]" && NF && !/^\[/ { printf "engine %s ", $$0 }' $$config 2> /dev/null); \
	  echo "formal: $$task: $$status: $$setup"; \
	  [ "$$status" = PASS ] || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: a memory address unit task failed, was not decided or did not finish"; exit 1; fi
	@echo "formal: every memory address unit task passed"
