# Ouidah-RX unit layout on ASAP7

OUI_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)
OUI_UNIT  ?= oui_cfo
OUI_FLIST ?= rtl/oui_rx.f

# Expand a file list, following -f lines and turning +define+ lines into defines
oui_words = $(if $(1),$(shell sed -e '/^ *\/\//d' -e 's/^-f  */-f:/' $(OUI_ROOT)/$(1)))
oui_files = $(foreach w,$(call oui_words,$(1)),$(if $(filter -f:%,$(w)),$(call oui_files,$(patsubst -f:%,%,$(w))),$(if $(filter +define+%,$(w)),,$(OUI_ROOT)/$(w))))
oui_defines = $(foreach w,$(call oui_words,$(1)),$(if $(filter -f:%,$(w)),$(call oui_defines,$(patsubst -f:%,%,$(w))),$(if $(filter +define+%,$(w)),-D $(patsubst +define+%,%,$(w)))))

# Design
export PLATFORM           = asap7
export DESIGN_NAME        = $(OUI_UNIT)
export VERILOG_FILES     := $(call oui_files,$(OUI_FLIST))
export VERILOG_DEFINES   := -D OUI_ASAP7_RAM $(call oui_defines,$(OUI_FLIST))
export SDC_FILE           = $(OUI_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Map the 1,025-entry sine tables to logic rather than refuse them
export SYNTH_MEMORY_MAX_BITS = 32768

# Register-file macros behind the RAM wrapper
include $(OUI_ROOT)/syn/macros.mk
export ADDITIONAL_LEFS  = $(foreach m,$(OUI_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(OUI_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60

# Timing repair
export TNS_END_PERCENT   ?= 100
export HOLD_SLACK_MARGIN ?= 10
