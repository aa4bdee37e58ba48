# RTL line and branch coverage

COV_BUILD   ?= $(BUILD)/cov
COV_GOAL    ?= 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_KNOWN   ?= dv/tests/known_issues.txt
COV_TB      := $(COV_BUILD)/tb-default/oui_tb

# Line coverage also records the if, else, case and ?: arms that give the branch figure.
# Add --coverage-user once the testbench carries covergroups or cover properties.
COV_VFLAGS  := --coverage-line

.PHONY: coverage tb-cov

tb-cov: $(COV_TB)

$(COV_TB): $(TB_DEPS) $(TB_MODEL_LIB) $(TB_C_OBJS) dv/coverage.mk $(shell cat rtl/*/*.f rtl/oui_rx.f 2>/dev/null | grep '\.sv$$')
	@mkdir -p $(COV_BUILD)/tb-default
	@echo "== coverage: build"
	$(VERILATOR) $(TB_VFLAGS) $(COV_VFLAGS) -j $(JOBS) -f $(FLIST_default) $(TB_SV) \
	  $(abspath $(TB_MODEL_LIB)) $(abspath $(TB_C_OBJS)) -Mdir $(COV_BUILD)/tb-default -o oui_tb \
	  > $(COV_BUILD)/tb-default/build.log 2>&1 \
	  || { rm -f $@; tail -40 $(COV_BUILD)/tb-default/build.log; echo "FAIL coverage: build"; exit 1; }
	@echo "== coverage: built $@"

coverage: $(COV_TB)
	python3 dv/coverage_report.py --list dv/tests/tests.txt --build $(COV_BUILD) \
	  --waivers $(COV_WAIVERS) --known $(COV_KNOWN) --goal $(COV_GOAL) \
	  --jobs $(TB_JOBS) --timeout $(TB_TIMEOUT)
