export PLATFORM            = asap7

# One unit or slice per run, the full design by default
HRT_UNIT                  ?= hrt_pmc
export DESIGN_NAME         = $(HRT_UNIT)
export DESIGN_NICKNAME     = $(HRT_UNIT)

export VERILOG_FILES       = $(HRT_VERILOG_FILES)
export VERILOG_DEFINES     = -DHRT_ASAP7_MACROS
export SDC_FILE            = $(HRT_SYN_DIR)/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export ADDER_MAP_FILE      =

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib
export GDS_ALLOW_EMPTY     = fake.*

# A unit's die is sized by syn.mk for its cells and its port count, because
# the shared configuration and status structs give most units thousands of
# pins. The full design is sized by utilization.
ifneq ($(HRT_DIE_AREA),)
export DIE_AREA            = $(HRT_DIE_AREA)
export CORE_AREA           = $(HRT_CORE_AREA)
export IO_PLACER_H         = M4 M6
export IO_PLACER_V         = M5 M7
else
export CORE_UTILIZATION    = 45
export CORE_ASPECT_RATIO   = 1
endif
export PLACE_DENSITY       = 0.55
export MACRO_PLACE_HALO    = 2 2
# Hold is repaired to 10 ps above zero. Slack repaired to exactly zero on
# the global-route parasitics lost up to 5 ps once the detailed routes were
# extracted (droop agent outputs at BC: +0.4 ps after repair, -4.5 ps
# routed), so the margin covers that drift. Now that unit ports are timed from
# a flop clock pin, a 10 ps margin stays far below the flow's buffer limit.
export HOLD_SLACK_MARGIN   = 10
