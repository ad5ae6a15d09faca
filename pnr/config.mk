# ============================================================================
# config.mk : layout settings of one unit for the stock flow
# ============================================================================

# The make target passes PNR_UNIT, PNR_NETLIST and PNR_HOME (the top folder
# of the repository). Every unit is laid out from this file and the one SDC.

export DESIGN_NAME        = $(PNR_UNIT)
export DESIGN_NICKNAME    = $(PNR_UNIT)
export PLATFORM           = ihp-sg13g2

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_HOME)/syn/mbf.sdc

# A unit with kept modules (PNR_KEEP, from units.mk) is linked with its
# hierarchy, so that the final netlist still holds those modules
export OPENROAD_HIERARCHICAL = $(if $(PNR_KEEP),1,0)

# ----------------------------------------------------------------------------
# Corners and libraries
# ----------------------------------------------------------------------------
export CORNERS            = slow fast

SRAM_HOME                 = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS               = RM_IHPSG13_1P_512x64_c2_bm_bist  \
                            RM_IHPSG13_1P_1024x32_c2_bm_bist \
                            RM_IHPSG13_1P_2048x64_c2_bm_bist \
                            RM_IHPSG13_2P_256x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(SRAM_MACROS),$(SRAM_HOME)/lib/$(macro)_typ_1p20V_25C.lib)

# ----------------------------------------------------------------------------
# Floorplan, macros and power grid
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= $(if $(CORE_AREA),,$(or $(PNR_UTILIZATION_$(PNR_UNIT)),45))
export PLACE_DENSITY     ?= 0.60

# The power ring and the TopMetal stripes need a core of about 100 um, which
# a unit of a few cells does not reach by utilization, so such a unit gets a
# fixed die and core
PNR_DIE_AREA_mbf_reset    = 0 0 140 140
PNR_CORE_AREA_mbf_reset   = 20 20 120 120
export DIE_AREA           = $(PNR_DIE_AREA_$(PNR_UNIT))
export CORE_AREA          = $(PNR_CORE_AREA_$(PNR_UNIT))

# A unit alone has the buses of its neighbors on its ports, so pins go on two
# layers each way, and a unit with far more pins than its area gives room for
# gets a sparser core. Pins on every track left spacing faults between
# neighboring pins.
export IO_PLACER_H        = Metal3 Metal5
export IO_PLACER_V        = Metal2 Metal4
PNR_UTILIZATION_mbf_sum   = 25
PNR_UTILIZATION_mbf_comp  = 35
export MACRO_PLACE_HALO   = 20 20
export PDN_TCL            = $(PNR_HOME)/pnr/pdn.tcl

# ----------------------------------------------------------------------------
# Timing repair and hooks
# ----------------------------------------------------------------------------
# mbf_cond takes every ADC lane straight from the ports, where the minimum
# input delay of 0.5 ns meets a clock tree of 1.2 ns at the slow corner, and
# a margin of 0.2 ns left one lane 0.061 ns short of hold after routing
PNR_HOLD_MARGIN_mbf_cond  = 0.3
export HOLD_SLACK_MARGIN  = $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),0.2)

export TNS_END_PERCENT    = 100

# Each register of mbf_tap_delay feeds the next with no logic or one gate
# between, and the clock margin of 0.3 ns applies to hold as well, so nearly
# all of its 3,384 registers need one or two hold cells. The clock tree step
# repairs hold once and adds at most a fifth of the cells, so hold_repair.tcl
# repeats that repair up to the number of passes given here.
PNR_HOLD_PASSES_mbf_tap_delay = 8
export PNR_HOLD_PASSES    = $(PNR_HOLD_PASSES_$(PNR_UNIT))

export PRE_FLOORPLAN_TCL  = $(PNR_HOME)/pnr/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(PNR_HOME)/pnr/reset_timed.tcl
export POST_CTS_TCL       = $(if $(PNR_HOLD_PASSES),$(PNR_HOME)/pnr/hold_repair.tcl)
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/pnr/signoff.tcl

export USE_FILL           = 1
