# Ouidah-RX build and test

BUILD    ?= build
BUILDS   := default min
FLIST_default := rtl/oui_rx.f
FLIST_min     := rtl/oui_rx_min.f
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)

.PHONY: all lint test elab mutants mutants-eqy clean

all: lint test elab

# lint every shipped build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD)
	@echo "== lint $* (verilator -Wall)"
	$(VERILATOR) --lint-only -Wall -Wno-fatal --top-module oui_rx -f $(FLIST_$*) rtl/lint_waivers.vlt -Werror-WIDTH 2>&1 | tee $(BUILD)/lint-$*.log; \
	  ! grep -q '^%Warning\|^%Error' $(BUILD)/lint-$*.log
	@echo "== lint $* (slang)"
	$(SLANG) --top oui_rx -f $(FLIST_$*) --error-limit=50

# elaborate every shipped build in yosys
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)
	@echo "== elab $*"
	TMPDIR=/tmp ELAB_FLIST=$(FLIST_$*) ELAB_JSON=$(BUILD)/elab-$*.json \
	  $(YOSYS) -q -l $(BUILD)/elab-$*.log -c syn/elab_check.tcl
	python3 scripts/check_arrays.py $(BUILD)/elab-$*.json

# one-line faults of dv/mutants/mutants.tsv, each on a copy of the tree
mutants:
	python3 scripts/run_mutants.py dv/mutants/mutants.tsv --work $(BUILD)/mutants --jobs $(JOBS)

# only the rows proved equivalent with eqy
mutants-eqy:
	python3 scripts/run_mutants.py dv/mutants/mutants.tsv --work $(BUILD)/mutants-eqy \
	  --jobs $(JOBS) --eqy-only

clean:
	rm -rf $(BUILD)

UNIT_TESTS :=
UNIT_BENCHES :=
include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/model/model.mk)
include $(wildcard dv/dv.mk)
include $(wildcard dv/accuracy.mk)
include $(wildcard dv/regress.mk)
include $(wildcard dv/coverage.mk)
include $(wildcard dv/formal/formal.mk)
include $(wildcard syn/synth.mk)
include $(wildcard syn/pnr/pnr.mk)
