# Use case 2 on the RTL

ACC_JOBS    ?= 3
ACC_PACKETS ?= 200
ACC_LOGS    ?= $(BUILD)/accuracy-rtl

.PHONY: accuracy-rtl

# the test files are included into the test package, so a change rebuilds both testbenches
$(addprefix $(BUILD)/tb-,$(addsuffix /oui_tb,$(TB_BUILDS))) $(BUILD)/cov/tb-default/oui_tb: \
  $(wildcard dv/tests/*.svh)

# 200 packets per stream count, each through the default testbench and the float model
accuracy-rtl: $(BUILD)/tb-default/oui_tb $(MODEL_BUILD)/liboui_model.so
	python3 $(MODEL_DIR)/py/test_accuracy_rtl.py --lib $(MODEL_BUILD)/liboui_model.so \
	  --tb $(BUILD)/tb-default/oui_tb --logs $(ACC_LOGS) --packets $(ACC_PACKETS) \
	  --nss 1,2,3,4 --jobs $(ACC_JOBS)
