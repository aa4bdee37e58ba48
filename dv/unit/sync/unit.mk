# Synchronizer and derotator unit test

UNIT_SYNC_DIR   := $(BUILD)/unit-sync
UNIT_SYNC_RTL   := rtl/oui_pkg.sv rtl/lib/oui_ram_1r1w.sv rtl/lib/oui_cmul.sv rtl/lib/oui_delay.sv \
                   rtl/lib/oui_cordic.sv rtl/lib/oui_sincos.sv \
                   $(shell cat rtl/sync/sync.f rtl/cfo/cfo.f)
UNIT_SYNC_VFLAGS := --cc --exe --build --assert -j $(JOBS) -Wno-fatal -O2 \
                    --x-assign unique --x-initial unique
UNIT_SYNC_JOBS  ?= 6

.PHONY: test-unit-sync test-unit-sync-stats

test-unit-sync: unit-sync-build model-lib
	python3 dv/unit/sync/run_unit.py $(UNIT_SYNC_DIR) $(MODEL_BUILD)/liboui_model.so $(UNIT_SYNC_JOBS)

test-unit-sync-stats: unit-sync-build
	python3 dv/unit/sync/stats.py $(UNIT_SYNC_DIR) --jobs $(UNIT_SYNC_JOBS)

.PHONY: unit-sync-build

unit-sync-build:
	@mkdir -p $(UNIT_SYNC_DIR)
	@echo "== test-unit-sync: building the library harness"
	$(VERILATOR) $(UNIT_SYNC_VFLAGS) --Mdir $(UNIT_SYNC_DIR)/lib --top-module tb_lib_top \
	  -o ../tb_lib rtl/lib/oui_cordic.sv rtl/lib/oui_sincos.sv dv/unit/sync/tb_lib_top.sv \
	  dv/unit/sync/tb_lib.cpp > $(UNIT_SYNC_DIR)/build_lib.log
	@echo "== test-unit-sync: building the synchronizer harness"
	$(VERILATOR) $(UNIT_SYNC_VFLAGS) --Mdir $(UNIT_SYNC_DIR)/sync --top-module tb_sync_top \
	  -o ../tb_sync $(UNIT_SYNC_RTL) dv/unit/sync/tb_sync_top.sv dv/unit/sync/tb_sync.cpp \
	  > $(UNIT_SYNC_DIR)/build_sync.log

UNIT_TESTS += test-unit-sync test-unit-sync-stats
UNIT_BENCHES += unit-sync-build
