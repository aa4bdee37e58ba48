# Ouidah-RX unit layout on ASAP7

FLOW_HOME ?= /opt/orfs/flow
PNR_CORES ?= 4
PNR_DIR   := $(BUILD)/pnr

# Units laid out whole, units too large for that, and the build each is run in
PNR_UNITS ?= oui_ctl oui_cfo oui_trk
PNR_LARGE ?= oui_fft oui_chest oui_sync oui_det oui_sqrd
PNR_BUILD_oui_sync  ?= min
PNR_BUILD_oui_cfo   ?= default
PNR_BUILD_oui_fft   ?= default
PNR_BUILD_oui_chest ?= min
PNR_BUILD_oui_sqrd  ?= min
PNR_BUILD_oui_trk   ?= min
PNR_BUILD_oui_det   ?= min
PNR_BUILD_oui_ctl   ?= default

# Blocks of the large units are laid out in full, each with the top parameters of the
# instance it stands for
PNR_BLOCKS ?= oui_det_rotate oui_sync_fcfo oui_fft_bf oui_chest_noise oui_sqrd_cmul \
              oui_cmul oui_sync_acorr oui_sqrd_single oui_fft_twiddle oui_det_row oui_sync_seq
# Blocks whose detailed routing does not fit this machine, placed and routed globally only
PNR_GRT_BLOCKS ?= oui_sqrd_store
PNR_BUILD_oui_fft_bf       ?= default
PNR_BUILD_oui_fft_twiddle  ?= default
PNR_BUILD_oui_sync_fcfo    ?= min
PNR_BUILD_oui_sync_acorr   ?= min
PNR_BUILD_oui_sync_seq     ?= min
PNR_BUILD_oui_chest_noise  ?= min
PNR_BUILD_oui_cmul         ?= min
PNR_BUILD_oui_det_rotate   ?= min
PNR_BUILD_oui_det_row      ?= min
PNR_BUILD_oui_sqrd_cmul    ?= min
PNR_BUILD_oui_sqrd_single  ?= min
PNR_BUILD_oui_sqrd_store   ?= default
PNR_PARAMS_oui_fft_bf      ?= STAGE 2
PNR_PARAMS_oui_fft_twiddle ?= STAGE 6
PNR_PARAMS_oui_sqrd_cmul   ?= A_W 23 B_W 18 CONJ 0
PNR_PARAMS_oui_sqrd_single ?= META_W 9
# oui_cmul stands for one antenna of the rotation in oui_chest_update, because the whole
# update (about 52,000 cells) is too large to route in detail
PNR_PARAMS_oui_cmul        ?= A_W 16 B_W 16

# Flow settings of one block, as make assignments
# Repair hold of oui_cmul to 40 ps rather than 10 ps. Its fast-corner clock tree is about
# 51 ps, shorter than the 70 ps of the port clock, and with 10 ps its registered outputs
# failed port hold at BC by 4.1 ps after routing.
PNR_VARS_oui_cmul          ?= HOLD_SLACK_MARGIN=40

# oui_sqrd_store times its inputs against the clock of its macros, in its own SDC, and
# gives its 32 macros 10 um channels for the 200 pins on one edge of each. Earlier
# layouts packed them 4 um apart and global routing overflowed between them. The flow
# reads the synthesis clock period from the SDC, which no longer states it.
# Note that its detailed routing does not fit this machine. The router grew by about
# 4 GB for every tenth of its first pass and was stopped at 12 GB, so only
# make pnr-grt-oui_sqrd_store completes.
PNR_PERIOD = $(shell sed -nE 's/^set\s+clk_period\s+([0-9]+).*/\1/p' syn/constraint.sdc)
PNR_VARS_oui_sqrd_store    ?= SDC_FILE=$(abspath syn/pnr/oui_sqrd_store.sdc) \
                              ABC_CLOCK_PERIOD_IN_PS=$(PNR_PERIOD) \
                              CORE_UTILIZATION=25 MACRO_PLACE_HALO="5 3"

PNR_ALL = $(PNR_UNITS) $(PNR_BLOCKS)
PNR_GRT = $(PNR_LARGE) $(PNR_GRT_BLOCKS)
PNR_ANY = $(PNR_ALL) $(PNR_GRT)

# $(1) unit or block, $(2) flow variant
PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_DIR)/$(1) -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(abspath syn/pnr/config.mk) OUI_UNIT=$(1) \
           OUI_FLIST=$(FLIST_$(PNR_BUILD_$(1))) FLOW_VARIANT=$(2) \
           VERILOG_TOP_PARAMS="$(PNR_PARAMS_$(1))" NUM_CORES=$(PNR_CORES) $(PNR_VARS_$(1))

PNR_CHECK = @test -n "$(FLIST_$(PNR_BUILD_$(1)))" || { echo "FAIL pnr $(1): no file list for build $(PNR_BUILD_$(1))"; exit 1; }

.PHONY: pnr pnr-grt pnr-report pnr-report-grt
.PHONY: $(addprefix pnr-,$(PNR_ALL)) $(addprefix pnr-synth-,$(PNR_ANY)) $(addprefix pnr-grt-,$(PNR_ANY))

# Carry on past a failed unit so that the summary covers every unit
pnr:
	@status=0; \
	for unit in $(PNR_ALL); do \
	  $(MAKE) --no-print-directory pnr-$$unit || { echo "FAIL pnr $$unit: layout stopped"; status=1; }; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

# Place and globally route every large unit whole, and the blocks too large to route in detail
pnr-grt:
	@status=0; \
	for unit in $(PNR_GRT); do \
	  $(MAKE) --no-print-directory pnr-grt-$$unit || { echo "FAIL pnr $$unit: global routing stopped"; status=1; }; \
	done; \
	$(MAKE) --no-print-directory pnr-report-grt || status=1; \
	exit $$status

# Synthesize one unit only, to learn its size
$(addprefix pnr-synth-,$(PNR_ANY)): pnr-synth-%:
	$(call PNR_CHECK,$*)
	@mkdir -p $(PNR_DIR)/$*
	@echo "== pnr $* ($(PNR_BUILD_$*) build): synthesis"
	TMPDIR=/tmp $(call PNR_FLOW,$*,$(PNR_BUILD_$*)) synth

# Lay out one unit, then time it at both corners
$(addprefix pnr-,$(PNR_ALL)): pnr-%:
	$(call PNR_CHECK,$*)
	@mkdir -p $(PNR_DIR)/$*
	@echo "== pnr $* ($(PNR_BUILD_$*) build): layout"
	TMPDIR=/tmp $(call PNR_FLOW,$*,$(PNR_BUILD_$*)) finish
	@echo "== pnr $* ($(PNR_BUILD_$*) build): timing at both corners"
	@rm -f $(PNR_DIR)/$*/reports/asap7/$*/$(PNR_BUILD_$*)/7_corners.rpt
	$(call PNR_FLOW,$*,$(PNR_BUILD_$*)) run RUN_SCRIPT=$(abspath syn/pnr/corners.tcl) \
	  RUN_LOG_NAME_STEM=7_corners OUI_STAGE=final

# Place a whole unit and route it globally, without detailed routing, then time it at both
# corners with wires estimated from the routing guides
$(addprefix pnr-grt-,$(PNR_ANY)): pnr-grt-%:
	$(call PNR_CHECK,$*)
	@mkdir -p $(PNR_DIR)/$*
	@echo "== pnr $* ($(PNR_BUILD_$*) build): placement and global routing"
	TMPDIR=/tmp $(call PNR_FLOW,$*,$(PNR_BUILD_$*)-grt) grt
	@echo "== pnr $* ($(PNR_BUILD_$*) build): timing at both corners after global routing"
	@rm -f $(PNR_DIR)/$*/reports/asap7/$*/$(PNR_BUILD_$*)-grt/7_corners_grt.rpt
	$(call PNR_FLOW,$*,$(PNR_BUILD_$*)-grt) run RUN_SCRIPT=$(abspath syn/pnr/corners.tcl) \
	  RUN_LOG_NAME_STEM=7_corners_grt OUI_STAGE=grt

pnr-report:
	python3 scripts/pnr_report.py --dir $(PNR_DIR) $(foreach u,$(PNR_ALL),$(u):$(PNR_BUILD_$(u)))

pnr-report-grt:
	python3 scripts/pnr_report.py --dir $(PNR_DIR) --stage grt $(foreach u,$(PNR_GRT),$(u):$(PNR_BUILD_$(u)))
