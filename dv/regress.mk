# Random regression outside CI

REGRESS_FIRST ?= 5001
REGRESS_SEEDS ?= 200
REGRESS_JOBS  ?= $(TB_JOBS)
REGRESS_ARGS  ?=
REGRESS_LIST  := $(BUILD)/regress/tests.txt

.PHONY: regress

# every seed of the range on both builds
regress:
	@rc=0; $(MAKE) --no-print-directory -j2 $(addprefix tb-,$(TB_BUILDS)) || rc=1; \
	mkdir -p $(BUILD)/regress; \
	for seed in $$(seq $(REGRESS_FIRST) $$(($(REGRESS_FIRST) + $(REGRESS_SEEDS) - 1))); do \
	  echo "regress_$$seed both +test=random +seed=$$seed $(REGRESS_ARGS)"; \
	done > $(REGRESS_LIST); \
	echo "== regress: seeds $(REGRESS_FIRST) to $$(($(REGRESS_FIRST) + $(REGRESS_SEEDS) - 1)) on both builds"; \
	python3 dv/tests/run_tests.py --list $(REGRESS_LIST) --known dv/tests/known_issues.txt \
	  --build $(BUILD) --jobs $(REGRESS_JOBS) --timeout $(TB_TIMEOUT) || rc=1; \
	exit $$rc

QR_MARGIN_FIRST ?= 7001
QR_MARGIN_SEEDS ?= 20
QR_MARGIN_ONLY  ?=

.PHONY: qr-margin

# worst QR deadline margin and latency over the hardest cases and a seed range
qr-margin:
	@rc=0; $(MAKE) --no-print-directory -j2 $(addprefix tb-,$(TB_BUILDS)) || rc=1; \
	python3 scripts/qr_margin.py --build $(BUILD) --first $(QR_MARGIN_FIRST) \
	  --seeds $(QR_MARGIN_SEEDS) --jobs $(REGRESS_JOBS) --timeout $(TB_TIMEOUT) \
	  --only '$(QR_MARGIN_ONLY)' || rc=1; \
	exit $$rc
