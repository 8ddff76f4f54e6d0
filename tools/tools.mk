# Tool commands

FLOW_TOOLS := poppy gatesyn laypnr eqcheck

# Simulate one test from a random two-state start of the DUT
SIM_THREADS ?= 1
SIM_BUILD = poppy sim --lint-only -F @FILELIST@ --top @TOP@
SIM_RUN = poppy sim --threads $(SIM_THREADS) -F @FILELIST@ --top @TOP@ --seed @SEED@ --two-state=random:@SEED@ --two-state-module @DUT@
SIM_FAIL_RE = ^(ERROR|FATAL):|\[ProcAssertFail\]|assertion failed

# Check the elaborated design for latches, loops and bad drivers
# Arguments: top and file list, which default to the VCU's
ELAB_RUN = gatesyn lint --top $(or $(1),$(TOP)) --rules chip --no-latches --blackbox $(ICG_CELL) --ours $(CELL_STUBS) --empty-blackboxes -F $(or $(2),$(RTL_LIST))

# Synthesize at the slow corner, check the reports, then compare the registers
# behind each clock gate with the counts that the RTL declares
SYNTH_RUN = { status=0; gatesyn --run-record $(SYNTH_DIR)/synth_run.json tools/synth.tcl $(SYNTH_DIR) $(TOP) \
  $(SYNTH_RESET) $(ICG_CELL) $(SYNTH_SDC) $(JOBS) "$(SYNTH_LIBS)" "$(SYNTH_DONT_USE)" \
  "$(SYNTH_THROUGH_NAME)" "$(SYNTH_THROUGH_FROM)" "$(SYNTH_THROUGH_TO)" $(SYNTH_SOURCES) \
  || status=$$?; test -f $(SYNTH_DIR)/synth_flops.txt || exit 1; \
  echo "synth: comparing the registers behind each clock gate with the RTL counts"; \
  $(SYNTH_FLOP_CHECK) $(SYNTH_DIR)/synth_flops.txt || status=1; exit $$status; }

# Place and route under the stock flow, with the router as its OpenROAD
PNR_ROUTER = $(shell command -v laypnr)
PNR_FLOW = MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_ROUTER)

# Prove a netlist equal to the RTL
# The reference holds the RTL as read for synthesis, and the stages of make
# synth guide the search. eqcheck refuses paths through links and inputs in
# its working folder, so it runs in the real folder with its inputs one folder
# below. Only exit code 0 is a pass.
define EQUIV_RUN
dir=$$(realpath -m $(EQUIV_DIR)); rm -rf $$dir; mkdir -p $$dir/ref $$dir/net $$dir/out; \
gatesyn ref --top $(TOP) $(addprefix --lib ,$(SYNTH_LIBS)) --findings $$dir/ref/ref.findings \
  -o $$dir/ref/ref.v $(SYNTH_SOURCES); \
cp $(EQUIV_NETLIST) $$dir/net/$(TOP).v; cp -r $(SYNTH_DIR)/stages $$dir/stages; \
libs=$$(printf "'%s', " $(SYNTH_LIBS)); \
printf '%s\n' "input_paths:" "  - ['ref/ref.v', 'ref/ref.v.boxes']" "  - ['net/$(TOP).v', 'ref/ref.v.boxes']" \
  "verilog_design1_top: '$(TOP)'" "verilog_design2_top: '$(TOP)'" "liberty_files: [$${libs%, }]" \
  "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['i_clk']" "hints: ['stages']" \
  "report_json: 'out/report.json'" "log_file: 'out/eqcheck.log'" "threads: $(JOBS)" "budget_wall_s: 3600" \
  > $$dir/job.yaml; \
cd $$dir && eqcheck --config job.yaml
endef

# Run a netlist from unknown state with the kit's cell models and no timing
# Arguments: file list, top, seed, plusargs
GATE_SIM_RUN = poppy sim -nospecify --threads $(SIM_THREADS) -f $(1) --top $(2) --seed $(3) $(4)

# Router log line that carries the detailed route violation count
export ROUTE_VIOLATIONS_RE := \[INFO DRT-0199\]\s+Number of violations = (\d+)
