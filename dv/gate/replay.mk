# Replay of a recorded top-level test on the netlist in Icarus

GATE_RECORD        := $(GATE_DIR)/record
GATE_RECORD_TB     := $(BUILD)/tb-$(GATE_BUILD)/oui_tb
GATE_RECORD_SEED   := $(patsubst +seed=%,%,$(filter +seed=%,$(GATE_TEST)))
# Free memory the Icarus build needs before it starts, in GB, and the limit of
# the build and run in KB
GATE_REPLAY_GB     ?= 10
GATE_REPLAY_MEM_KB ?= 13000000
GATE_REPLAY_ARGS   ?=

.PHONY: gate-record gate-replay gate-replay-x gate-replay-rtl gate-replay-selftest

gate-record: $(GATE_RECORD)/info.txt

# Run the test on the RTL, writing its inputs per cycle and the model's beats
$(GATE_RECORD)/info.txt: $(GATE_RECORD_TB)
	@rm -rf $(GATE_RECORD)
	@mkdir -p $(GATE_RECORD)
	@echo "== gate-record $(GATE_BUILD): $(GATE_TEST) on the RTL"
	@$(GATE_RECORD_TB) +verilator+rand+reset+2 +verilator+seed+$(or $(GATE_RECORD_SEED),1) $(GATE_TEST) \
	  +record=$(GATE_RECORD) > $(GATE_RECORD)/run.log 2>&1; \
	  grep -E 'recorder:|scoreboard:|TEST ' $(GATE_RECORD)/run.log; \
	  grep -q '^TEST .*: PASS$$' $(GATE_RECORD)/run.log \
	  || { rm -f $@; echo "FAIL gate-record $(GATE_BUILD), log $(GATE_RECORD)/run.log"; exit 1; }

# Check the replay testbench on the RTL in Verilator before it meets the netlist
gate-replay-rtl: $(GATE_RECORD)/info.txt dv/gate/oui_gate_replay_tb.sv
	@mkdir -p $(GATE_DIR)/replay-rtl
	@echo "== gate-replay-rtl $(GATE_BUILD): build"
	@$(VERILATOR) --binary --timing -O2 --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -j $(GATE_JOBS) \
	  --top-module oui_gate_replay_tb -f $(FLIST_$(GATE_BUILD)) dv/gate/oui_gate_replay_tb.sv \
	  -Mdir $(GATE_DIR)/replay-rtl -o oui_replay > $(GATE_DIR)/replay-rtl/build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/replay-rtl/build.log; echo "FAIL gate-replay-rtl $(GATE_BUILD): build"; exit 1; }
	@echo "== gate-replay-rtl $(GATE_BUILD): run"
	@$(GATE_DIR)/replay-rtl/oui_replay +verilator+rand+reset+2 +verilator+seed+1 +record=$(GATE_RECORD) \
	  $(GATE_REPLAY_ARGS) 2>&1 | tee $(GATE_DIR)/replay-rtl/run.log; \
	  grep -q '^GATE REPLAY: PASS$$' $(GATE_DIR)/replay-rtl/run.log \
	  || { echo "FAIL gate-replay-rtl $(GATE_BUILD), log $(GATE_DIR)/replay-rtl/run.log"; exit 1; }

# Replay deliberate faults on copies of the recording on the RTL, each of which must fail
gate-replay-selftest: gate-replay-rtl
	@echo "== gate-replay-selftest $(GATE_BUILD): faults on copies of $(GATE_RECORD)"
	@python3 dv/gate/replay_faults.py --replay $(GATE_DIR)/replay-rtl/oui_replay \
	  --record $(GATE_RECORD) --work $(GATE_DIR)/replay-faults

# Build and run the replay on the whole netlist with every flop and RAM word starting at X.
# The unknown old words of the FFT delay lines leak into the first symbol's tones through
# the mapped butterflies, so this replay fails on data (cell-model pessimism).
gate-replay-x: $(GATE_RECORD)/info.txt $(GATE_NETLIST) dv/gate/oui_gate_replay_tb.sv dv/gate/oui_gate_regfile.v
	@avail=$$(awk '/^MemAvailable:/ {print int($$2 / 1048576)}' /proc/meminfo); \
	  if [ "$$avail" -lt $(GATE_REPLAY_GB) ]; then \
	    echo "FAIL gate-replay-x $(GATE_BUILD): $$avail GB available, the run needs $(GATE_REPLAY_GB) GB"; exit 1; fi
	@echo "== gate-replay-x $(GATE_BUILD): build"
	@ulimit -v $(GATE_REPLAY_MEM_KB); /usr/bin/time -f 'build wall %e s, peak %M KB' -o $(GATE_DIR)/replay_build.time \
	  iverilog -g2012 -o $(GATE_DIR)/replay.vvp $(patsubst +define+%,-D%,$(GATE_DEFINES)) -s oui_gate_replay_tb \
	  $(GATE_ICARUS_LIBS) $(GATE_NETLIST) dv/gate/oui_gate_replay_tb.sv > $(GATE_DIR)/replay_build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/replay_build.log; cat $(GATE_DIR)/replay_build.time; echo "FAIL gate-replay-x $(GATE_BUILD): build"; exit 1; }
	@cat $(GATE_DIR)/replay_build.time
	@echo "== gate-replay-x $(GATE_BUILD): run"
	@ulimit -v $(GATE_REPLAY_MEM_KB); /usr/bin/time -f 'run wall %e s, peak %M KB' -o $(GATE_DIR)/replay_run.time \
	  vvp -n $(GATE_DIR)/replay.vvp +record=$(GATE_RECORD) $(GATE_REPLAY_ARGS) 2>&1 | tee $(GATE_DIR)/replay.log; \
	  cat $(GATE_DIR)/replay_run.time; \
	  grep -q '^GATE REPLAY: PASS$$' $(GATE_DIR)/replay.log || { echo "FAIL gate-replay-x $(GATE_BUILD)"; exit 1; }

# Replay the test on the whole netlist with every flop and macro word starting at 0 or 1, as
# silicon powers up, once per seed. power_up.py gives each flop of a netlist copy a power-up
# cell drawn from the seed, and the register-file models draw their words from +random_start.
# The builds run one at a time for memory, and the runs at once.
GATE_RANDOM_SEEDS ?= 1 2
GATE_RANDOM_LIBS  := $(filter-out $(wildcard $(GATE_STDCELL)/*SEQ*.v),$(GATE_ICARUS_LIBS)) \
                     dv/gate/oui_gate_power_up.v

gate-replay: $(GATE_RECORD)/info.txt $(GATE_NETLIST) dv/gate/oui_gate_replay_tb.sv dv/gate/oui_gate_regfile.v \
             dv/gate/oui_gate_power_up.v dv/gate/power_up.py
	@for seed in $(GATE_RANDOM_SEEDS); do \
	  avail=$$(awk '/^MemAvailable:/ {print int($$2 / 1048576)}' /proc/meminfo); \
	  if [ "$$avail" -lt $(GATE_REPLAY_GB) ]; then \
	    echo "FAIL gate-replay $(GATE_BUILD): $$avail GB available, the build needs $(GATE_REPLAY_GB) GB"; exit 1; fi; \
	  echo "== gate-replay $(GATE_BUILD): seed $$seed, build"; \
	  python3 dv/gate/power_up.py --seed $$seed $(GATE_NETLIST) $(GATE_DIR)/power_up_$$seed.v || exit 1; \
	  ( ulimit -v $(GATE_REPLAY_MEM_KB); /usr/bin/time -f 'build wall %e s, peak %M KB' -o $(GATE_DIR)/replay_random_$$seed.build.time \
	    iverilog -g2012 -o $(GATE_DIR)/replay_random_$$seed.vvp $(patsubst +define+%,-D%,$(GATE_DEFINES)) -s oui_gate_replay_tb \
	    $(GATE_RANDOM_LIBS) $(GATE_DIR)/power_up_$$seed.v dv/gate/oui_gate_replay_tb.sv > $(GATE_DIR)/replay_random_$$seed.build.log 2>&1 ) \
	  || { tail -20 $(GATE_DIR)/replay_random_$$seed.build.log; echo "FAIL gate-replay $(GATE_BUILD): build"; exit 1; }; \
	  cat $(GATE_DIR)/replay_random_$$seed.build.time; \
	done
	@echo "== gate-replay $(GATE_BUILD): seeds $(GATE_RANDOM_SEEDS) at once, logs $(GATE_DIR)/replay_random_<seed>.log"
	@for seed in $(GATE_RANDOM_SEEDS); do \
	  ( ulimit -v $(GATE_REPLAY_MEM_KB); /usr/bin/time -f "run wall %e s, peak %M KB" -o $(GATE_DIR)/replay_random_$$seed.time \
	    vvp -n $(GATE_DIR)/replay_random_$$seed.vvp +record=$(GATE_RECORD) +random_start=$$seed $(GATE_REPLAY_ARGS) 2>&1 ) \
	    | tee $(GATE_DIR)/replay_random_$$seed.log | sed -nu "s/^cycle /-- seed $$seed: cycle /p" & \
	done; wait; \
	rc=0; for seed in $(GATE_RANDOM_SEEDS); do \
	  echo "-- seed $$seed: $$(grep '^GATE REPLAY:' $(GATE_DIR)/replay_random_$$seed.log || echo 'no verdict'), $$(cat $(GATE_DIR)/replay_random_$$seed.time)"; \
	  grep -q '^GATE REPLAY: PASS$$' $(GATE_DIR)/replay_random_$$seed.log || rc=1; \
	done; \
	test $$rc = 0 || { echo "FAIL gate-replay $(GATE_BUILD), logs $(GATE_DIR)/replay_random_*.log"; exit 1; }
