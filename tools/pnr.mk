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

# $(call PNR_SYNTH,unit,channels): synthesis with the stages that guide
# equivalence checking, into build/pnr/unit/synth
PNR_SYNTH         = rm -rf $(PNR_DIR)/$(1)/synth && mkdir -p $(PNR_DIR)/$(1)/synth &&      \
                    { $(SYNTH_RUN) top $(1) out $(PNR_DIR)/$(1)/synth                      \
                        defines MBF_NUM_CHANNELS=$(2)                                      \
                        stages $(PNR_DIR)/$(1)/synth/stages                                \
                        > $(PNR_DIR)/$(1)/synth/synth.log 2>&1 ||                          \
                      { tail -n 20 $(PNR_DIR)/$(1)/synth/synth.log; exit 1; }; }

# $(call PNR_FLOW,unit): place and route to the final netlist and GDS, the log
# of each stage in build/pnr/unit/logs
PNR_FLOW          = rm -rf $(PNR_DIR)/$(1)/logs $(PNR_DIR)/$(1)/objects                    \
                      $(PNR_DIR)/$(1)/reports $(PNR_DIR)/$(1)/results &&                   \
                    $(MAKE) --no-print-directory -f $(PNR_FLOW_HOME)/Makefile              \
                      DESIGN_CONFIG=$(CURDIR)/pnr/config.mk                                \
                      WORK_HOME=$(abspath $(PNR_DIR)/$(1))                                 \
                      OPENROAD_EXE=$(PNR_EXE)                                              \
                      NUM_CORES=$(PNR_CORES)                                               \
                      PNR_UNIT=$(1)                                                        \
                      PNR_NETLIST=$(abspath $(PNR_DIR)/$(1)/synth/$(1).v)                  \
                      PNR_HOME=$(CURDIR)                                                   \
                      $(PNR_FLOW_VARS)                                                     \
                      finish > $(PNR_DIR)/$(1)/flow.log 2>&1 ||                            \
                    { tail -n 30 $(PNR_DIR)/$(1)/flow.log; exit 1; }

# $(call PNR_EQUIV,unit,channels): proves the routed netlist equal to the RTL.
# The checker refuses inputs in its working folder and paths through links,
# so the inputs are copied one folder below it. Its exit code goes to
# equiv/exit_code; only 0 is a pass, 2 is a check that ended without an answer.
PNR_EQUIV_DIR     = $(abspath $(PNR_DIR)/$(1)/equiv)
PNR_EQUIV         = rm -rf $(PNR_EQUIV_DIR) && mkdir -p $(PNR_EQUIV_DIR)/in &&             \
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
