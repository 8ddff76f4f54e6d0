# Andradite-VCU build and regression

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.DELETE_ON_ERROR:

TOP := avc_vcu
CLOCK_GATE := avc_clock_gate
ICG_CELL := ICGx1_ASAP7_75t_R
RTL_LIST := rtl/avc_vcu.f
MAU_TOP := avc_mau
MAU_RTL_LIST := rtl/avc_mau.f
ISSUE_TOP := avc_issue
ISSUE_RTL_LIST := rtl/avc_issue.f
BUILD := build
JOBS ?= $(shell nproc)
TESTS ?=
MUTANT_FLAGS ?=
MUTANT_TIMEOUT ?= 300
COVERAGE_GOAL := 90

# Blocks whose coverage is printed but not yet held to the goal
# The issue scoreboard's tests are still being written, and reaching 90% on it is the work of
# its own coverage closure, so until then a low figure of that block does not fail make
# coverage. A block missing from the data, a missed cover point and a failed test still fail.
COVERAGE_GOAL_OPEN := $(ISSUE_TOP)

# Port stub of the kit's clock-gate cell for the synthesis branch
ASAP7_SEQ_MODELS ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
CELL_STUBS := $(BUILD)/cells/$(ICG_CELL).v

include tools/tools.mk
include $(wildcard syn/syn.mk syn/pnr.mk model/model.mk dv/replay.mk formal/formal.mk)

# Arguments: top
VERILATOR_LINT = verilator --lint-only -Wall --top-module $(1) $(wildcard rtl/lint_waivers.vlt)
SLANG_LINT = slang --top $(1) -Wextra -Werror

# Coverage runs every listed test in Verilator from a random start state
# The translation tracker bench is built at -O0. Verilator turns its stimulus into one C++
# coroutine of about 240,000 lines, which gcc takes over 15 minutes to compile at -Os and about
# one at -O0, and each of its tests runs in a second or two either way.
COV_OPT = $$([[ @TOP@ == tb_xlate_track ]] && echo -O0 || echo -Os)
COV_BUILD = verilator --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique \
  -j $(JOBS) --build-jobs $(JOBS) -MAKEFLAGS OPT_FAST=$(COV_OPT) \
  -F @FILELIST@ --top-module @TOP@ -Mdir @BUILD@
COV_RUN = @BUILD@/V@TOP@ +verilator+seed+@SEED@ +verilator+rand+reset+2 +verilator+coverage+file+@DIR@/coverage.dat
COV_FAIL_RE = %(Error|Fatal)|Assertion failed
COV_EXCLUSIONS = dv/coverage_exclusions.tsv

export SIM_BUILD SIM_RUN SIM_FAIL_RE JOBS

.PHONY: help tools lint elab test coverage mutants ci clean

help:
	@echo "make tools     check that every tool is on PATH"
	@echo "make lint      Verilator -Wall and slang on the simulation and synthesis builds of every block"
	@echo "make elab      elaboration check of every block for latches, loops, undriven and multiply driven nets"
	@echo "make test      every test in dv/tests.list (TESTS=top:test selects)"
	@echo "make coverage  line, branch and cover-point coverage in Verilator"
	@echo "make formal    SymbiYosys proofs on the reduced build"
	@echo "make mutants   every row of dv/mutants/mutants.tsv"
	@echo "make ci        lint, elab, replay, test, coverage, formal and every mutant"
	@echo "make synth     synthesis of every block at full size at the slow corner, outside CI"
	@echo "               (synth-avc_vcu, synth-avc_mau and synth-avc_issue take one block)"
	@echo "make pnr       synthesis, layout, report check, equivalence and gate-level runs of the VCU and the MAU,"
	@echo "               outside CI (pnr-avc_mau takes one block, BLOCK=avc_mau one step)"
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
	@echo "lint: $(TOP) simulation build"
	$(call VERILATOR_LINT,$(TOP)) -F $(RTL_LIST)
	$(call SLANG_LINT,$(TOP)) -F $(RTL_LIST)
	@echo "lint: $(TOP) synthesis build"
	$(call VERILATOR_LINT,$(TOP)) -DSYNTHESIS -F $(RTL_LIST) $(CELL_STUBS)
	$(call SLANG_LINT,$(TOP)) -DSYNTHESIS -F $(RTL_LIST) $(CELL_STUBS)
	@echo "lint: $(MAU_TOP) simulation build"
	$(call VERILATOR_LINT,$(MAU_TOP)) -F $(MAU_RTL_LIST)
	$(call SLANG_LINT,$(MAU_TOP)) -F $(MAU_RTL_LIST)
	@echo "lint: $(MAU_TOP) synthesis build"
	$(call VERILATOR_LINT,$(MAU_TOP)) -DSYNTHESIS -F $(MAU_RTL_LIST) $(CELL_STUBS)
	$(call SLANG_LINT,$(MAU_TOP)) -DSYNTHESIS -F $(MAU_RTL_LIST) $(CELL_STUBS)
	@echo "lint: $(ISSUE_TOP) simulation build"
	$(call VERILATOR_LINT,$(ISSUE_TOP)) -F $(ISSUE_RTL_LIST)
	$(call SLANG_LINT,$(ISSUE_TOP)) -F $(ISSUE_RTL_LIST)
	@echo "lint: $(ISSUE_TOP) synthesis build"
	$(call VERILATOR_LINT,$(ISSUE_TOP)) -DSYNTHESIS -F $(ISSUE_RTL_LIST) $(CELL_STUBS)
	$(call SLANG_LINT,$(ISSUE_TOP)) -DSYNTHESIS -F $(ISSUE_RTL_LIST) $(CELL_STUBS)
	@echo "lint: clean"

elab: $(CELL_STUBS)
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP) with the clock-gate cell $(ICG_CELL) as a black box"
	$(call ELAB_RUN,$(TOP),$(RTL_LIST)) 2>&1 | tee $(BUILD)/elab/elab.log
	@echo "elab: $(MAU_TOP) with the clock-gate cell $(ICG_CELL) as a black box"
	$(call ELAB_RUN,$(MAU_TOP),$(MAU_RTL_LIST)) 2>&1 | tee $(BUILD)/elab/elab_mau.log
	@echo "elab: $(ISSUE_TOP) with the clock-gate cell $(ICG_CELL) as a black box"
	$(call ELAB_RUN,$(ISSUE_TOP),$(ISSUE_RTL_LIST)) 2>&1 | tee $(BUILD)/elab/elab_issue.log
	@echo "elab: clean"

test:
	TEST_OUT=$(BUILD)/test dv/run_tests.sh $(TESTS)

# Build each bench in Verilator, run the list, then merge and score the RTL of each block
# tb_sys adds no MAU line, branch or cover point beyond the MAU benches, but it stays in the
# run because what it adds to the VCU's figures over tb has not been measured apart.
coverage: SIM_BUILD = $(COV_BUILD)
coverage: SIM_RUN = $(COV_RUN)
coverage: SIM_FAIL_RE = $(COV_FAIL_RE)
coverage:
	mkdir -p $(BUILD)/coverage; rm -rf $(BUILD)/coverage/merged.* $(BUILD)/coverage/annotated; \
	find $(BUILD)/coverage -name coverage.dat -delete; \
	status=0; TEST_OUT=$(BUILD)/coverage dv/run_tests.sh $(TESTS) || status=$$?; \
	dats=$$(find $(BUILD)/coverage -name coverage.dat); \
	test -n "$$dats" || { echo "coverage: no coverage data"; exit 1; }; \
	verilator_coverage --write $(BUILD)/coverage/merged.dat $$dats; \
	verilator_coverage --write-info $(BUILD)/coverage/merged.info $(BUILD)/coverage/merged.dat; \
	verilator_coverage --annotate $(BUILD)/coverage/annotated $(BUILD)/coverage/merged.dat > /dev/null; \
	echo "coverage: annotated sources in $(BUILD)/coverage/annotated"; \
	$(COVERAGE_SCORE) $(COV_EXCLUSIONS) $(BUILD)/coverage/merged.info $(BUILD)/coverage/merged.dat || status=1; \
	exit $$status

# Exclusion rows are file, line, kind (line, or the branch: if, else, cond_then, cond_else), text
# on that line and reason, separated by tabs. A row whose line no longer holds its text fails,
# so an exclusion never drifts onto other code, and so does an excluded point that is hit,
# because its reason no longer holds. Lines come from the info file and branches from the data
# file, merged over instances.
define COVERAGE_SCORE_AWK
function block_of(file) {
  return file ~ /^avc_mau/ ? "avc_mau" : file ~ /^avc_issue/ ? "avc_issue" : "avc_vcu"
}
function field(key, name,   parts, count, i) {
  count = split(key, parts, "\001")
  for (i = 1; i <= count; i++) if (index(parts[i], name "\002") == 1) return substr(parts[i], length(name) + 2)
  return ""
}
FILENAME == ARGV[1] && /^#/ { next }
FILENAME == ARGV[1] && NF {
  if (split($$0, f, "\t") != 5 || f[1] !~ /^avc_[a-z_0-9]*\.sv$$/ || f[2] !~ /^[0-9]+$$/ || f[3] !~ /^(line|if|else|cond_then|cond_else)$$/ || f[5] == "") {
    print "coverage: cannot read exclusion row " FNR ": " $$0; bad++; next
  }
  source = "rtl/" f[1]; text = ""
  for (n = 0; n < f[2] + 0 && (getline text < source) > 0; n++) { }
  close(source)
  if (n < f[2] + 0 || index(text, f[4]) == 0) { print "coverage: exclusion row " FNR " no longer matches " f[1] ":" f[2]; bad++; next }
  excluded[f[3] ":" f[1] ":" f[2]] = f[5]; block_exclusions[block_of(f[1])]++
  next
}
FILENAME ~ /info$$/ && /^SF:/ {
  base = substr($$0, 4); keep = base ~ /(^|\/)rtl\/avc_[^\/]*\.sv$$/; sub(/.*\//, "", base)
  if (keep) seen[base] = 1
}
FILENAME ~ /info$$/ && keep && /^DA:/ {
  split(substr($$0, 4), f, ","); key = base ":" f[1]
  if (("line:" key) in excluded) { used["line:" key] += f[2]; next }
  lines[key] += f[2]
}
FILENAME ~ /dat$$/ && /^C '/ {
  key = substr($$0, 4); sub(/' [0-9]+$$/, "", key); type = field(key, "t")
  if (type == "covergroup") {
    name = field(key, "h"); sub(/^__vlAnonCG_/, "", name); points++
    if ($$NF + 0 == 0) { missed++; print "cover point never hit: " name }
  }
  base = field(key, "f")
  if (type != "branch" || base !~ /(^|\/)rtl\/avc_[^\/]*\.sv$$/) next
  sub(/.*\//, "", base); line = base ":" field(key, "l"); kind = field(key, "o")
  if ((kind ":" line) in excluded) { used[kind ":" line] += $$NF; next }
  branches[line ":" field(key, "n") ":" kind] += $$NF
}
END {
  count = split(expected, names, " ")
  for (i = 1; i <= count; i++) if (!(names[i] in seen)) { print "coverage: no data for " names[i]; absent++ }
  for (key in excluded) {
    if (!(key in used)) { print "coverage: exclusion of " key " matches no coverage point"; bad++ }
    else if (used[key] > 0) { print "coverage: excluded " key " was hit, so its reason no longer holds"; bad++ }
  }
  for (key in lines) {
    split(key, k, ":"); line_total++; file_lines[k[1]]++
    if (lines[key] > 0) { line_hit++; file_line_hit[k[1]]++ }
  }
  for (key in branches) {
    split(key, k, ":"); branch_total++; file_branches[k[1]]++
    if (branches[key] > 0) { branch_hit++; file_branch_hit[k[1]]++ }
  }
  for (i = 1; i <= count; i++) {
    file = names[i]
    if (!(file in seen)) continue
    printf "coverage: %-22s lines %5.1f%% (%d/%d), branches %5.1f%% (%d/%d)\n", file, \
      file_lines[file] ? 100 * file_line_hit[file] / file_lines[file] : 0, file_line_hit[file], file_lines[file], \
      file_branches[file] ? 100 * file_branch_hit[file] / file_branches[file] : 100, file_branch_hit[file], file_branches[file]
    block = block_of(file)
    block_lines[block] += file_lines[file]; block_line_hit[block] += file_line_hit[file]
    block_branches[block] += file_branches[file]; block_branch_hit[block] += file_branch_hit[file]
  }
  if (points == 0) { print "coverage: no cover points in the data"; exit 1 }
  split(goal_open, open_names, " ")
  for (i in open_names) open_block[open_names[i]] = 1
  block_count = split("avc_vcu avc_mau avc_issue", blocks, " ")
  for (b = 1; b <= block_count; b++) {
    block = blocks[b]
    if (block_lines[block] == 0 || block_branches[block] == 0) { print "coverage: no RTL lines or branches of " block " in the data"; low++; continue }
    line_pct = 100 * block_line_hit[block] / block_lines[block]
    branch_pct = 100 * block_branch_hit[block] / block_branches[block]
    printf "coverage: %s lines %.1f%% (%d/%d), branches %.1f%% (%d/%d), %d exclusions, goal %d%%%s\n", block, \
      line_pct, block_line_hit[block], block_lines[block], branch_pct, block_branch_hit[block], block_branches[block], \
      block_exclusions[block], goal, block in open_block ? ", not yet enforced" : ""
    if (block in open_block) continue
    if (line_pct < goal || branch_pct < goal) low++
  }
  printf "coverage: cover points %d/%d hit\n", points - missed, points
  exit (low > 0 || missed > 0 || absent > 0 || bad > 0)
}
endef
export COVERAGE_SCORE_AWK
COVERAGE_FILES = $(filter-out avc_pkg.sv avc_mau_pkg.sv avc_issue_pkg.sv, \
  $(sort $(notdir $(shell cat $(RTL_LIST) $(MAU_RTL_LIST) $(ISSUE_RTL_LIST)))))
COVERAGE_SCORE = awk -v goal=$(COVERAGE_GOAL) -v goal_open="$(COVERAGE_GOAL_OPEN)" -v expected="$(COVERAGE_FILES)" \
  "$$COVERAGE_SCORE_AWK"

mutants:
	TEST_TIMEOUT=$(MUTANT_TIMEOUT) python3 dv/mutants/mutate.py --build $(BUILD)/mutants run $(MUTANT_FLAGS)

ci: tools lint elab replay test coverage formal mutants

clean:
	rm -rf $(BUILD)
