# Andradite-VCU build and regression

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

TOP := avc_vcu
CLOCK_GATE := avc_clock_gate
ICG_CELL := ICGx1_ASAP7_75t_R
RTL_LIST := rtl/avc_vcu.f
BUILD := build
JOBS ?= $(shell nproc)
TESTS ?=
MUTANT_FLAGS ?=
MUTANT_TIMEOUT ?= 300
COVERAGE_GOAL := 90

# Port stub of the kit's clock-gate cell for the synthesis branch
ASAP7_SEQ_MODELS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
CELL_STUBS := $(BUILD)/cells/$(ICG_CELL).v

include tools/tools.mk
include $(wildcard syn/syn.mk syn/pnr.mk model/model.mk dv/replay.mk formal/formal.mk)

VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP) $(wildcard rtl/lint_waivers.vlt)
SLANG_LINT = slang --top $(TOP) -Wextra -Werror

# Coverage runs every listed test in Verilator from a random start state
COV_BUILD = verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  -j $(JOBS) --build-jobs $(JOBS) -F @FILELIST@ --top-module @TOP@ -Mdir @BUILD@
COV_RUN = @BUILD@/V@TOP@ +verilator+seed+@SEED@ +verilator+rand+reset+2 +verilator+coverage+file+@DIR@/coverage.dat
COV_FAIL_RE = %(Error|Fatal)|Assertion failed

export SIM_BUILD SIM_RUN SIM_FAIL_RE JOBS

.PHONY: help tools lint elab test coverage mutants mutants-ci ci clean

help:
	@echo "make tools     check that every tool is on PATH"
	@echo "make lint      Verilator -Wall and slang on the simulation and synthesis builds"
	@echo "make elab      elaboration check for latches, loops, undriven and multiply driven nets"
	@echo "make test      every test in dv/tests.list (TESTS=top:test selects)"
	@echo "make coverage  line, branch and cover-point coverage in Verilator"
	@echo "make mutants   every row of dv/mutants/mutants.tsv"
	@echo "make ci        lint, elab, the mutants marked for CI, then test"
	@echo "make synth     synthesis of the full design at the slow corner, outside CI"
	@echo "make pnr       synthesis, layout, report check, equivalence and gate-level runs, outside CI"
	@echo "make model     the Murphi models of the commit protocol, outside CI"
	@echo "make clean     remove $(BUILD)/"

# Refuse to run without every tool, or with a Verilator older than 5.052
tools:
	@for command in verilator slang $(FLOW_TOOLS); do \
	  command -v $$command > /dev/null || { echo "tools: $$command is not on PATH" >&2; exit 1; }; \
	  echo "tools: $$($$command --version | head -n 1)"; \
	done
	@version=$$(verilator --version | awk '{ print $$2 }'); \
	test "$$(printf '%s\n' 5.052 $$version | sort -V | head -n 1)" = 5.052 \
	  || { echo "tools: Verilator $$version is older than 5.052" >&2; exit 1; }

$(CELL_STUBS): $(ASAP7_SEQ_MODELS)
	@mkdir -p $(@D)
	@echo "cells: port stub of $(ICG_CELL)"
	{ echo '// verilator lint_off UNDRIVEN'; echo '// verilator lint_off UNUSEDSIGNAL'; \
	  awk -v cell=$(ICG_CELL) '$$1 == "module" && $$2 == cell { keep = 1 } \
	    keep && $$1 != "module" && $$1 != "input" && $$1 != "output" { exit } keep' $<; \
	  echo 'endmodule'; } > $@
	grep -q '^module $(ICG_CELL)' $@

lint: $(CELL_STUBS)
	@echo "lint: simulation build"
	$(VERILATOR_LINT) -F $(RTL_LIST)
	$(SLANG_LINT) -F $(RTL_LIST)
	@echo "lint: synthesis build"
	$(VERILATOR_LINT) -DSYNTHESIS -F $(RTL_LIST) $(CELL_STUBS)
	$(SLANG_LINT) -DSYNTHESIS -F $(RTL_LIST) $(CELL_STUBS)
	@echo "lint: clean"

elab: $(CELL_STUBS)
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP) with the clock-gate cell $(ICG_CELL) as a black box"
	$(ELAB_RUN) 2>&1 | tee $(BUILD)/elab/elab.log
	@echo "elab: clean"

test:
	TEST_OUT=$(BUILD)/test dv/run_tests.sh $(TESTS)

# Build each bench in Verilator, run the list, then merge and score the RTL
coverage: SIM_BUILD = $(COV_BUILD)
coverage: SIM_RUN = $(COV_RUN)
coverage: SIM_FAIL_RE = $(COV_FAIL_RE)
coverage:
	mkdir -p $(BUILD)/coverage; find $(BUILD)/coverage -name coverage.dat -delete; \
	status=0; TEST_OUT=$(BUILD)/coverage dv/run_tests.sh $(TESTS) || status=$$?; \
	dats=$$(find $(BUILD)/coverage -name coverage.dat); \
	test -n "$$dats" || { echo "coverage: no coverage data"; exit 1; }; \
	verilator_coverage --write $(BUILD)/coverage/merged.dat $$dats; \
	verilator_coverage --write-info $(BUILD)/coverage/merged.info $(BUILD)/coverage/merged.dat; \
	$(COVERAGE_SCORE) $(BUILD)/coverage/merged.info $(BUILD)/coverage/merged.dat || status=1; \
	exit $$status

define COVERAGE_SCORE_AWK
FILENAME ~ /info$$/ && /^SF:/ { file = substr($$0, 4); keep = file ~ /(^|\/)rtl\/avc_[^\/]*\.sv$$/ }
FILENAME ~ /info$$/ && keep { base = file; sub(/.*\//, "", base); seen[base] = 1 }
FILENAME ~ /info$$/ && keep && /^DA:/ { split(substr($$0, 4), f, ","); lines[file ":" f[1]] += f[2] }
FILENAME ~ /info$$/ && keep && /^BRDA:/ { split(substr($$0, 6), f, ","); branches[file ":" f[1] ":" f[2] ":" f[3]] += f[4] }
FILENAME ~ /dat$$/ && /v_user/ { points++; if ($$NF + 0 == 0) { missed++; print "cover point never hit: " $$0 } }
END {
  count = split(expected, names, " ")
  for (i = 1; i <= count; i++) if (!(names[i] in seen)) { print "coverage: no data for " names[i]; absent++ }
  for (key in lines) { line_total++; if (lines[key] > 0) line_hit++ }
  for (key in branches) { branch_total++; if (branches[key] > 0) branch_hit++ }
  if (line_total == 0) { print "coverage: no RTL lines in the data"; exit 1 }
  line_pct = 100 * line_hit / line_total
  branch_pct = branch_total ? 100 * branch_hit / branch_total : 100
  printf "coverage: lines %.1f%% (%d/%d), branches %.1f%% (%d/%d), cover points %d/%d hit, goal %d%%\n", \
    line_pct, line_hit, line_total, branch_pct, branch_hit, branch_total, points - missed, points, goal
  exit (line_pct < goal || branch_pct < goal || missed > 0 || absent > 0)
}
endef
export COVERAGE_SCORE_AWK
COVERAGE_FILES = $(filter-out avc_pkg.sv,$(notdir $(shell cat $(RTL_LIST))))
COVERAGE_SCORE = awk -v goal=$(COVERAGE_GOAL) -v expected="$(COVERAGE_FILES)" "$$COVERAGE_SCORE_AWK"

mutants:
	TEST_TIMEOUT=$(MUTANT_TIMEOUT) python3 dv/mutants/mutate.py --build $(BUILD)/mutants run $(MUTANT_FLAGS)

mutants-ci:
	TEST_TIMEOUT=$(MUTANT_TIMEOUT) python3 dv/mutants/mutate.py --build $(BUILD)/mutants run --ci

ci: tools lint elab mutants-ci replay
	TEST_OUT=$(BUILD)/test dv/run_tests.sh

clean:
	rm -rf $(BUILD)
