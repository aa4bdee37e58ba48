# Synthesis and timing on ASAP7

FLOW_HOME   ?= /opt/orfs/flow
SYNTH_BUILD ?= default
SYNTH_DIR   := $(BUILD)/synth
SYNTH_FLOW   = $(MAKE) --no-print-directory -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath syn/config.mk) OUI_FLIST=$(FLIST_$(SYNTH_BUILD)) \
               FLOW_VARIANT=$(SYNTH_BUILD)

.PHONY: synth

synth:
	@test -n "$(FLIST_$(SYNTH_BUILD))" || { echo "FAIL synth: no file list for SYNTH_BUILD=$(SYNTH_BUILD)"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@echo "== synth $(SYNTH_BUILD): yosys"
	TMPDIR=/tmp $(SYNTH_FLOW) synth
	@echo "== synth $(SYNTH_BUILD): timing"
	$(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_3_sta
