# Synthesis

# Blocks taken by make synth and make pnr
# Each block runs in a make of its own with BLOCK set, which selects its top,
# file list and build folder here. The VCU keeps the folders it had alone.
# The issue scoreboard is synthesized but not yet laid out, because it has no
# layout config, so make pnr takes only the blocks of SIGNOFF_TOPS.
SIGNOFF_TOPS := $(TOP) $(MAU_TOP)
SYNTH_TOPS := $(SIGNOFF_TOPS) $(ISSUE_TOP)
BLOCK ?= $(TOP)
ifeq ($(BLOCK),$(MAU_TOP))
TOP := $(MAU_TOP)
RTL_LIST := $(MAU_RTL_LIST)
BLOCK_BUILD := $(BUILD)/$(MAU_TOP)
else ifeq ($(BLOCK),$(ISSUE_TOP))
TOP := $(ISSUE_TOP)
RTL_LIST := $(ISSUE_RTL_LIST)
BLOCK_BUILD := $(BUILD)/$(ISSUE_TOP)
ifneq ($(filter pnr pnr-%,$(MAKECMDGOALS)),)
$(error $(ISSUE_TOP) has no layout config yet, so the pnr steps do not take it)
endif
else ifeq ($(BLOCK),$(TOP))
BLOCK_BUILD := $(BUILD)
else
$(error BLOCK must be one of $(SYNTH_TOPS))
endif

SYNTH_DIR := $(BLOCK_BUILD)/synth
SYNTH_SDC := syn/$(TOP).sdc
SYNTH_RESET := i_rst_n
SYNTH_SOURCES = $(addprefix $(dir $(RTL_LIST)),$(shell cat $(RTL_LIST)))

# Combinational path through the block, reported on its own
# The issue scoreboard has none by design (its steps and operand beats leave
# registers), so it names none, and synthesis then fails on any path from a
# data input to an output.
ifeq ($(TOP),$(ISSUE_TOP))
SYNTH_THROUGH_NAME :=
SYNTH_THROUGH_FROM :=
SYNTH_THROUGH_TO :=
else ifeq ($(TOP),$(MAU_TOP))
SYNTH_THROUGH_NAME := notice
SYNTH_THROUGH_FROM := i_kill_valid i_kill_mask i_ans_event_valid i_ans_event i_irq_accept_valid i_irq_accept
SYNTH_THROUGH_TO := o_xlate_valid o_mem_valid
else
SYNTH_THROUGH_NAME := grant
SYNTH_THROUGH_FROM := i_wr_req_valid i_wr_req
SYNTH_THROUGH_TO := o_wr_grant o_wr_elem_limit
endif

# Slow corner of the ASAP7 platform
# These are the platform's WC_NLDM_LIB_FILES and DONT_USE_CELLS for RVT. The
# clock-gate cells stay barred because the design places its own.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: synth synth-block $(addprefix synth-,$(SYNTH_TOPS))

# Synthesize every block and fail at the end if any failed
synth:
	@status=0; for top in $(SYNTH_TOPS); do \
	  $(MAKE) --no-print-directory synth-$$top || { status=1; echo "synth: $$top failed"; }; \
	done; \
	exit $$status

$(addprefix synth-,$(SYNTH_TOPS)): synth-%:
	@$(MAKE) --no-print-directory synth-block BLOCK=$*

synth-block:
	@for file in $(SYNTH_LIBS) $(SYNTH_SDC) $(SYNTH_SOURCES); do \
	  test -f $$file || { echo "synth: $$file is missing" >&2; exit 1; }; \
	done
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/$(TOP).v $(SYNTH_DIR)/synth_*.txt
	@echo "synth: $(TOP) at the slow corner into $(SYNTH_DIR)"
	$(SYNTH_RUN) 2>&1 | tee $(SYNTH_DIR)/synth.log
