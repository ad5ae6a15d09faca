# ============================================================================
# pnr.mk : layout and equivalence commands of the pnr targets
# ============================================================================

# Layout runs the stock OpenROAD flow with laypnr in the place of openroad,
# on the netlist that synth.tcl writes for the unit
PNR_FLOW_HOME    ?= $(FLOW_HOME)
PNR_CORES        ?= 4
PNR_EQUIV_WALL_S ?= 3600

# Further flow variables for one run, such as PNR_EFFORT=high (laypnr's
# effort of its repair steps)
PNR_FLOW_VARS    ?=
PNR_DIR           = $(BUILD)/pnr

# Equivalence reads the slow-corner libraries that synthesis maps to
PNR_EQUIV_LIBS    = $(SYNTH_CELL_LIB) $(SYNTH_MACRO_LIBS)
pnr_empty        :=
pnr_space        := $(pnr_empty) $(pnr_empty)
pnr_comma        := ,
PNR_EQUIV_LIB_LIST = $(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(strip $(foreach lib,$(PNR_EQUIV_LIBS),'$(lib)')))

# $(call PNR_SYNTH,unit,channels,kept modules): synthesis with the stages that
# guide equivalence checking, into build/pnr/unit/synth. A kept module is
# synthesized alone into synth/module, and the unit with the kept modules as
# black boxes, so that the stages of each run lead to its own part of the
# netlist. One run with the modules kept writes its stages flat, which the
# proof of the unit with boxes cannot use. The layout's reader refuses
# parameter values on an instance, so the boxes are written without them,
# which box_defaults.py allows only where they are the module's defaults.
PNR_SYNTH_RUN     = { $(SYNTH_RUN) top $(1) out $(2) defines MBF_NUM_CHANNELS=$(3)         \
                        stages $(2)/stages $(if $(4),boxes "$(4)")                         \
                        > $(2)/synth.log 2>&1 ||                                           \
                      { tail -n 20 $(2)/synth.log; exit 1; }; }
PNR_SYNTH         = rm -rf $(PNR_DIR)/$(1)/synth && mkdir -p $(PNR_DIR)/$(1)/synth &&      \
                    $(foreach module,$(3),mkdir -p $(PNR_DIR)/$(1)/synth/$(module) &&      \
                      $(call PNR_SYNTH_RUN,$(module),$(PNR_DIR)/$(1)/synth/$(module),$(2)) &&) \
                    $(call PNR_SYNTH_RUN,$(1),$(PNR_DIR)/$(1)/synth,$(2),$(3))            \
                    $(if $(3),&& $(PYTHON) pnr/box_defaults.py $(PNR_DIR)/$(1)/synth/$(1).v      \
                      --keep $(3) --rtl rtl)

# Netlists of the layout: the unit, then each kept module
PNR_NETLISTS      = $(abspath $(PNR_DIR)/$(1)/synth/$(1).v                                 \
                      $(foreach module,$(2),$(PNR_DIR)/$(1)/synth/$(module)/$(module).v))

# $(call PNR_FLOW,unit,kept modules): place and route to the final netlist and
# GDS, the log of each stage in build/pnr/unit/logs. With kept modules the
# flow keeps the hierarchy (config.mk) and the hook keeps their borders.
PNR_FLOW          = rm -rf $(PNR_DIR)/$(1)/logs $(PNR_DIR)/$(1)/objects                    \
                      $(PNR_DIR)/$(1)/reports $(PNR_DIR)/$(1)/results &&                   \
                    $(MAKE) --no-print-directory -f $(PNR_FLOW_HOME)/Makefile              \
                      DESIGN_CONFIG=$(CURDIR)/pnr/config.mk                                \
                      WORK_HOME=$(abspath $(PNR_DIR)/$(1))                                 \
                      OPENROAD_EXE=$(PNR_EXE)                                              \
                      NUM_CORES=$(PNR_CORES)                                               \
                      PNR_UNIT=$(1)                                                        \
                      PNR_NETLIST="$(call PNR_NETLISTS,$(1),$(2))"                         \
                      PNR_HOME=$(CURDIR)                                                   \
                      $(if $(2),PNR_KEEP="$(2)"                                            \
                        POST_SYNTH_TCL=$(CURDIR)/tools/keep_modules.tcl)                   \
                      $(PNR_FLOW_VARS)                                                     \
                      finish > $(PNR_DIR)/$(1)/flow.log 2>&1 ||                            \
                    { tail -n 30 $(PNR_DIR)/$(1)/flow.log; exit 1; }

# $(call PNR_EQUIV,unit,channels,kept modules): proves the routed netlist equal
# to the RTL. The checker refuses inputs in its working folder and paths
# through links, so the inputs are copied one folder below it. Its exit code
# goes to equiv/exit_code; only 0 is a pass, 2 is a check that ended without
# an answer. With kept modules equiv_kept.sh proves each kept module from its
# definition in the routed netlist, and the top with them as boxes, in one job
# folder each, with the cores of the layout; exit_code then holds the first
# code that is not 0.
PNR_EQUIV_DIR     = $(abspath $(PNR_DIR)/$(1)/equiv)
PNR_EQUIV         = $(if $(3),$(PNR_EQUIV_KEPT),$(PNR_EQUIV_FLAT))
PNR_EQUIV_KEPT    = rm -rf $(PNR_EQUIV_DIR) && mkdir -p $(PNR_EQUIV_DIR) &&                \
                    tools/equiv_kept.sh --unit $(1) --channels $(2) --keep "$(3)"          \
                      --netlist $(PNR_DIR)/$(1)/results/ihp-sg13g2/$(1)/base/6_final.v     \
                      --synth $(PNR_DIR)/$(1)/synth                                        \
                      --work $(PNR_EQUIV_DIR) --list $(SYNTH_LIST)                         \
                      $(foreach lib,$(PNR_EQUIV_LIBS),--lib $(lib))                        \
                      --wall $(PNR_EQUIV_WALL_S) --threads $(PNR_CORES)
PNR_EQUIV_FLAT    = rm -rf $(PNR_EQUIV_DIR) && mkdir -p $(PNR_EQUIV_DIR)/in &&             \
                    cp $(PNR_DIR)/$(1)/results/ihp-sg13g2/$(1)/base/6_final.v              \
                      $(PNR_EQUIV_DIR)/in/net.v &&                                         \
                    cp -r $(PNR_DIR)/$(1)/synth/stages $(PNR_EQUIV_DIR)/in/stages &&       \
                    $(SYNTH_CMD) ref --top $(1) -D MBF_NUM_CHANNELS=$(2)                   \
                      $(foreach lib,$(PNR_EQUIV_LIBS),--lib $(lib))                        \
                      --findings $(PNR_EQUIV_DIR)/in/findings.txt                          \
                      -o $(PNR_EQUIV_DIR)/in/ref.v -f $(SYNTH_LIST)                        \
                      > $(PNR_EQUIV_DIR)/ref.log 2>&1 &&                                   \
                    { echo "input_paths:";                                                 \
                      echo "  - ['in/ref.v', 'in/ref.v.boxes']";                           \
                      echo "  - ['in/net.v', 'in/ref.v.boxes']";                           \
                      echo "verilog_design1_top: '$(1)'";                                  \
                      echo "verilog_design2_top: '$(1)'";                                  \
                      echo "liberty_files: [$(PNR_EQUIV_LIB_LIST)]";                       \
                      echo "mode: replace";                                                \
                      echo "golden_x: free";                                               \
                      echo "coarse_cells: true";                                           \
                      echo "clock: ['i_clk']";                                             \
                      echo "hints: ['in/stages']";                                         \
                      echo "budget_wall_s: $(PNR_EQUIV_WALL_S)";                           \
                      echo "report_json: 'report.json'";                                   \
                      echo "log_file: 'equiv.log'"; } > $(PNR_EQUIV_DIR)/job.yaml &&       \
                    cd $(PNR_EQUIV_DIR) && { $(EQUIV_CMD) --config job.yaml                \
                      > run.log 2>&1; echo $$? > exit_code; } &&                           \
                    tail -n 3 run.log
