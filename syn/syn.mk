# Synthesis

SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := syn/$(TOP).sdc
SYNTH_RESET := i_rst_n
SYNTH_SOURCES = $(addprefix $(dir $(RTL_LIST)),$(shell cat $(RTL_LIST)))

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

.PHONY: synth

synth:
	@for file in $(SYNTH_LIBS) $(SYNTH_SDC) $(SYNTH_SOURCES); do \
	  test -f $$file || { echo "synth: $$file is missing" >&2; exit 1; }; \
	done
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_DIR)/$(TOP).v $(SYNTH_DIR)/synth_*.txt
	@echo "synth: $(TOP) at the slow corner into $(SYNTH_DIR)"
	$(SYNTH_RUN) 2>&1 | tee $(SYNTH_DIR)/synth.log
