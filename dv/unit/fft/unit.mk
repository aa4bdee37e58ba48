# FFT unit testbench

FFT_UNIT_DIR   := $(BUILD)/unit-fft
FFT_UNIT_SRCS  := rtl/oui_pkg.sv $(shell cat rtl/lib/lib.f) $(filter-out rtl/oui_pkg.sv,$(shell cat rtl/fft/fft.f)) \
                  dv/unit/fft/tb_fft_top.sv
FFT_UNIT_BIN   := $(FFT_UNIT_DIR)/Vtb_fft_top
FFT_UNIT_RUNS  := qam:1 qam:7 reset:3 levels:2 sweep:2 late:4 late:11 edge:8 lookback:5 full:6

.PHONY: test-unit-fft unit-fft-build

$(FFT_UNIT_BIN): $(FFT_UNIT_SRCS) dv/unit/fft/tb_fft.cpp dv/unit/fft/unit.mk
	@mkdir -p $(FFT_UNIT_DIR)
	@echo "== unit-fft: build"
	$(VERILATOR) --cc --exe --build --assert -Wall -Wno-fatal --x-assign unique --x-initial unique --top-module tb_fft_top \
	  -Mdir $(FFT_UNIT_DIR) -o Vtb_fft_top -CFLAGS "-O2 -std=c++17" \
	  rtl/lint_waivers.vlt $(FFT_UNIT_SRCS) dv/unit/fft/tb_fft.cpp > $(FFT_UNIT_DIR)/build.log 2>&1 \
	  || { tail -40 $(FFT_UNIT_DIR)/build.log; echo "FAIL unit-fft: build"; exit 1; }

unit-fft-build: $(FFT_UNIT_BIN)

test-unit-fft: $(FFT_UNIT_BIN)
	@echo "== unit-fft: run $(words $(FFT_UNIT_RUNS)) scenarios"
	@fail=0; \
	for run in $(FFT_UNIT_RUNS); do \
	  scen=$${run%%:*}; seed=$${run##*:}; \
	  $(FFT_UNIT_BIN) $$scen $$seed > $(FFT_UNIT_DIR)/$$scen-$$seed.log 2>&1; rc=$$?; \
	  cat $(FFT_UNIT_DIR)/$$scen-$$seed.log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_fft $$scen seed $$seed" $(FFT_UNIT_DIR)/$$scen-$$seed.log; then \
	    echo "FAIL unit-fft: $$scen seed $$seed"; fail=1; \
	  fi; \
	done; \
	if [ $$fail -ne 0 ]; then echo "FAIL test-unit-fft"; exit 1; fi; \
	echo "PASS test-unit-fft"

UNIT_TESTS += test-unit-fft
UNIT_BENCHES += $(FFT_UNIT_BIN)
