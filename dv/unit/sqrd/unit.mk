# oui_sqrd and oui_chest unit testbenches

SQRD_UNIT_DIR     := $(BUILD)/unit-sqrd
SQRD_UNIT_RTL     := rtl/oui_pkg.sv $(shell cat rtl/lib/lib.f) $(shell cat rtl/chest/chest.f) \
                     $(shell cat rtl/sqrd/sqrd.f)
SQRD_UNIT_BUILDS  := default min
SQRD_UNIT_RUNS    := rsqrt:1 rsqrt:2 basic:1 levels:1 levels:2 levels:3 busy:1 busy:4 floor:1 floor:5 \
                     reset:1 reset:2
CHEST_UNIT_SEEDS  := 1 2 3 4 5 6 7 8
SORTED_UNIT_SEEDS := 1 2 3 4 5 6 7 8

# set the defines and model arguments of each build
SQRD_UNIT_DEFS_default  :=
SQRD_UNIT_DEFS_min      := +define+OUI_MAX_STREAMS=2 +define+OUI_BW40_EN=0
SQRD_UNIT_MODEL_default := 4 1
SQRD_UNIT_MODEL_min     := 2 0

SQRD_UNIT_BINS  := $(foreach b,$(SQRD_UNIT_BUILDS),$(SQRD_UNIT_DIR)/$(b)/sqrd/Vtb_sqrd)
CHEST_UNIT_BINS := $(foreach b,$(SQRD_UNIT_BUILDS),$(SQRD_UNIT_DIR)/$(b)/chest/Vtb_chest)
SQRD_UNIT_TESTS := $(addprefix test-unit-sqrd-,$(SQRD_UNIT_BUILDS))
SQRD_UNIT_BUILD_TARGETS := $(foreach b,$(SQRD_UNIT_BUILDS),unit-sqrd-$(b)-build)

.PHONY: test-unit-sqrd unit-sqrd-build $(SQRD_UNIT_TESTS) $(SQRD_UNIT_BUILD_TARGETS)

$(SQRD_UNIT_BINS): $(SQRD_UNIT_DIR)/%/sqrd/Vtb_sqrd: $(SQRD_UNIT_RTL) dv/unit/sqrd/tb_sqrd.sv dv/unit/sqrd/unit.mk
	@mkdir -p $(dir $@)
	@echo "== unit-sqrd $*: build tb_sqrd"
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_sqrd $(SQRD_UNIT_DEFS_$*) \
	  -Mdir $(dir $@) -o Vtb_sqrd $(SQRD_UNIT_RTL) dv/unit/sqrd/tb_sqrd.sv > $(dir $@)build.log 2>&1 \
	  || { tail -40 $(dir $@)build.log; echo "FAIL unit-sqrd $*: build tb_sqrd"; exit 1; }

$(CHEST_UNIT_BINS): $(SQRD_UNIT_DIR)/%/chest/Vtb_chest: $(SQRD_UNIT_RTL) dv/unit/sqrd/tb_chest.sv dv/unit/sqrd/unit.mk
	@mkdir -p $(dir $@)
	@echo "== unit-sqrd $*: build tb_chest"
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  --top-module tb_chest $(SQRD_UNIT_DEFS_$*) \
	  -Mdir $(dir $@) -o Vtb_chest $(SQRD_UNIT_RTL) dv/unit/sqrd/tb_chest.sv > $(dir $@)build.log 2>&1 \
	  || { tail -40 $(dir $@)build.log; echo "FAIL unit-sqrd $*: build tb_chest"; exit 1; }

$(SQRD_UNIT_BUILD_TARGETS): unit-sqrd-%-build: $(SQRD_UNIT_DIR)/%/sqrd/Vtb_sqrd $(SQRD_UNIT_DIR)/%/chest/Vtb_chest

unit-sqrd-build: $(SQRD_UNIT_BUILD_TARGETS)

# Run each build as its own target, so that make -j can run both at once. Every output line
# names its build, because the two builds print into the same stream.
$(SQRD_UNIT_TESTS): test-unit-sqrd-%: $(SQRD_UNIT_DIR)/%/sqrd/Vtb_sqrd $(SQRD_UNIT_DIR)/%/chest/Vtb_chest
	@echo "== unit-sqrd $*: run $(words $(SQRD_UNIT_RUNS)) sqrd scenarios, $(words $(SORTED_UNIT_SEEDS)) sorted-QR cases and $(words $(CHEST_UNIT_SEEDS)) chest seeds"
	@dir=$(SQRD_UNIT_DIR)/$*; tag="unit-sqrd $*:"; fail=0; \
	for run in $(SQRD_UNIT_RUNS); do \
	  scen=$${run%%:*}; seed=$${run##*:}; log=$$dir/sqrd-$$scen-$$seed.log; \
	  $$dir/sqrd/Vtb_sqrd +verilator+rand+reset+2 +verilator+seed+$$seed +scen=$$scen +seed=$$seed > $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|ERROR)|worst|Assertion" $$log | sed "s/^/$$tag /"; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_sqrd $$scen seed $$seed" $$log; then \
	    echo "FAIL $$tag sqrd $$scen seed $$seed (log $$log)"; fail=1; \
	  fi; \
	done; \
	for seed in $(SORTED_UNIT_SEEDS); do \
	  case=$$dir/sorted-$$seed.txt; log=$$dir/sorted-$$seed.log; \
	  python3 dv/unit/sqrd/sqrd_model.py $$seed $$case $(SQRD_UNIT_MODEL_$*) > $$log 2>&1 \
	    && $$dir/sqrd/Vtb_sqrd +verilator+rand+reset+2 +verilator+seed+$$seed +scen=sorted +seed=$$seed \
	       +case=$$case >> $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|ERROR)|sqrd_model: [0-9]+ tones|Assertion|Error|Traceback|SystemExit" $$log \
	    | sed "s/^/$$tag /"; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_sqrd sorted seed $$seed" $$log; then \
	    echo "FAIL $$tag sorted seed $$seed (log $$log)"; fail=1; \
	  fi; \
	done; \
	for seed in $(CHEST_UNIT_SEEDS); do \
	  stim=$$dir/chest-$$seed.stim; exp=$$dir/chest-$$seed.exp; log=$$dir/chest-$$seed.log; \
	  python3 dv/unit/sqrd/chest_model.py $$seed $$stim $$exp $(SQRD_UNIT_MODEL_$*) > $$log 2>&1 \
	    && $$dir/chest/Vtb_chest +verilator+rand+reset+2 +verilator+seed+$$seed +stim=$$stim +exp=$$exp >> $$log 2>&1; rc=$$?; \
	  grep -E "^(PASS|FAIL|ERROR)|checked|Assertion|Error|Traceback" $$log | sed "s/^/$$tag /"; \
	  if [ $$rc -ne 0 ] || ! grep -q "^PASS tb_chest $$stim" $$log; then \
	    echo "FAIL $$tag chest seed $$seed (log $$log)"; fail=1; \
	  fi; \
	done; \
	if [ $$fail -ne 0 ]; then echo "FAIL test-unit-sqrd-$*"; exit 1; fi; \
	echo "PASS test-unit-sqrd-$*"

test-unit-sqrd: $(SQRD_UNIT_TESTS)
	@echo "PASS test-unit-sqrd on both builds"

UNIT_TESTS += test-unit-sqrd
UNIT_BENCHES += $(SQRD_UNIT_BINS) $(CHEST_UNIT_BINS)
