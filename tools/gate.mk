# ============================================================================
# gate.mk : commands of the gate-level check
# ============================================================================

# ----------------------------------------------------------------------------
# Builds, tests and limits
# ----------------------------------------------------------------------------
# Icarus Verilog needs some 10 kB a cell, so it takes the units of the build
# without options at 8 channels one at a time, and the glue of mbf_top with
# stubs in place of the units. Synthesis keeps these units apart with the
# ports of the RTL, and the recording of the top-level test holds their ports
# too. The simulator replays whole netlists of both builds. Only the units
# whose one_beam replay takes under a minute are given reset_mid, because the
# largest took 19 minutes for the 6,700 cycles of one_beam and would take
# nearly an hour for its 18,000.
GATE_BUILDS           ?= min full
GATE_TESTS            ?= reg_reset one_beam reset_mid
GATE_ICARUS_TESTS     ?= reg_reset one_beam
GATE_ICARUS_ALL_TESTS ?= glue mbf_seq mbf_lctx mbf_cond mbf_sum mbf_dma
GATE_ICARUS_JOBS      ?= 2
GATE_TIMEOUT_S        ?= 3600
GATE_MEMORY_KB        ?= 8000000
GATE_DIR               = $(BUILD)/gate

GATE_LIST_full        = $(RTL_FULL)
GATE_TOP_LIST_full    = dv/tb/top.f
GATE_CHANNELS_full   ?= 64
GATE_SIMULATORS_full  = sim

GATE_LIST_min         = $(RTL_MIN)
GATE_TOP_LIST_min     = dv/tb/top_min.f
GATE_CHANNELS_min    ?= 8
GATE_SIMULATORS_min   = icarus sim
# Largest replay first, so that the two jobs end close together
GATE_UNITS_min        = mbf_rot:u_rot mbf_delay:u_delay mbf_regs:u_regs mbf_apod:u_apod \
                        mbf_bfilt:u_bfilt mbf_dbuf:u_dbuf mbf_lctx:u_lctx mbf_dma:u_dma \
                        mbf_cond:u_cond mbf_seq:u_seq mbf_sum:u_sum

# Settings of the build in GATE_BUILD, for the gate-build target
GATE_BUILD_DIR        = $(GATE_DIR)/$(GATE_BUILD)
GATE_NETLIST          = $(GATE_BUILD_DIR)/synth/mbf_top.v
GATE_DEFINE           = MBF_NUM_CHANNELS=$(GATE_CHANNELS_$(GATE_BUILD))
GATE_UNITS            = $(GATE_UNITS_$(GATE_BUILD))
GATE_UNIT_DIR         = $(GATE_BUILD_DIR)/units
GATE_PARAMETERS       = $(if $(GATE_LIST_$(GATE_BUILD)),$(shell sed -n 's/^\(-G[A-Za-z0-9_]*=[^ ]*\).*/\1/p' $(GATE_LIST_$(GATE_BUILD))))

# Cell models of the PDK and the behavioral SRAM models
GATE_CELL_DIR         = $(SYNTH_PDK)/sg13g2_stdcell/verilog
GATE_CELL_MODELS      = $(GATE_CELL_DIR)/sg13g2_stdcell.v $(GATE_CELL_DIR)/sg13g2_udp.v
GATE_BENCH            = dv/gate/mbf_gate_tb.v
GATE_RECORDER         = dv/gate/mbf_gate_record.sv

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Settings of make synth at the channel count of the build, with the
# parameters of its file list and its units kept apart
GATE_KEEP             = $(foreach unit,$(GATE_UNITS),$(firstword $(subst :, ,$(unit))))
GATE_ICARUS_ITEMS     = $(if $(GATE_KEEP),$(GATE_KEEP) glue)
GATE_SYNTH            = mkdir -p $(GATE_BUILD_DIR)/synth &&                          \
                        $(GATE_TIME) $(SYNTH_RUN) list $(GATE_LIST_$(GATE_BUILD))   \
                          top mbf_top out $(GATE_BUILD_DIR)/synth                   \
                          defines $(GATE_DEFINE)                                    \
                          $(if $(GATE_KEEP),keep "$(GATE_KEEP)")                    \
                          > $(GATE_BUILD_DIR)/synth/synth.log 2>&1

# Recorder and replay benches of the kept units, one netlist file per unit,
# and the glue of mbf_top with the units as stubs
GATE_UNIT_BENCH       = $(PYTHON) dv/gate/unit_bench.py $(GATE_NETLIST)             \
                          --units $(GATE_UNITS) --out $(GATE_UNIT_DIR)              \
                          --recorder $(GATE_RECORDER)                               \
                          > $(GATE_BUILD_DIR)/synth/units.txt 2>&1

# The options must be off in the netlist of the build without options: no
# SRAM macro of the compounding accumulator, no cell of the tap delay, and
# the option bits of the register file tied to 0. Prints what it found.
GATE_OPTION_CHECK     = $(PYTHON) dv/gate/check_options.py $(GATE_NETLIST)          \
                          --list $(GATE_LIST_$(GATE_BUILD))                         \
                          > $(GATE_BUILD_DIR)/synth/options.txt 2>&1

# ----------------------------------------------------------------------------
# Recording
# ----------------------------------------------------------------------------
# $(call GATE_RECORD,test): the RTL testbench runs the test in four states and
# a second top writes the port vectors into vectors/test
GATE_RECORD           = mkdir -p $(GATE_BUILD_DIR)/vectors/$(1) &&                  \
                        $(GATE_TIME) timeout $(GATE_TIMEOUT_S) $(SIM_CMD)           \
                          -f $(GATE_TOP_LIST_$(GATE_BUILD)) $(GATE_RECORDER)        \
                          --top mbf_tb_top --top mbf_gate_record                    \
                          $(if $(GATE_UNITS),$(GATE_UNIT_DIR)/mbf_gate_units.sv      \
                            --top mbf_gate_units)                                   \
                          --seed $(SEED) +define+$(GATE_DEFINE) $(GATE_PARAMETERS)  \
                          +TEST=$(1) +RECORD=$(GATE_BUILD_DIR)/vectors/$(1)         \
                          > $(GATE_BUILD_DIR)/vectors/$(1)/record.log 2>&1

# Replay options, the same for both simulators
GATE_PLUSARGS         = +STIM=$(GATE_BUILD_DIR)/vectors/$(1)/stim.bin               \
                        +EXPECT=$(GATE_BUILD_DIR)/vectors/$(1)/expect.bin           \
                        +COUNT=$(GATE_BUILD_DIR)/vectors/$(1)/count.hex

# ----------------------------------------------------------------------------
# Replay under Icarus Verilog
# ----------------------------------------------------------------------------
# One compiled unit, one run per test, without specify blocks. The cap of
# the address space ends a run that would starve the machine, and no unit
# may need more than GATE_MEMORY_KB. Each step runs under GNU time, whose
# report of peak memory ends the log.
GATE_TIME             = /usr/bin/time -v
GATE_MEMORY_FREE      = awk '/^MemAvailable:/ {print $$2}' /proc/meminfo
# $(call GATE_ICARUS_BUILD,module) and $(call GATE_ICARUS_RUN,module,test).
# The compiler of a unit is given GATE_KB_PER_CELL for each cell and waits up
# to GATE_MEMORY_WAIT_S for that much free memory.
GATE_KB_PER_CELL     ?= 16
GATE_MEMORY_WAIT_S   ?= 900
GATE_ICARUS_NEED      = $$(( $$(grep -c '^ *\(sg13g2_\|RM_IHPSG13_\)' $(GATE_UNIT_DIR)/$(1).v) \
                          * $(GATE_KB_PER_CELL) + 500000 ))
GATE_ICARUS_BUILD     = { need_kb=$(call GATE_ICARUS_NEED,$(1)); waited=0;         \
                          while [ $$($(GATE_MEMORY_FREE)) -lt $$need_kb ] &&        \
                                [ $$waited -lt $(GATE_MEMORY_WAIT_S) ]; do          \
                            sleep 10; waited=$$((waited + 10));                     \
                          done;                                                     \
                          free_kb=$$($(GATE_MEMORY_FREE));                          \
                          if [ $$need_kb -gt $(GATE_MEMORY_KB) ] ||                 \
                             [ $$free_kb -lt $$need_kb ]; then                      \
                            echo "FAIL Icarus needs $$need_kb kB of at most $(GATE_MEMORY_KB) kB, $$free_kb kB available after $$waited s" \
                              > $(GATE_BUILD_DIR)/icarus/$(1).build.log; false;     \
                          else                                                      \
                            ( ulimit -v $$need_kb &&                                \
                              $(GATE_TIME) timeout $(GATE_TIMEOUT_S)                \
                                iverilog -g2012 -gno-specify -s tb_$(1)             \
                                -o $(GATE_BUILD_DIR)/icarus/$(1).vvp                \
                                $(GATE_CELL_MODELS) $(MODEL_FILES)                  \
                                $(GATE_UNIT_DIR)/$(1).v $(GATE_UNIT_DIR)/tb_$(1).v ) \
                              > $(GATE_BUILD_DIR)/icarus/$(1).build.log 2>&1;       \
                          fi; }
GATE_ICARUS_RUN       = ( ulimit -v $(GATE_MEMORY_KB) &&                            \
                          $(GATE_TIME) timeout $(GATE_TIMEOUT_S) vvp -n             \
                            $(GATE_BUILD_DIR)/icarus/$(1).vvp                       \
                            +STIM=$(GATE_BUILD_DIR)/vectors/$(2)/$(1).stim.bin      \
                            +EXPECT=$(GATE_BUILD_DIR)/vectors/$(2)/$(1).expect.bin  \
                            +COUNT=$(GATE_BUILD_DIR)/vectors/$(2)/$(1).count.hex    \
                            +VECTORS=$(GATE_BUILD_DIR)/vectors/$(2) )               \
                          > $(GATE_BUILD_DIR)/icarus/$(1).$(2).log 2>&1

# ----------------------------------------------------------------------------
# Replay under the simulator
# ----------------------------------------------------------------------------
# Four states from X, cells from library files, without specify blocks
GATE_SIM_BUILD        = mkdir -p $(GATE_BUILD_DIR)/sim
GATE_SIM_RUN          = $(GATE_TIME) timeout $(GATE_TIMEOUT_S) $(SIM_CMD) -nospecify \
                          +define+$(GATE_DEFINE) $(addprefix -v ,$(GATE_CELL_MODELS)) \
                          $(MODEL_FILES) $(GATE_NETLIST) $(GATE_BENCH)              \
                          --top mbf_gate_tb $(GATE_PLUSARGS)                        \
                          > $(GATE_BUILD_DIR)/sim/$(1).log 2>&1

# ----------------------------------------------------------------------------
# Verdicts
# ----------------------------------------------------------------------------
# $(call GATE_JUDGE,log,pass line): exit code 0 is not enough, the log must
# hold the pass line and no failure
GATE_JUDGE            = { grep -q "^$(2)" $(1) && ! grep -q '^\(FAIL\|FATAL\)' $(1); }

# $(call GATE_PEAK,log): wall time in s and peak memory in MB of the step
GATE_PEAK             = awk '/Elapsed \(wall clock\)/ { n = split($$NF, t, ":");    \
                          s = 0; for (i = 1; i <= n; i++) s = s * 60 + t[i] }       \
                          /Maximum resident set size/ { kb = $$NF }                 \
                          END { printf "%d s, %d MB", s, kb / 1024 }' $(1)
