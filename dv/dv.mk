# Top-level testbench build and regression

TB_BUILDS     := default min
TB_TOP        := oui_tb_top
TB_THREADS    ?= 1
TB_JOBS       ?= $(JOBS)
# The cycle watchdog of the testbench catches a hang, so the wall-time limit of a run leaves
# room for the 4,095-symbol runs on a loaded machine, where they passed 900 s
TB_TIMEOUT    ?= 1800

TB_SV := dv/tb/oui_sys_if.sv dv/tb/oui_smp_if.sv dv/tb/oui_llr_if.sv dv/tb/oui_hdr_if.sv \
         dv/tb/oui_apb_if.sv dv/tb/oui_probe_if.sv dv/tb/oui_dpi_pkg.sv dv/tb/oui_tb_pkg.sv \
         dv/tests/oui_tests_pkg.sv dv/tb/oui_tb_top.sv
TB_DEPS := $(TB_SV) $(wildcard dv/tb/*.svh) $(wildcard dv/tests/*.svh) dv/dv.mk

# the model and its DPI layer come as one C library from dv/model/model.mk
TB_MODEL_LIB  := $(MODEL_BUILD)/liboui_model_dpi.a

# register map from the software header, compiled as C for the same reason
TB_C_OBJS := $(BUILD)/tb-c/oui_regs_dpi.o

$(BUILD)/tb-c/%.o: dv/tb/%.c sw/oui_rx_regs.h
	@mkdir -p $(BUILD)/tb-c
	$(MODEL_CC) $(MODEL_CFLAGS) -Isw -c -o $@ $<

# Compile the run-once code (constructors, initial state, coverage set-up) without
# optimization, because gcc takes many minutes over the coverage set-up at -O2.
TB_OPT := -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS OPT_SLOW=-O0

# random initial state needs unique X assignment in the build
TB_VFLAGS := --binary --timing --assert -O2 --x-assign unique --x-initial unique \
             --threads $(TB_THREADS) -Wno-fatal -Wno-lint -Wno-style \
             --top-module $(TB_TOP) +incdir+dv/tb +incdir+dv/tests \
             $(TB_OPT) -LDFLAGS "-lm"


.PHONY: tb-default tb-min test test-top

tb-default: $(BUILD)/tb-default/oui_tb
tb-min: $(BUILD)/tb-min/oui_tb

$(BUILD)/tb-%/oui_tb: $(TB_DEPS) $(TB_MODEL_LIB) $(TB_C_OBJS) $(shell cat rtl/*/*.f rtl/oui_rx.f 2>/dev/null | grep '\.sv$$')
	@mkdir -p $(BUILD)/tb-$*
	@rm -f $@
	@echo "== tb-$*: build"
	$(VERILATOR) $(TB_VFLAGS) -j $(JOBS) -f $(FLIST_$*) $(TB_SV) $(abspath $(TB_MODEL_LIB)) $(abspath $(TB_C_OBJS)) \
	  -Mdir $(BUILD)/tb-$* -o oui_tb > $(BUILD)/tb-$*/build.log 2>&1 \
	  || { rm -f $@; tail -40 $(BUILD)/tb-$*/build.log; echo "FAIL tb-$*: build"; exit 1; }
	@echo "== tb-$*: built $(BUILD)/tb-$*/oui_tb"

# check the known-issue matching of the runner on scripted runs
.PHONY: test-runner
test-runner:
	python3 dv/tests/test_run_tests.py

UNIT_TESTS += test-runner

# Name the top-level list first and hold the unit benches until the model library is built,
# so that make -j starts the long top-level testbench builds before the unit tests.
test: test-top $(UNIT_TESTS)

$(UNIT_BENCHES): | $(TB_MODEL_LIB) $(TB_C_OBJS)

# The default-build runs use the coverage testbench and leave their data for make coverage,
# so the list is not run a second time there. The C parts are made here, because a second
# make building them beside a unit test would write the same files.
test-top: $(TB_MODEL_LIB) $(TB_C_OBJS)
	@rc=0; $(MAKE) --no-print-directory -j2 tb-min tb-cov || rc=1; \
	python3 dv/tests/run_tests.py --list dv/tests/tests.txt --known dv/tests/known_issues.txt \
	  --build $(BUILD) --cov-build $(COV_BUILD) --cov-tb default \
	  --jobs $(TB_JOBS) --timeout $(TB_TIMEOUT) || rc=1; \
	exit $$rc
