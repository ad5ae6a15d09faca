# ============================================================================
# gate.mk : commands of the gate-level check
# ============================================================================

# Channel count of the build, tests and limits
GATE_CHANNELS    ?= 64
GATE_TESTS       ?= reg_reset one_beam reset_mid
GATE_TIMEOUT_S   ?= 3600
GATE_MEMORY_KB   ?= 10000000
GATE_DIR          = $(BUILD)/gate
GATE_NETLIST      = $(GATE_DIR)/synth/mbf_top.v
GATE_DEFINE       = MBF_NUM_CHANNELS=$(GATE_CHANNELS)

# Cell models of the PDK and the behavioral SRAM models
GATE_CELL_DIR     = $(SYNTH_PDK)/sg13g2_stdcell/verilog
GATE_CELL_MODELS  = $(GATE_CELL_DIR)/sg13g2_stdcell.v $(GATE_CELL_DIR)/sg13g2_udp.v
GATE_BENCH        = dv/gate/mbf_gate_tb.v
GATE_RECORDER     = dv/gate/mbf_gate_record.sv

# Synthesis of mbf_top at the reduced channel count, slow corner, macros as
# library cells
GATE_SYNTH        = mkdir -p $(GATE_DIR)/synth &&                               \
                    $(SYNTH_RUN) top mbf_top out $(GATE_DIR)/synth              \
                      defines $(GATE_DEFINE) > $(GATE_DIR)/synth/synth.log 2>&1

# $(call GATE_RECORD,test): the RTL testbench runs the test in four states and
# a second top writes the port vectors into vectors/test
GATE_RECORD       = mkdir -p $(GATE_DIR)/vectors/$(1) &&                        \
                    timeout $(GATE_TIMEOUT_S) $(SIM_CMD) -f $(TOP_LIST)         \
                      $(GATE_RECORDER) --top mbf_tb_top --top mbf_gate_record   \
                      --seed $(SEED) +define+$(GATE_DEFINE) +TEST=$(1)          \
                      +RECORD=$(GATE_DIR)/vectors/$(1)                          \
                      > $(GATE_DIR)/vectors/$(1)/record.log 2>&1

# Replay options, the same for both simulators
GATE_PLUSARGS     = +STIM=$(GATE_DIR)/vectors/$(1)/stim.bin                     \
                    +EXPECT=$(GATE_DIR)/vectors/$(1)/expect.bin                 \
                    +COUNT=$(GATE_DIR)/vectors/$(1)/count.hex

# Icarus Verilog: one compiled netlist, one run per test, without specify
# blocks. The compiler is refused a start without GATE_MEMORY_KB of free
# memory, and the cap ends a run that would starve the machine.
GATE_MEMORY_FREE  = awk '/^MemAvailable:/ {print $$2}' /proc/meminfo
GATE_ICARUS_BUILD = mkdir -p $(GATE_DIR)/icarus &&                              \
                    { free_kb=$$($(GATE_MEMORY_FREE));                          \
                      [ $$free_kb -ge $(GATE_MEMORY_KB) ] ||                    \
                      { echo "FAIL Icarus needs $(GATE_MEMORY_KB) kB free, $$free_kb kB available" \
                          > $(GATE_DIR)/icarus/build.log; false; }; } &&        \
                    ( ulimit -v $(GATE_MEMORY_KB) &&                            \
                      timeout $(GATE_TIMEOUT_S) iverilog -g2012 -gno-specify    \
                        -D$(GATE_DEFINE) -s mbf_gate_tb                         \
                        -o $(GATE_DIR)/icarus/gate.vvp $(GATE_CELL_MODELS)      \
                        $(MODEL_FILES) $(GATE_NETLIST) $(GATE_BENCH) )          \
                      > $(GATE_DIR)/icarus/build.log 2>&1
GATE_ICARUS_RUN   = ( ulimit -v $(GATE_MEMORY_KB) &&                            \
                      timeout $(GATE_TIMEOUT_S) vvp -n                          \
                        $(GATE_DIR)/icarus/gate.vvp $(GATE_PLUSARGS) )          \
                      > $(GATE_DIR)/icarus/$(1).log 2>&1

# Poppy, four states from X, cells from library files, without specify
# blocks
GATE_SIM_RUN      = mkdir -p $(GATE_DIR)/sim &&                                 \
                    timeout $(GATE_TIMEOUT_S) $(SIM_CMD) -nospecify             \
                      +define+$(GATE_DEFINE) $(addprefix -v ,$(GATE_CELL_MODELS)) \
                      $(MODEL_FILES) $(GATE_NETLIST) $(GATE_BENCH)              \
                      --top mbf_gate_tb $(GATE_PLUSARGS)                        \
                      > $(GATE_DIR)/sim/$(1).log 2>&1

# $(call GATE_JUDGE,log,pass line): exit code 0 is not enough, the log must
# hold the pass line and no failure
GATE_JUDGE        = { grep -q "^$(2)" $(1) && ! grep -q '^\(FAIL\|FATAL\)' $(1); }
