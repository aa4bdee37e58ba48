# Gate-level simulation of the synthesized netlist

include syn/macros.mk

GATE_BUILD   ?= $(SYNTH_BUILD)
GATE_DIR     := $(BUILD)/gate-$(GATE_BUILD)
GATE_NETLIST := $(BUILD)/synth/results/asap7/oui_rx/$(GATE_BUILD)/1_2_yosys.v
GATE_DEFINES := $(shell grep -h '^+define+' $(FLIST_$(GATE_BUILD)) 2>/dev/null)
GATE_TEST    ?= +test=smoke +seed=1
GATE_JOBS    ?= 2
# Keep the cells as modules, because inlining a million of them exhausts memory
GATE_VFLAGS  ?= -fno-inline
# Virtual memory limit of the gate builds and runs, in KB
GATE_MEM_KB  ?= 12000000
GATE_STDCELL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIBS    := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
                asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
                asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
                asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz)
# Icarus sources beside the netlist: package, the platform's cell models and the register files
GATE_ICARUS_LIBS := rtl/oui_pkg.sv $(wildcard $(GATE_STDCELL)/*RVT*.v) $(GATE_STDCELL)/empty.v \
                    dv/gate/oui_gate_regfile.v
# The netlist carries no internal net, so the checkpoints are off
GATE_CHK_OFF := +no_chk_sync +no_chk_tone +no_chk_corr +no_chk_misc

.PHONY: gate-sim gate-reset

$(GATE_NETLIST):
	@echo "FAIL gate: no netlist $@, run make synth SYNTH_BUILD=$(GATE_BUILD) first"; exit 1

# Verilator takes no UDP table, so write the cells from their Liberty functions
$(GATE_DIR)/asap7_cells.v: $(GATE_LIBS)
	@mkdir -p $(GATE_DIR)
	@echo "== gate: cell models from Liberty"
	TMPDIR=/tmp $(YOSYS) -q -l $(GATE_DIR)/cells.log \
	  -p "read_liberty -ignore_miss_func -ignore_miss_dir $(GATE_LIBS); write_verilog -noattr $@"

# GATE_UNITS empty takes the whole joined netlist. A list of units instead
# keeps the RTL top and the other units, which leaves the checkpoints on.
ifeq ($(strip $(GATE_UNITS)),)
GATE_NAME    := oui_rx
GATE_SOURCES := rtl/oui_pkg.sv $(GATE_NETLIST)
GATE_FLAGS   := +define+OUI_GATE
GATE_RUN     := $(GATE_CHK_OFF)
else
GATE_NAME    := $(subst $(eval) ,_,$(addprefix oui_,$(GATE_UNITS)))
GATE_RTL     := $(filter-out $(addprefix oui_,$(GATE_UNITS)),$(addprefix oui_,$(SYNTH_UNITS)))
GATE_SOURCES := $(GATE_DIR)/$(GATE_NAME)/rtl.f \
                $(foreach u,$(GATE_UNITS),$(BUILD)/synth/results/asap7/oui_$(u)/$(GATE_BUILD)/1_2_yosys.v)
GATE_FLAGS   := -f $(GATE_DIR)/$(GATE_NAME)/rtl.f
GATE_RUN     :=
endif
GATE_TB      := $(GATE_DIR)/$(GATE_NAME)/oui_tb

# List the RTL of the units kept as RTL from their synthesis file lists,
# each in dependency order, keeping the first copy of a shared file
$(GATE_DIR)/$(GATE_NAME)/rtl.f: $(foreach u,$(GATE_RTL),$(BUILD)/synth/$(GATE_BUILD)/$(u).files)
	@mkdir -p $(dir $@)
	@{ echo rtl/oui_pkg.sv; cat $^; echo rtl/oui_rx.sv; } | awk '!seen[$$0]++' > $@

$(BUILD)/synth/$(GATE_BUILD)/%.files:
	@echo "FAIL gate: no file list $@, run make synth SYNTH_BUILD=$(GATE_BUILD) first"; exit 1

$(GATE_TB): $(GATE_SOURCES) $(GATE_DIR)/asap7_cells.v dv/gate/oui_gate_regfile.v $(TB_DEPS) $(TB_MODEL_LIB) $(TB_C_OBJS)
	@echo "== gate-sim $(GATE_BUILD) $(GATE_NAME): build"
	@mkdir -p $(dir $@)
	@rm -f $@
	@ulimit -v $(GATE_MEM_KB); /usr/bin/time -f 'build wall %e s, peak %M KB' -o $(dir $@)build.time \
	  $(VERILATOR) $(TB_VFLAGS) $(GATE_VFLAGS) $(GATE_DEFINES) -j $(GATE_JOBS) $(GATE_FLAGS) \
	  $(filter %.v %.sv,$(GATE_SOURCES)) $(GATE_DIR)/asap7_cells.v dv/gate/oui_gate_regfile.v \
	  $(TB_SV) $(abspath $(TB_MODEL_LIB)) $(abspath $(TB_C_OBJS)) \
	  -Mdir $(dir $@)obj -o ../oui_tb > $(dir $@)build.log 2>&1 \
	  || { rm -f $@; tail -20 $(dir $@)build.log; cat $(dir $@)build.time; echo "FAIL gate-sim $(GATE_BUILD) $(GATE_NAME): build"; exit 1; }
	@cat $(dir $@)build.time

# Run one top-level test on the netlist against the C model
gate-sim: $(GATE_TB)
	@echo "== gate-sim $(GATE_BUILD) $(GATE_NAME): $(GATE_TEST)"
	@log=$(dir $(GATE_TB))sim; ulimit -v $(GATE_MEM_KB); /usr/bin/time -f 'run wall %e s, peak %M KB' -o $$log.time \
	  $(GATE_TB) +verilator+rand+reset+2 +verilator+seed+1 $(GATE_TEST) $(GATE_RUN) > $$log.log 2>&1; \
	  grep -E 'scoreboard:|checkpoint|TEST ' $$log.log | tail -30; cat $$log.time; \
	  grep -q '^TEST .*: PASS$$' $$log.log || { echo "FAIL gate-sim $(GATE_BUILD) $(GATE_NAME), log $$log.log"; exit 1; }

# Cut the netlist to the logic that a control output reads. The data outputs
# stop being ports, so opt_clean removes every cell outside the fan-in of the
# control outputs. Nothing it removes can change them, and the whole netlist
# does not fit in Icarus.
GATE_CONTROLS := o_gain_lock o_llr_tvalid o_llr_tlast o_hdr_ready o_apb_pready o_apb_pslverr o_irq
GATE_CONE     := $(GATE_DIR)/reset_cone.v
GATE_MACROS   := $(foreach macro,$(OUI_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)

$(GATE_CONE): $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@echo "== gate-reset $(GATE_BUILD): cone of the control outputs"
	@ulimit -v $(GATE_MEM_KB); TMPDIR=/tmp /usr/bin/time -f 'cone wall %e s, peak %M KB' -o $(GATE_DIR)/reset_cone.time \
	  $(YOSYS) -q -l $(GATE_DIR)/reset_cone.log -p "read_liberty -lib $(GATE_LIBS) $(GATE_MACROS); \
	  read_verilog $(GATE_NETLIST); hierarchy -top oui_rx; setattr -mod -unset keep_hierarchy; flatten -noscopeinfo; hierarchy -top oui_rx; \
	  delete -output o:* $(patsubst %,o:%,$(GATE_CONTROLS)) $(foreach c,$(wordlist 2,99,$(GATE_CONTROLS)),%u) %d; \
	  tee -o $(GATE_DIR)/reset_cone.stat stat; opt_clean; tee -a $(GATE_DIR)/reset_cone.stat stat; \
	  write_verilog -noattr $@" \
	  || { rm -f $@; tail -20 $(GATE_DIR)/reset_cone.log; echo "FAIL gate-reset $(GATE_BUILD): cone"; exit 1; }
	@grep -E '^ +[0-9]+ +cells' $(GATE_DIR)/reset_cone.stat | awk 'NR==1{a=$$1} NR==2{b=$$1} END{if (NR!=2) exit 1; printf "cells %d of %d kept\n", b, a}' \
	  || { echo "FAIL gate-reset $(GATE_BUILD): no cell count"; exit 1; }
	@cat $(GATE_DIR)/reset_cone.time

# Leave reset from an unknown state in Icarus with the platform's cell models
gate-reset: $(GATE_CONE) dv/gate/oui_gate_reset_tb.sv dv/gate/oui_gate_regfile.v
	@echo "== gate-reset $(GATE_BUILD): build"
	@ulimit -v $(GATE_MEM_KB); /usr/bin/time -f 'build wall %e s, peak %M KB' -o $(GATE_DIR)/reset_build.time \
	  iverilog -g2012 -o $(GATE_DIR)/reset.vvp $(patsubst +define+%,-D%,$(GATE_DEFINES)) -s oui_gate_reset_tb \
	  $(GATE_ICARUS_LIBS) $(GATE_CONE) dv/gate/oui_gate_reset_tb.sv > $(GATE_DIR)/reset_build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/reset_build.log; echo "FAIL gate-reset $(GATE_BUILD): build"; exit 1; }
	@cat $(GATE_DIR)/reset_build.time
	@echo "== gate-reset $(GATE_BUILD): run"
	@ulimit -v $(GATE_MEM_KB); vvp -n $(GATE_DIR)/reset.vvp > $(GATE_DIR)/reset.log 2>&1; cat $(GATE_DIR)/reset.log; \
	  grep -q '^GATE RESET: PASS$$' $(GATE_DIR)/reset.log || { echo "FAIL gate-reset $(GATE_BUILD)"; exit 1; }

include dv/gate/replay.mk
