# Reference model build and self-test

MODEL_DIR   := dv/model
MODEL_BUILD ?= $(BUILD)/model
MODEL_CC    ?= gcc
MODEL_CFLAGS := -std=c11 -D_DEFAULT_SOURCE -O2 -Wall -Wextra -I$(MODEL_DIR)
MODEL_LIB_SRCS := $(addprefix $(MODEL_DIR)/,tx_tables.c tx.c channel.c rx_top.c rx_sync.c \
                  rx_cfo.c rx_fft.c rx_ctl.c rx_chest.c rx_sqrd.c rx_trk.c rx_det.c)
MODEL_HDRS  := $(wildcard $(MODEL_DIR)/*.h)
MODEL_SVDPI := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

.PHONY: test-model model-lib

$(MODEL_BUILD)/oui_model_test: $(MODEL_LIB_SRCS) $(MODEL_DIR)/model_main.c $(MODEL_HDRS) $(MODEL_DIR)/model.mk
	@mkdir -p $(MODEL_BUILD)
	@echo "== model: build"
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/model_main.c $(MODEL_LIB_SRCS) -lm

$(MODEL_BUILD)/liboui_model.so: $(MODEL_LIB_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -fPIC -shared -o $@ $(MODEL_LIB_SRCS) -lm

# compile the DPI layer against svdpi.h so a broken import list shows here
$(MODEL_BUILD)/oui_dpi.o: $(MODEL_DIR)/oui_dpi.c $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	@test -f $(MODEL_SVDPI)/svdpi.h || { echo "FAIL model: svdpi.h not found under $(MODEL_SVDPI)"; exit 1; }
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_SVDPI) -c -o $@ $<

# static library for the testbench, because Verilator would compile .c sources as C++
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.c,$(MODEL_BUILD)/obj/%.o,$(MODEL_LIB_SRCS))

$(MODEL_BUILD)/obj/%.o: $(MODEL_DIR)/%.c $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)/obj
	$(MODEL_CC) $(MODEL_CFLAGS) -c -o $@ $<

$(MODEL_BUILD)/liboui_model_dpi.a: $(MODEL_OBJS) $(MODEL_BUILD)/oui_dpi.o
	rm -f $@
	ar rcs $@ $^

model-lib: $(MODEL_BUILD)/liboui_model.so $(MODEL_BUILD)/liboui_model_dpi.a

$(MODEL_BUILD)/rx_back_test: $(MODEL_DIR)/rx_back_test.c $(MODEL_LIB_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/rx_back_test.c $(MODEL_LIB_SRCS) -lm

# run every part, then fail if any part failed
test-model: $(MODEL_BUILD)/oui_model_test $(MODEL_BUILD)/rx_back_test $(MODEL_BUILD)/liboui_model.so $(MODEL_BUILD)/oui_dpi.o
	@fail=0; \
	echo "== model: self-test"; \
	$(MODEL_BUILD)/oui_model_test --known $(MODEL_DIR)/known_issues.txt \
	  || { echo "FAIL model: self-test"; fail=1; }; \
	echo "== model: back-end test"; \
	$(MODEL_BUILD)/rx_back_test 4 || { echo "FAIL model: back-end test"; fail=1; }; \
	echo "== model: float model self-test"; \
	python3 $(MODEL_DIR)/py/oui_float.py selftest || { echo "FAIL model: float self-test"; fail=1; }; \
	echo "== model: C model against the float model"; \
	python3 $(MODEL_DIR)/py/test_float.py --lib $(MODEL_BUILD)/liboui_model.so --packets 16 \
	  --nss 1,2,3,4 \
	  || { echo "FAIL model: float comparison"; fail=1; }; \
	echo "== model: sorted QR against double precision"; \
	python3 $(MODEL_DIR)/py/test_sqrd.py --lib $(MODEL_BUILD)/liboui_model.so \
	  || { echo "FAIL model: sorted QR comparison"; fail=1; }; \
	if [ $$fail -ne 0 ]; then echo "FAIL test-model"; exit 1; fi; \
	echo "PASS test-model"

UNIT_TESTS += test-model

# use case 2: 200 fixed-seed packets at 30 dB per stream count against the float model
accuracy: $(MODEL_BUILD)/liboui_model.so
	python3 $(MODEL_DIR)/py/test_float.py --lib $(MODEL_BUILD)/liboui_model.so --packets 200 \
	  --nss 1,2,3,4
