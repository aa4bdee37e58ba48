# Ouidah-RX synthesis on ASAP7

OUI_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
OUI_FLIST ?= rtl/oui_rx.f
OUI_TOP   ?= oui_rx

# Expand a file list, following -f lines and turning +define+ lines into defines
oui_words = $(if $(1),$(shell sed -e '/^ *\/\//d' -e 's/^-f  */-f:/' $(OUI_ROOT)/$(1)))
oui_files = $(foreach w,$(call oui_words,$(1)),$(if $(filter -f:%,$(w)),$(call oui_files,$(patsubst -f:%,%,$(w))),$(if $(filter +define+%,$(w)),,$(OUI_ROOT)/$(w))))
oui_defines = $(foreach w,$(call oui_words,$(1)),$(if $(filter -f:%,$(w)),$(call oui_defines,$(patsubst -f:%,%,$(w))),$(if $(filter +define+%,$(w)),-D $(patsubst +define+%,%,$(w)))))

# Design
export PLATFORM           = asap7
export DESIGN_NAME        = $(OUI_TOP)
export DESIGN_NICKNAME    = $(or $(OUI_NICKNAME),$(OUI_TOP))
export VERILOG_FILES     := $(if $(OUI_SOURCES),$(addprefix $(OUI_ROOT)/,$(OUI_SOURCES)),$(call oui_files,$(OUI_FLIST)))
export VERILOG_DEFINES   := -D OUI_ASAP7_RAM $(call oui_defines,$(OUI_FLIST))
export SDC_FILE           = $(OUI_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Units are synthesized on their own and the top with the units as black
# boxes. Inside a unit, ABC maps every module above the keep size apart,
# because one ABC run over a whole unit of oui_sqrd's size ran out of memory.
# The top is flat, because the keep-size pass cannot cost a black box.
export SYNTH_HIERARCHICAL      = $(if $(OUI_BLACKBOXES),0,1)
export SYNTH_MINIMUM_KEEP_SIZE = $(or $(OUI_KEEP_SIZE),1000)
export SYNTH_BLACKBOXES        = $(OUI_BLACKBOXES)
ifneq ($(OUI_NETLISTS),)
export SYNTH_NETLIST_FILES     = $(OUI_NETLISTS)
endif

# ABC's speed script maps a unit in several passes per module. The units
# listed in SYNTH_ABC_AREA_UNITS of syn/synth.mk take the single-pass area
# script instead, because after 90 minutes the speed script had mapped 20 of
# oui_sqrd's modules and none of its four step modules.
export ABC_AREA = $(or $(OUI_ABC_AREA),0)

# Yosys turns the 1,025-entry sine tables into read-only memories of 30,720
# bits, which the flow would refuse at its default limit of 4,096. They map to
# logic. Writable arrays over 4,096 bits never reach this check, because the RAM
# wrapper maps them to macros and make elab rejects any outside the wrapper.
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
