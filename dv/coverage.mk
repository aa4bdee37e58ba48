# RTL line and branch coverage and the test plan's cover points

COV_BUILD       ?= $(BUILD)/cov
COV_GOAL        ?= 90
COV_WAIVERS     := dv/coverage_waivers.txt
COV_BIN_WAIVERS := dv/coverage_bins_waivers.txt
COV_PLAN        := dv/tests/README.rst
COV_KNOWN       ?= dv/tests/known_issues.txt
COV_TB          := $(COV_BUILD)/tb-default/oui_tb

# Line coverage also records the if, else, case and ?: arms that give the branch figure, and
# user coverage the covergroups of the testbench and the cover properties of the RTL.
COV_VFLAGS      := --coverage-line --coverage-user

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
	  --waivers $(COV_WAIVERS) --bin-waivers $(COV_BIN_WAIVERS) --plan $(COV_PLAN) \
	  --known $(COV_KNOWN) --goal $(COV_GOAL) \
	  --jobs $(TB_JOBS) --timeout $(TB_TIMEOUT)
