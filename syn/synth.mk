# Synthesis and timing on ASAP7

FLOW_HOME    ?= /opt/orfs/flow
SYNTH_BUILD  ?= default
SYNTH_JOBS   ?= 3
# Virtual memory limit of one synthesis job, in KB. Yosys holds about 4 GB
# while it maps oui_sqrd, so that unit gets twice the others' limit.
SYNTH_MEM_KB      ?= 4000000
SYNTH_MEM_KB_sqrd ?= 8000000
# Units mapped with ABC's area script (see syn/config.mk)
SYNTH_ABC_AREA_UNITS ?= sqrd
SYNTH_DIR    := $(BUILD)/synth
SYNTH_UNITS  := sqrd det fft chest sync trk ctl cfo
SYNTH_SHELL  := oui_rx_shell
SYNTH_LOG    := $(SYNTH_DIR)/$(SYNTH_BUILD)

synth_results = $(SYNTH_DIR)/results/asap7/$(1)/$(SYNTH_BUILD)
synth_logs    = $(SYNTH_DIR)/logs/asap7/$(1)/$(SYNTH_BUILD)
# The flow's Makefile makes the netlist and its SDC in one rule with two
# targets, so a parallel sub-make would run Yosys twice on one folder.
synth_flow    = $(MAKE) --no-print-directory -j1 -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
                WORK_HOME=$(abspath $(SYNTH_DIR)) DESIGN_CONFIG=$(abspath syn/config.mk) OUI_FLIST=$(FLIST_$(SYNTH_BUILD)) \
                FLOW_VARIANT=$(SYNTH_BUILD)
# Time a design again only when its netlist or the timing script is newer
synth_sta     = log=$(call synth_logs,$(1))/1_3_sta; \
                if [ $$log.log -nt $(call synth_results,$(1))/1_synth.odb ] && [ $$log.log -nt syn/sta.tcl ] \
                  && [ -f $$log.time ] && grep -q '^== end$$' $$log.log; then echo "timing up to date"; \
                else mkdir -p $(call synth_logs,$(1)) && /usr/bin/time -f '%e %M' -o $$log.time \
                  $(synth_flow) OUI_TOP=$(1) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_3_sta; fi

SYNTH_UNIT_NETLISTS := $(foreach u,$(SYNTH_UNITS),$(abspath $(call synth_results,oui_$(u))/1_2_yosys.v))
SYNTH_SHELL_NETLIST := $(abspath $(call synth_results,$(SYNTH_SHELL))/1_2_yosys.v)
SYNTH_TOP_SHELL     := $(abspath $(SYNTH_LOG))/oui_rx_shell.v

.PHONY: synth synth-units synth-top synth-report synth-clean $(addprefix synth-unit-,$(SYNTH_UNITS)) synth-shell

synth:
	@test -n "$(FLIST_$(SYNTH_BUILD))" || { echo "FAIL synth: no file list for SYNTH_BUILD=$(SYNTH_BUILD)"; exit 1; }
	@mkdir -p $(SYNTH_LOG)
	@rc=0; $(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) synth-units synth-shell || rc=1; \
	  test $$rc = 0 && $(MAKE) --no-print-directory synth-top || rc=1; \
	  $(MAKE) --no-print-directory synth-report || rc=1; \
	  exit $$rc

synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))

# Synthesize and time each unit as its own top, holding a lock so that two
# runs of the target never share a unit's folder
$(addprefix synth-unit-,$(SYNTH_UNITS)): synth-unit-%:
	@mkdir -p $(SYNTH_LOG)
	@echo "== synth oui_$*: yosys"
	@$(SLANG) --top oui_$* -D SYNTHESIS -D OUI_ASAP7_RAM --ignore-unknown-modules -f $(FLIST_$(SYNTH_BUILD)) \
	  --Mmodule $(SYNTH_LOG)/oui_$*.files --depfile-trim -q > $(SYNTH_LOG)/oui_$*.files.log 2>&1 \
	  || { cat $(SYNTH_LOG)/oui_$*.files.log; echo "FAIL synth oui_$*: no file list"; exit 1; }
	@ulimit -v $(or $(SYNTH_MEM_KB_$*),$(SYNTH_MEM_KB)); TMPDIR=/tmp flock $(SYNTH_LOG)/oui_$*.lock $(synth_flow) OUI_TOP=oui_$* \
	  OUI_ABC_AREA=$(if $(filter $*,$(SYNTH_ABC_AREA_UNITS)),1,0) \
	  OUI_SOURCES="$$(tr "\n" " " < $(SYNTH_LOG)/oui_$*.files)" synth > $(SYNTH_LOG)/oui_$*.log 2>&1 \
	  || { tail -20 $(SYNTH_LOG)/oui_$*.log; echo "FAIL synth oui_$*"; exit 1; }
	@echo "== synth oui_$*: timing"
	@$(call synth_sta,oui_$*) > $(SYNTH_LOG)/oui_$*_sta.log 2>&1 \
	  || { tail -20 $(SYNTH_LOG)/oui_$*_sta.log; echo "FAIL timing oui_$*"; exit 1; }

# Synthesize the top with the units as black boxes
synth-shell:
	@mkdir -p $(SYNTH_LOG)
	@echo "== synth oui_rx shell: yosys"
	@TMPDIR=/tmp $(synth_flow) OUI_TOP=oui_rx OUI_NICKNAME=$(SYNTH_SHELL) \
	  OUI_BLACKBOXES="$(addprefix oui_,$(SYNTH_UNITS))" $(SYNTH_SHELL_NETLIST) > $(SYNTH_LOG)/$(SYNTH_SHELL).log 2>&1 \
	  || { tail -20 $(SYNTH_LOG)/$(SYNTH_SHELL).log; echo "FAIL synth oui_rx shell"; exit 1; }

# Join the shell and unit netlists and time the whole receiver. The shell
# names the units' local parameters on their instances, which no reader of
# the joined netlist accepts, so they are dropped first.
synth-top:
	@echo "== synth oui_rx: join netlists"
	@dup=$$(cat $(SYNTH_SHELL_NETLIST) $(SYNTH_UNIT_NETLISTS) | sed -n 's/^module \([^ (]*\).*/\1/p' | sort | uniq -d); \
	  test -z "$$dup" || { echo "FAIL synth oui_rx: modules defined twice: $$dup"; exit 1; }
	@perl -0pe 's/\b(oui_[a-z]+) #\((?:\s*\.\w+\([^()]*\),?)*\s*\)\s*(u_[a-z]+) \(/$$1 $$2 (/g' \
	  $(SYNTH_SHELL_NETLIST) > $(SYNTH_TOP_SHELL).tmp || { echo "FAIL synth oui_rx: shell netlist"; exit 1; }; \
	  cmp -s $(SYNTH_TOP_SHELL).tmp $(SYNTH_TOP_SHELL) || mv $(SYNTH_TOP_SHELL).tmp $(SYNTH_TOP_SHELL); \
	  rm -f $(SYNTH_TOP_SHELL).tmp
	@$(synth_flow) OUI_TOP=oui_rx OUI_NETLISTS="$(SYNTH_TOP_SHELL) $(SYNTH_UNIT_NETLISTS)" synth > $(SYNTH_LOG)/oui_rx.log 2>&1 \
	  || { tail -20 $(SYNTH_LOG)/oui_rx.log; echo "FAIL synth oui_rx"; exit 1; }
	@echo "== synth oui_rx: timing"
	@$(call synth_sta,oui_rx) > $(SYNTH_LOG)/oui_rx_sta.log 2>&1 \
	  || { tail -20 $(SYNTH_LOG)/oui_rx_sta.log; echo "FAIL timing oui_rx"; exit 1; }

# Print the table and the paths under the slack margin
synth-report:
	python3 syn/synth_report.py --dir $(SYNTH_DIR) --build $(SYNTH_BUILD) $(addprefix oui_,$(SYNTH_UNITS)) oui_rx

synth-clean:
	rm -rf $(SYNTH_DIR)

include $(wildcard dv/gate/gate.mk)
