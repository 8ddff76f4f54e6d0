# Cross-check against QEMU

REPLAY_DIR = $(BUILD)/replay
REPLAY_TIMEOUT ?= 60

.PHONY: replay

# Build and run the RVV programs, then replay their logs through the design
replay: SIM_RUN += +STIM=$(abspath $(REPLAY_DIR))/stimulus.txt
replay:
	python3 dv/replay/replay.py --build $(REPLAY_DIR) --timeout $(REPLAY_TIMEOUT)
	TEST_LIST=dv/replay/tests.list TEST_OUT=$(REPLAY_DIR)/test dv/run_tests.sh
