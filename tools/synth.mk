# ============================================================================
# synth.mk : synthesis settings for the synth targets
# ============================================================================

# Slow corner of the PDK
SYNTH_PDK        ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_CORNER     ?= slow_1p08V_125C
SYNTH_CELL_LIB    = $(SYNTH_PDK)/sg13g2_stdcell/lib/sg13g2_stdcell_$(SYNTH_CORNER).lib
SYNTH_TECH_LEF    = $(SYNTH_PDK)/sg13g2_stdcell/lef/sg13g2_tech.lef

# SRAM macros behind the RAM wrappers
SYNTH_MACROS      = RM_IHPSG13_1P_512x64_c2_bm_bist  \
                    RM_IHPSG13_1P_1024x32_c2_bm_bist \
                    RM_IHPSG13_1P_2048x64_c2_bm_bist \
                    RM_IHPSG13_2P_256x32_c2_bm_bist
SYNTH_MACRO_LIBS  = $(foreach macro,$(SYNTH_MACROS),$(SYNTH_PDK)/sg13g2_sram/lib/$(macro)_$(SYNTH_CORNER).lib)

# Design inputs and run
SYNTH_LIST       ?= rtl/mbf.f
SYNTH_SDC        ?= syn/mbf.sdc
SYNTH_THREADS    ?= 4
# Macros for the source, such as MBF_NUM_CHANNELS=16 for a unit at reduced size
SYNTH_DEFINES    ?=
SYNTH_DIR         = $(BUILD)/synth

# A floorplan of the top (DEF) where SYNTH_FLOORPLAN names one. Its rows need
# the site of the cell LEF and its macros their own LEFs.
SYNTH_CELL_LEF    = $(SYNTH_PDK)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
SYNTH_MACRO_LEFS  = $(foreach macro,$(SYNTH_MACROS),$(SYNTH_PDK)/sg13g2_sram/lef/$(macro).lef)

# The first Liberty file sets the units, so the cells go ahead of the macros.
# The technology LEF gives wire loads of the process in place of the
# wire-load model.
SYNTH_RUN         = $(SYNTH_CMD) tools/synth.tcl                       \
                    list    $(SYNTH_LIST)                              \
                    sdc     $(SYNTH_SDC)                               \
                    lef     $(SYNTH_TECH_LEF)                          \
                    libs    "$(SYNTH_CELL_LIB) $(SYNTH_MACRO_LIBS)"    \
                    threads $(SYNTH_THREADS)                           \
                    $(if $(SYNTH_DEFINES),defines "$(SYNTH_DEFINES)")  \
                    $(if $(SYNTH_FLOORPLAN),floorplan $(SYNTH_FLOORPLAN) \
                      layout_lefs "$(SYNTH_CELL_LEF) $(SYNTH_MACRO_LEFS)")

# $(call SYNTH_MODULE,module): synthesizes one module into its own folder and
# keeps the log there, showing its end only if the run fails. The script reads
# that log for the latest paths (latest.rpt). The notes FLOW-040 and FLOW-046
# of the log, the verdict of the layout estimate on the clock and its latest
# path, join the summary.
SYNTH_MODULE      = mkdir -p $(SYNTH_DIR)/$(1) &&                      \
                    { $(SYNTH_RUN) top $(1) out $(SYNTH_DIR)/$(1)      \
                        log $(SYNTH_DIR)/$(1)/synth.log                \
                        > $(SYNTH_DIR)/$(1)/synth.log 2>&1 ||          \
                      { tail -n 20 $(SYNTH_DIR)/$(1)/synth.log; exit 1; }; } && \
                    sed -n -e 's/^Note: \[FLOW-040\] /estimate         /p'  \
                      -e 's/^Note: \[FLOW-046\] the latest path runs /estimate_path    /p' \
                      $(SYNTH_DIR)/$(1)/synth.log >> $(SYNTH_DIR)/$(1)/summary.txt && \
                    cat $(SYNTH_DIR)/$(1)/summary.txt

# $(call SYNTH_CROSSINGS,netlist,out,crossings): times the paths between
# units in a netlist that synth.tcl wrote, one summary line per crossing in
# out/crossings.txt
SYNTH_CROSSINGS   = mkdir -p $(2) &&                                   \
                    { $(SYNTH_CMD) tools/crossings.tcl                 \
                        netlist $(1)                                   \
                        top     $(TOP)                                 \
                        sdc     $(SYNTH_SDC)                           \
                        lef     $(SYNTH_TECH_LEF)                      \
                        libs    "$(SYNTH_CELL_LIB) $(SYNTH_MACRO_LIBS)" \
                        threads $(SYNTH_THREADS)                       \
                        out     $(2)                                   \
                        crossings "$(3)"                               \
                        > $(2)/crossings.log 2>&1 ||                   \
                      { tail -n 20 $(2)/crossings.log; exit 1; }; } && \
                    cat $(2)/crossings.txt
