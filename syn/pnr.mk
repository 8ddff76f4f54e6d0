# Layout sign-off

PNR_DIR := $(BLOCK_BUILD)/pnr
PNR_CONFIG := $(if $(filter $(MAU_TOP),$(TOP)),syn/pnr/$(MAU_TOP).mk,syn/pnr/config.mk)
PNR_CORES ?= 4
PNR_FLOW_DIR := $(PNR_DIR)/flow
PNR_RESULTS := $(PNR_FLOW_DIR)/results/asap7/$(TOP)/base
PNR_REPORTS := $(PNR_FLOW_DIR)/reports/asap7/$(TOP)/base
PNR_LOGS := $(PNR_FLOW_DIR)/logs/asap7/$(TOP)/base
PNR_NETLIST := $(SYNTH_DIR)/$(TOP).v
PNR_ROUTED := $(PNR_RESULTS)/6_final.v
PNR_CHECK := python3 syn/pnr/check_reports.py
PNR_STEPS := pnr-layout pnr-check pnr-equiv pnr-gates

# Registers behind each clock gate against the RTL counts, run by make synth
SYNTH_FLOP_CHECK = $(PNR_CHECK) flops --top $(TOP) --filelist $(RTL_LIST)

# Gate-level simulation
GATE_DIR := $(PNR_DIR)/gates
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
ifeq ($(TOP),$(MAU_TOP))
GATE_BENCH := tb_mau
GATE_TEST := mau_modes
GATE_RESET_BENCH := tb_mau_reset_x
GATE_PACKAGES := rtl/avc_pkg.sv rtl/avc_mau_pkg.sv
GATE_FLOP_STUBS := no
else
GATE_BENCH := tb
GATE_TEST := random_mix
GATE_RESET_BENCH := tb_reset_x
GATE_PACKAGES := rtl/avc_pkg.sv
GATE_FLOP_STUBS := yes
endif
GATE_SEED := 1

.PHONY: pnr pnr-block $(addprefix pnr-,$(SIGNOFF_TOPS)) $(PNR_STEPS)

# Sign off every block and fail at the end if any failed
pnr:
	@status=0; for top in $(SIGNOFF_TOPS); do \
	  $(MAKE) --no-print-directory pnr-$$top || { status=1; echo "pnr: $$top failed"; }; \
	done; \
	exit $$status

$(addprefix pnr-,$(SIGNOFF_TOPS)): pnr-%: synth-%
	@$(MAKE) --no-print-directory pnr-block BLOCK=$*

# Run every step after synthesis and fail at the end if any failed
pnr-block:
	@status=0; for step in $(PNR_STEPS); do \
	  start=$$SECONDS; \
	  $(MAKE) --no-print-directory $$step || { status=1; echo "pnr: $$step failed"; }; \
	  echo "pnr: $$step took $$((SECONDS - start)) s"; \
	done; \
	test $$status -eq 0 && echo "pnr: $(TOP) sign-off passed" || echo "pnr: $(TOP) sign-off failed"; \
	exit $$status

pnr-layout:
	@test -f $(PNR_NETLIST) || { echo "pnr: $(PNR_NETLIST) is missing, run make synth" >&2; exit 1; }
	@test -n "$(PNR_ROUTER)" || { echo "pnr: the router is not on PATH" >&2; exit 1; }
	rm -rf $(PNR_FLOW_DIR) $(PNR_DIR)/layout_time.txt
	@mkdir -p $(PNR_FLOW_DIR)
	@echo "pnr: laying out $(TOP) on $(PNR_CORES) cores into $(PNR_FLOW_DIR)"
	start=$$SECONDS; \
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_FLOW_DIR)) \
	  NUM_CORES=$(PNR_CORES) AVC_NETLIST=$(abspath $(PNR_NETLIST)) finish 2>&1 | tee $(PNR_DIR)/layout.log; \
	echo "pnr: layout took $$((SECONDS - start)) s" | tee $(PNR_DIR)/layout_time.txt

# Slack at both corners, DRC, routing, cells and area from the flow's reports
pnr-check:
	$(PNR_CHECK) layout $(PNR_REPORTS) $(PNR_LOGS) --corners WC BC 2>&1 | tee $(PNR_DIR)/check.log

pnr-equiv: EQUIV_DIR = $(PNR_DIR)/equiv
pnr-equiv: EQUIV_NETLIST = $(PNR_ROUTED)
pnr-equiv:
	@test -f $(PNR_ROUTED) || { echo "equiv: $(PNR_ROUTED) is missing, run make pnr-layout" >&2; exit 1; }
	@test -d $(SYNTH_DIR)/stages || { echo "equiv: $(SYNTH_DIR)/stages is missing, run make synth" >&2; exit 1; }
	@echo "equiv: routed netlist against the RTL"
	( $(EQUIV_RUN) ) 2>&1 | tee $(PNR_DIR)/equiv.log
	@echo "equiv: equivalent"

# Netlists from unknown state: one top-level test of the synthesized netlist,
# and the reset check of the synthesized and the routed netlist
# The VCU's testbench reads the RTL's simulation-only flop counts, so the copy
# of each VCU netlist declares them as zero. The MAU's testbench reads none.
pnr-gates:
	@test -f $(PNR_NETLIST) || { echo "gates: $(PNR_NETLIST) is missing, run make synth" >&2; exit 1; }
	@test -f $(PNR_ROUTED) || { echo "gates: $(PNR_ROUTED) is missing, run make pnr-layout" >&2; exit 1; }
	@for file in $(GATE_CELLS); do test -f $$file || { echo "gates: $$file is missing" >&2; exit 1; }; done
	rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)
	for netlist in synth:$(PNR_NETLIST) routed:$(PNR_ROUTED); do \
	  name=$${netlist%%:*}; \
	  if [[ $(GATE_FLOP_STUBS) == yes ]]; then \
	    awk '/^module $(TOP)[ (]/ { top = 1 } \
	      top && /^endmodule/ { print "  int unsigned total_flops = 0;"; print "  int unsigned enabled_flops = 0;"; top = 0 } \
	      { print }' $${netlist#*:} > $(GATE_DIR)/$$name.v; \
	  else \
	    cp $${netlist#*:} $(GATE_DIR)/$$name.v; \
	  fi; \
	  printf '%s\n' $(abspath $(GATE_CELLS)) $(abspath $(GATE_PACKAGES)) $(abspath $(GATE_DIR))/$$name.v \
	    > $(GATE_DIR)/$${name}_cells.f; \
	  { echo "-f $(abspath $(GATE_DIR))/$${name}_cells.f"; echo $(abspath dv/gates/$(GATE_RESET_BENCH).sv); } \
	    > $(GATE_DIR)/$${name}_$(GATE_RESET_BENCH).f; \
	  { echo "+define+AVC_GATE_NETLIST"; echo "-f $(abspath $(GATE_DIR))/$${name}_cells.f"; grep -v '^-F' dv/$(GATE_BENCH).f \
	    | sed -e 's|^+incdir+|+incdir+$(abspath dv)/|' -e '/^[^+-]/s|^|$(abspath dv)/|'; } \
	    > $(GATE_DIR)/$${name}_$(GATE_BENCH).f; \
	done
	status=0; \
	for run in synth:$(GATE_RESET_BENCH):$(GATE_SEED): routed:$(GATE_RESET_BENCH):$(GATE_SEED): \
	    synth:$(GATE_BENCH):$(GATE_SEED):+TEST=$(GATE_TEST); do \
	  IFS=: read -r netlist top seed plusargs <<< "$$run"; \
	  log=$(GATE_DIR)/$${netlist}_$${top}.log; start=$$SECONDS; \
	  (cd $(GATE_DIR) && $(call GATE_SIM_RUN,$${netlist}_$$top.f,$$top,$$seed,$$plusargs)) > $$log 2>&1 \
	    && grep -qE '^[[:space:]]*TEST PASSED[[:space:]]*$$' $$log && ! grep -qE 'TEST FAILED|$(SIM_FAIL_RE)' $$log \
	    && verdict=PASS || { verdict=FAIL; status=1; }; \
	  echo "gates: $$verdict $$top $$plusargs seed $$seed on the $$netlist netlist ($$((SECONDS - start)) s)"; \
	  test $$verdict = PASS || grep -m 10 -E 'TEST FAILED|$(SIM_FAIL_RE)' $$log || tail -n 5 $$log; \
	done; \
	exit $$status
