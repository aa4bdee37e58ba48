# Ouidah-RX unit layout on ASAP7

FLOW_HOME ?= /opt/orfs/flow
PNR_CORES ?= 4
PNR_DIR   := $(BUILD)/pnr

# Units from small to large, and the build each is laid out in
PNR_UNITS ?= oui_ctl oui_cfo oui_trk oui_fft oui_sync oui_chest oui_sqrd oui_det
PNR_BUILD_oui_sync  ?= default
PNR_BUILD_oui_cfo   ?= default
PNR_BUILD_oui_fft   ?= default
PNR_BUILD_oui_chest ?= default
PNR_BUILD_oui_sqrd  ?= default
PNR_BUILD_oui_trk   ?= min
PNR_BUILD_oui_det   ?= default
PNR_BUILD_oui_ctl   ?= default

PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_DIR)/$(1) -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath syn/pnr/config.mk) OUI_UNIT=$(1) \
           OUI_FLIST=$(FLIST_$(PNR_BUILD_$(1))) FLOW_VARIANT=$(PNR_BUILD_$(1)) \
           NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-synth-,$(PNR_UNITS))

# Carry on past a failed unit so that the summary covers every unit
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || { echo "FAIL pnr $$unit: layout stopped"; status=1; }; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

# Synthesize one unit only, to learn its size
$(addprefix pnr-synth-,$(PNR_UNITS)): pnr-synth-%:
	@test -n "$(FLIST_$(PNR_BUILD_$*))" || { echo "FAIL pnr $*: no file list for build $(PNR_BUILD_$*)"; exit 1; }
	@mkdir -p $(PNR_DIR)/$*
	@echo "== pnr $* ($(PNR_BUILD_$*) build): synthesis"
	TMPDIR=/tmp $(call PNR_FLOW,$*) synth

# Lay out one unit, then time it at both corners
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLIST_$(PNR_BUILD_$*))" || { echo "FAIL pnr $*: no file list for build $(PNR_BUILD_$*)"; exit 1; }
	@mkdir -p $(PNR_DIR)/$*
	@echo "== pnr $* ($(PNR_BUILD_$*) build): layout"
	TMPDIR=/tmp $(call PNR_FLOW,$*) finish
	@echo "== pnr $* ($(PNR_BUILD_$*) build): timing at both corners"
	@rm -f $(PNR_DIR)/$*/reports/asap7/$*/$(PNR_BUILD_$*)/7_corners.rpt
	$(call PNR_FLOW,$*) run RUN_SCRIPT=$(abspath syn/pnr/corners.tcl) RUN_LOG_NAME_STEM=7_corners

pnr-report:
	python3 scripts/pnr_report.py --dir $(PNR_DIR) $(foreach u,$(PNR_UNITS),$(u):$(PNR_BUILD_$(u)))
