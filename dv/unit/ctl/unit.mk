# oui_ctl unit testbenches

CTL_UNIT_DIR  := $(BUILD)/unit-ctl
CTL_UNIT_LIB  := $(filter-out rtl/lib/oui_fifo.sv,$(shell cat rtl/lib/lib.f)) rtl/lib/oui_fifo.sv
CTL_UNIT_SRCS := rtl/oui_pkg.sv $(CTL_UNIT_LIB) $(shell cat rtl/ctl/ctl.f)
CTL_UNIT_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
                   -Wno-fatal -Wno-lint -Wno-style
CTL_BUF_SEEDS := 1 2 3
CTL_MIN_DEFS  := +define+OUI_MAX_STREAMS=2 +define+OUI_BW40_EN=0

.PHONY: test-unit-ctl unit-ctl-build

$(CTL_UNIT_DIR)/buf-default/tb: $(CTL_UNIT_SRCS) dv/unit/ctl/tb_ctl_llr_buf.sv dv/unit/ctl/unit.mk
$(CTL_UNIT_DIR)/buf-min/tb: $(CTL_UNIT_SRCS) dv/unit/ctl/tb_ctl_llr_buf.sv dv/unit/ctl/unit.mk
$(CTL_UNIT_DIR)/buf-%/tb:
	@mkdir -p $(CTL_UNIT_DIR)/buf-$*
	@echo "== unit-ctl: build the elastic buffer bench ($*)"
	$(VERILATOR) $(CTL_UNIT_VFLAGS) $(if $(filter min,$*),$(CTL_MIN_DEFS)) \
	  --top-module tb_ctl_llr_buf -Mdir $(CTL_UNIT_DIR)/buf-$* -o tb \
	  $(CTL_UNIT_SRCS) dv/unit/ctl/tb_ctl_llr_buf.sv > $(CTL_UNIT_DIR)/buf-$*/build.log 2>&1 \
	  || { tail -40 $(CTL_UNIT_DIR)/buf-$*/build.log; echo "FAIL unit-ctl: build buf-$*"; exit 1; }

$(CTL_UNIT_DIR)/ctl-default/tb: $(CTL_UNIT_SRCS) dv/unit/ctl/tb_ctl.sv dv/unit/ctl/unit.mk
$(CTL_UNIT_DIR)/ctl-min/tb: $(CTL_UNIT_SRCS) dv/unit/ctl/tb_ctl.sv dv/unit/ctl/unit.mk
$(CTL_UNIT_DIR)/ctl-%/tb:
	@mkdir -p $(CTL_UNIT_DIR)/ctl-$*
	@echo "== unit-ctl: build the sequencer and register bench ($*)"
	$(VERILATOR) $(CTL_UNIT_VFLAGS) $(if $(filter min,$*),$(CTL_MIN_DEFS)) \
	  --top-module tb_ctl -Mdir $(CTL_UNIT_DIR)/ctl-$* -o tb \
	  $(CTL_UNIT_SRCS) dv/unit/ctl/tb_ctl.sv > $(CTL_UNIT_DIR)/ctl-$*/build.log 2>&1 \
	  || { tail -40 $(CTL_UNIT_DIR)/ctl-$*/build.log; echo "FAIL unit-ctl: build ctl-$*"; exit 1; }

CTL_UNIT_BENCHES := $(CTL_UNIT_DIR)/buf-default/tb $(CTL_UNIT_DIR)/buf-min/tb \
                    $(CTL_UNIT_DIR)/ctl-default/tb $(CTL_UNIT_DIR)/ctl-min/tb

unit-ctl-build: $(CTL_UNIT_BENCHES)

test-unit-ctl: $(CTL_UNIT_BENCHES)
	@fail=0; \
	for b in default min; do for s in $(CTL_BUF_SEEDS); do \
	  log=$(CTL_UNIT_DIR)/buf-$$b/seed-$$s.log; \
	  echo "== unit-ctl: elastic buffer, $$b build, seed $$s"; \
	  $(CTL_UNIT_DIR)/buf-$$b/tb +verilator+seed+$$s +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	  grep -E "^(latency|throughput|phase|PASS|FAIL|ERROR)|Assertion" $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_ctl_llr_buf" $$log; then \
	    echo "FAIL unit-ctl: buffer $$b seed $$s"; fail=1; fi; \
	done; done; \
	for b in default min; do \
	  log=$(CTL_UNIT_DIR)/ctl-$$b/run.log; \
	  echo "== unit-ctl: sequencer, header return and registers, $$b build"; \
	  $(CTL_UNIT_DIR)/ctl-$$b/tb +verilator+seed+1 +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	  grep -E "^(packet|register|descriptors|PASS|FAIL|ERROR)|Assertion" $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_ctl:" $$log; then \
	    echo "FAIL unit-ctl: ctl $$b"; fail=1; fi; \
	done; \
	if [ $$fail -ne 0 ]; then echo "FAIL test-unit-ctl"; exit 1; fi; \
	echo "PASS test-unit-ctl"

UNIT_TESTS += test-unit-ctl
UNIT_BENCHES += $(CTL_UNIT_BENCHES)
