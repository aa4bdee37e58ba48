# oui_sqrd and oui_chest unit testbenches

SQRD_UNIT_DIR   := $(BUILD)/unit-sqrd
SQRD_UNIT_RTL   := rtl/oui_pkg.sv $(shell cat rtl/lib/lib.f) $(shell cat rtl/chest/chest.f) \
                   $(shell cat rtl/sqrd/sqrd.f)
SQRD_UNIT_BIN   := $(SQRD_UNIT_DIR)/sqrd/Vtb_sqrd
CHEST_UNIT_BIN  := $(SQRD_UNIT_DIR)/chest/Vtb_chest
SQRD_UNIT_RUNS  := rsqrt:1 rsqrt:2 basic:1 levels:1 levels:2 levels:3 busy:1 busy:4 floor:1 floor:5 \
                   reset:1 reset:2
CHEST_UNIT_SEEDS := 1 2 3 4 5 6 7 8
SORTED_UNIT_SEEDS := 1 2 3 4 5 6 7 8
CHEST_UNIT_MIN  := $(if $(findstring OUI_MAX_STREAMS=2,$(SQRD_UNIT_DEFS)),2 0,4 1)

.PHONY: test-unit-sqrd unit-sqrd-build

$(SQRD_UNIT_BIN): $(SQRD_UNIT_RTL) dv/unit/sqrd/tb_sqrd.sv dv/unit/sqrd/unit.mk
	@mkdir -p $(dir $@)
	@echo "== unit-sqrd: build tb_sqrd"
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_sqrd $(SQRD_UNIT_DEFS) \
	  -Mdir $(dir $@) -o Vtb_sqrd $(SQRD_UNIT_RTL) dv/unit/sqrd/tb_sqrd.sv > $(dir $@)build.log 2>&1 \
	  || { tail -40 $(dir $@)build.log; echo "FAIL unit-sqrd: build tb_sqrd"; exit 1; }

$(CHEST_UNIT_BIN): $(SQRD_UNIT_RTL) dv/unit/sqrd/tb_chest.sv dv/unit/sqrd/unit.mk
	@mkdir -p $(dir $@)
	@echo "== unit-sqrd: build tb_chest"
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_chest $(SQRD_UNIT_DEFS) \
	  -Mdir $(dir $@) -o Vtb_chest $(SQRD_UNIT_RTL) dv/unit/sqrd/tb_chest.sv > $(dir $@)build.log 2>&1 \
	  || { tail -40 $(dir $@)build.log; echo "FAIL unit-sqrd: build tb_chest"; exit 1; }

unit-sqrd-build: $(SQRD_UNIT_BIN) $(CHEST_UNIT_BIN)

test-unit-sqrd: $(SQRD_UNIT_BIN) $(CHEST_UNIT_BIN)
	@echo "== unit-sqrd: run $(words $(SQRD_UNIT_RUNS)) sqrd scenarios, $(words $(SORTED_UNIT_SEEDS)) sorted-QR cases and $(words $(CHEST_UNIT_SEEDS)) chest seeds"
	@fail=0; \
	for run in $(SQRD_UNIT_RUNS); do \
	  scen=$${run%%:*}; seed=$${run##*:}; log=$(SQRD_UNIT_DIR)/sqrd-$$scen-$$seed.log; \
	  $(SQRD_UNIT_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +scen=$$scen +seed=$$seed > $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|ERROR)|worst|Assertion" $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_sqrd $$scen seed $$seed" $$log; then \
	    echo "FAIL unit-sqrd: sqrd $$scen seed $$seed"; fail=1; \
	  fi; \
	done; \
	for seed in $(SORTED_UNIT_SEEDS); do \
	  case=$(SQRD_UNIT_DIR)/sorted-$$seed.txt; log=$(SQRD_UNIT_DIR)/sorted-$$seed.log; \
	  python3 dv/unit/sqrd/sqrd_model.py $$seed $$case $(CHEST_UNIT_MIN) > $$log 2>&1 \
	    && $(SQRD_UNIT_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +scen=sorted +seed=$$seed \
	       +case=$$case >> $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|ERROR)|sqrd_model: [0-9]+ tones|Assertion|Error|Traceback|SystemExit" $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_sqrd sorted seed $$seed" $$log; then \
	    echo "FAIL unit-sqrd: sorted seed $$seed"; fail=1; \
	  fi; \
	done; \
	for seed in $(CHEST_UNIT_SEEDS); do \
	  stim=$(SQRD_UNIT_DIR)/chest-$$seed.stim; exp=$(SQRD_UNIT_DIR)/chest-$$seed.exp; \
	  log=$(SQRD_UNIT_DIR)/chest-$$seed.log; \
	  python3 dv/unit/sqrd/chest_model.py $$seed $$stim $$exp $(CHEST_UNIT_MIN) > $$log 2>&1 \
	    && $(CHEST_UNIT_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +stim=$$stim +exp=$$exp >> $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|ERROR)|checked|Assertion|Error|Traceback" $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_chest $$stim" $$log; then \
	    echo "FAIL unit-sqrd: chest seed $$seed"; fail=1; \
	  fi; \
	done; \
	if [ $$fail -ne 0 ]; then echo "FAIL test-unit-sqrd"; exit 1; fi; \
	echo "PASS test-unit-sqrd"

UNIT_TESTS += test-unit-sqrd
UNIT_BENCHES += $(SQRD_UNIT_BIN) $(CHEST_UNIT_BIN)
