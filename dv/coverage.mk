# RTL line and branch coverage and the test plan's cover points

COV_BUILD       ?= $(BUILD)/cov
COV_GOAL        ?= 90
COV_WAIVERS     := dv/coverage_waivers.txt
COV_BIN_WAIVERS := dv/coverage_bins_waivers.txt
COV_PLAN        := dv/tests/README.rst
COV_KNOWN       ?= dv/tests/known_issues.txt

# Line coverage also records the if, else, case and ?: arms that give the branch figure, and
# user coverage the covergroups of the testbench and the cover properties of the RTL.
COV_VFLAGS      := --coverage-line --coverage-user

.PHONY: coverage coverage-min tb-cov

tb-cov: $(COV_BUILD)/tb-default/oui_tb

$(COV_BUILD)/tb-%/oui_tb: $(TB_DEPS) $(TB_MODEL_LIB) $(TB_C_OBJS) dv/coverage.mk $(shell cat rtl/*/*.f rtl/oui_rx.f 2>/dev/null | grep '\.sv$$')
	@mkdir -p $(COV_BUILD)/tb-$*
	@echo "== coverage: build $*"
	$(VERILATOR) $(TB_VFLAGS) $(COV_VFLAGS) -j $(JOBS) -f $(FLIST_$*) $(TB_SV) \
	  $(abspath $(TB_MODEL_LIB)) $(abspath $(TB_C_OBJS)) -Mdir $(COV_BUILD)/tb-$* -o oui_tb \
	  > $(COV_BUILD)/tb-$*/build.log 2>&1 \
	  || { rm -f $@; tail -40 $(COV_BUILD)/tb-$*/build.log; echo "FAIL coverage: build $*"; exit 1; }
	@echo "== coverage: built $@"

# The default build gives the line and branch figures, the minimum build is checked by hand.
# Each takes the runs recorded on the same testbench and list by make test or by its own last
# run, and runs the list itself otherwise.
coverage: $(COV_BUILD)/tb-default/oui_tb
	python3 dv/coverage_report.py --list dv/tests/tests.txt --build $(COV_BUILD) --tb-build default \
	  --waivers $(COV_WAIVERS) --bin-waivers $(COV_BIN_WAIVERS) --plan $(COV_PLAN) \
	  --known $(COV_KNOWN) --goal $(COV_GOAL) --jobs $(TB_JOBS) --timeout $(TB_TIMEOUT)

coverage-min: $(COV_BUILD)/tb-min/oui_tb
	python3 dv/coverage_report.py --list dv/tests/tests.txt --build $(COV_BUILD) --tb-build min \
	  --waivers $(COV_WAIVERS) --bin-waivers $(COV_BIN_WAIVERS) --plan $(COV_PLAN) \
	  --known $(COV_KNOWN) --goal $(COV_GOAL) --jobs $(TB_JOBS) --timeout $(TB_TIMEOUT)
