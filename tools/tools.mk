# Simulator and synthesis commands

FLOW_TOOLS := poppy gatesyn

# Simulate one test from a random two-state start of the DUT
SIM_THREADS ?= 1
SIM_BUILD = poppy sim --lint-only -F @FILELIST@ --top @TOP@
SIM_RUN = poppy sim --threads $(SIM_THREADS) -F @FILELIST@ --top @TOP@ --seed @SEED@ --two-state=random:@SEED@ --two-state-module @DUT@
SIM_FAIL_RE = ^(ERROR|FATAL):|\[ProcAssertFail\]|assertion failed

# Check the elaborated design for latches, loops and bad drivers
ELAB_RUN = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox $(ICG_CELL) --ours $(CELL_STUBS) --empty-blackboxes -F $(RTL_LIST)

# Synthesize at the slow corner and check the reports
SYNTH_RUN = gatesyn --run-record $(SYNTH_DIR)/synth_run.json tools/synth.tcl $(SYNTH_DIR) $(TOP) \
  $(SYNTH_RESET) $(ICG_CELL) $(SYNTH_SDC) $(JOBS) "$(SYNTH_LIBS)" "$(SYNTH_DONT_USE)" $(SYNTH_SOURCES)
