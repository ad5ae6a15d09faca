# ============================================================================
# Makefile : lint, test and elaboration of Mindanao-BF
# ============================================================================

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk
include tools/mutants.mk
include pnr/units.mk

BUILD       ?= build
SEED        ?= 1
JOBS        ?= $(shell nproc)
PYTHON      ?= python3

# Simulator settings of the test runner, random start state included
RUN_TESTS    = SIM_CMD="$(SIM_CMD)" SIM_RANDOM_SEED="$(call SIM_RANDOM_SEED,{seed})" \
               SIM_RANDOM_MODULE="$(call SIM_RANDOM_MODULE,{module})" $(PYTHON) dv/run_tests.py

TOP          = mbf_top
RTL_FULL     = rtl/mbf.f
RTL_MIN      = rtl/mbf_min.f
MODEL_LIST   = dv/models/models.f
MODEL_FILES  = $(shell cat $(MODEL_LIST))
BUILDS       = full min
LIST_full    = $(RTL_FULL)
LIST_min     = $(RTL_MIN)

# Every warning fails the target. Waivers, each with its reason, are in
# lint/verilator.vlt and lint/slang.f.
VERILATOR_LINT = verilator --lint-only -Wall --timescale 1ns/1ps lint/verilator.vlt
SLANG_LINT     = slang --quiet --timescale 1ns/1ps -Wextra -Werror -f lint/slang.f

.PHONY: all ci ci-jobs ci-coverage lint lint-format format test test-jobs test-run elab test-python scenes accuracy throughput latency image coverage coverage-design formal mutants synth synth-min synth-unit synth-crossings pnr pnr-unit pnr-steps equiv gate gate-build gate-replay tool-versions clean

all: ci

# A target named on the command line without -j runs its parts JOBS at a time.
# Inside such a run every part, and every Python runner through '+', takes
# its slots from the one jobserver, so the whole run keeps to JOBS jobs.
PARALLEL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

ci:
	+@$(MAKE) --no-print-directory -k $(PARALLEL) ci-jobs

# The scenes are named first, so the tests that wait for them start soon
ci-jobs: scenes test-run mutants formal coverage-design lint elab test-python ci-coverage

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS)) lint-format

# Every RTL file must be left as the formatter writes it with the committed
# options. make format rewrites them in place.
FORMAT_FLAGS = --flagfile=lint/verible_format.flags
RTL_SOURCES  = $(wildcard rtl/*.sv)

lint-format:
	@status=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format $(FORMAT_FLAGS) --verify $$file >/dev/null 2>&1 || \
	    { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

format:
	verible-verilog-format $(FORMAT_FLAGS) --inplace $(RTL_SOURCES)

lint-%:
	$(VERILATOR_LINT) -f $(LIST_$*) -f $(MODEL_LIST) --top-module $(TOP)
	$(SLANG_LINT) -f $(LIST_$*) -f $(MODEL_LIST) --top $(TOP)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	+@$(MAKE) --no-print-directory $(PARALLEL) test-jobs

test-jobs: test-python test-run

# The Verilator builds go first, beside the simulator runs
test-run: scenes
	rm -rf $(BUILD)/test/cov
	+$(RUN_TESTS) --build $(BUILD)/test \
	  --seed $(SEED) --jobs $(JOBS) --timeout 1800 --coverage

test-python:
	$(PYTHON) -m pytest -q dv/model

# ----------------------------------------------------------------------------
# Scenes: stimulus and expected lines of the bit-true model
# ----------------------------------------------------------------------------
SCENES = linear_7m5_points convex_2m5_c1400_45deg phased_2m5_45deg_near \
         linear_7m5_plane_compound phased_2m5_diverging linear_7m5_overrange \
         phased_3m5_accept \
         release_drops_config release_drops_sequence release_drops_busy release_drops_adc \
         release_drops_overrun release_drops_window release_drops_delay release_busy_group \
         release_bursts_mid_1 release_bursts_mid_2 release_bursts_full_1 release_bursts_full_2 \
         release_delay_steps release_last_token release_place_tokens release_interval_scan \
         release_short_lines release_storm_tags release_storm_tags_token release_cause_order \
         release_slot_end linear_7m5_near_multiline phased_2m5_45deg_wide \
         release_gap_count_256 release_gap_count_257 release_window_clamp
MIN_RELEASES = gap_count_256 gap_count_257 window_clamp
SCENE_DIR = build/scenes

ACCURACY_CASE    = $(SCENE_DIR)/accuracy_front/front.txt

RANDOM_SEEDS     = 1 2 3 4 5 6 7 8 12 43 161
RANDOM_MIN_SEEDS = 5 6 7 8 12 86 161
RANDOM_PLANS     = busy_group place_tokens

scenes: $(SCENES:%=$(SCENE_DIR)/%/expect.txt) $(SCENE_DIR)/min_linear_7m5_points/expect.txt \
        $(SCENE_DIR)/min_linear_7m5_near_multiline/expect.txt $(ACCURACY_CASE) \
        $(SCENE_DIR)/min_phased_2m5_45deg_wide/expect.txt \
        $(MIN_RELEASES:%=$(SCENE_DIR)/min_release_%/expect.txt) \
        $(RANDOM_SEEDS:%=$(SCENE_DIR)/random_%/summary.json) \
        $(RANDOM_MIN_SEEDS:%=$(SCENE_DIR)/min_random_%/summary.json) \
        $(RANDOM_PLANS:%=$(SCENE_DIR)/random_plan_%/phase1/expect.txt)

$(SCENE_DIR)/%/expect.txt: dv/tests/cases/%.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_gen.py $< --out $(@D)

$(SCENE_DIR)/release_%/expect.txt: dv/tests/cases/release/%.json dv/tests/cases/release/base.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_gen.py $< --out $(@D)

$(SCENE_DIR)/min_release_%/expect.txt: dv/tests/cases/release/%.json dv/tests/cases/release/base.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_gen.py $< --minimal --out $(@D)

$(SCENE_DIR)/min_linear_7m5_points/expect.txt: dv/tests/cases/linear_7m5_points.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_gen.py $< --minimal --out $(@D)

$(SCENE_DIR)/min_linear_7m5_near_multiline/expect.txt: dv/tests/cases/linear_7m5_near_multiline.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_gen.py $< --minimal --out $(@D)

$(ACCURACY_CASE): dv/tests/cases/accuracy/front.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_accuracy.py $< --out $(@D)

$(SCENE_DIR)/min_phased_2m5_45deg_wide/expect.txt: dv/tests/cases/phased_2m5_45deg_wide.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_gen.py $< --minimal --out $(@D)

$(SCENE_DIR)/random_%/summary.json: $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_random.py --seed $* --out $(@D)

$(SCENE_DIR)/min_random_%/summary.json: $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_random.py --seed $* --minimal --out $(@D)

$(SCENE_DIR)/random_plan_%/phase1/expect.txt: dv/tests/cases/release/%.json dv/tests/cases/release/base.json $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/mbf_random_plan.py $< --out $(SCENE_DIR)/random_plan_$*

# ----------------------------------------------------------------------------
# Elaboration by the synthesis tool's design rules
# ----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(ELAB_CMD) --top $(TOP) $(ELAB_OURS) -f $(LIST_$*)

# ----------------------------------------------------------------------------
# Measurements
# ----------------------------------------------------------------------------
accuracy: $(ACCURACY_CASE)
	$(RUN_TESTS) --build $(BUILD)/accuracy \
	  --seed $(SEED) --only '^delay_accuracy' --jobs $(JOBS)
	@grep -h '^WORST' $(BUILD)/accuracy/*.log | sort -u

# ----------------------------------------------------------------------------
# Throughput, latency and image quality
# ----------------------------------------------------------------------------
IMAGE_SCENES = linear_2m5_points linear_2m5_cyst linear_7m5_points linear_7m5_cyst \
               linear_12m_points linear_12m_cyst phased_2m5_points phased_2m5_45deg_points \
               phased_2m5_cyst convex_2m5_points convex_2m5_cyst
IMAGE_DIR    = $(abspath $(BUILD)/image)
TOP_LIST     = dv/tb/top.f

throughput latency:
	$(RUN_TESTS) --build $(BUILD)/$@ --seed $(SEED) \
	  --only '^top_$@' --jobs $(JOBS); status=$$?; \
	  grep -h '^MEASURE' $(BUILD)/$@/*.sim.log; exit $$status

image: $(addprefix image-,$(IMAGE_SCENES))

image-%:
	@mkdir -p $(IMAGE_DIR)
	cd dv/model && $(PYTHON) mbf_gen.py ../tests/cases/$*.json --out $(IMAGE_DIR)/$*
	$(SIM_CMD) -f $(TOP_LIST) --top mbf_tb_top --seed $(SEED) $(call SIM_RANDOM,$(SEED),$(TOP)) \
	  +TEST=image_dump \
	  +SCENE=$(IMAGE_DIR)/$* > $(IMAGE_DIR)/$*/sim.log 2>&1; status=$$?; \
	  grep -q '^PASS image_dump' $(IMAGE_DIR)/$*/sim.log && test $$status -eq 0 \
	  || { tail -5 $(IMAGE_DIR)/$*/sim.log; exit 1; }
	cd dv/model && $(PYTHON) mbf_image.py $(IMAGE_DIR)/$* $(IMAGE_DIR)/$*/dump.txt

# ----------------------------------------------------------------------------
# Coverage of the RTL by the Verilator runs of the last make test
# ----------------------------------------------------------------------------
coverage:
	$(PYTHON) dv/coverage/report.py --cov-dir $(BUILD)/test/cov --out $(BUILD)/coverage

# The shipped builds at zero count, so untested code still counts; built
# beside the tests
coverage-design:
	+$(PYTHON) dv/coverage/report.py --design-only --out $(BUILD)/coverage

ci-coverage: test-run coverage-design
	$(PYTHON) dv/coverage/report.py --cov-dir $(BUILD)/test/cov --out $(BUILD)/coverage

# ----------------------------------------------------------------------------
# Formal proofs
# ----------------------------------------------------------------------------
FORMAL_JOBS  = $(notdir $(basename $(wildcard dv/formal/*/*.sby)))
FORMAL_TASKS = $(foreach job,$(FORMAL_JOBS),$(addprefix $(job).,$(shell sed -n \
                 '/^\[tasks\]/,/^\[/s/^\([a-z_]*\)$$/\1/p' dv/formal/$(job)/$(job).sby)))

# One target a task, so the tasks of a job run side by side under make -j.
# formal-NAME runs every task of one job.
formal: $(addprefix formal-task-,$(FORMAL_TASKS))

# Each task keeps its status database in a folder of its own, because tasks
# of one job that share a prefix also share that database.
formal-task-%:
	@mkdir -p $(BUILD)/formal/$*
	+cd dv/formal/$(basename $*) && TMPDIR=/tmp sby -f --prefix $(abspath $(BUILD))/formal/$*/$(basename $*) \
	  $(basename $*).sby $(subst .,,$(suffix $*))

formal-%:
	@mkdir -p $(BUILD)/formal
	+cd dv/formal/$* && TMPDIR=/tmp sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults applied to copies of the RTL
# ----------------------------------------------------------------------------
mutants:
	+SIM_CMD="$(SIM_CMD)" SIM_ELAB_CMD="$(SIM_ELAB_CMD)" MUTANT_EQUIV_CMD="$(MUTANT_EQUIV_CMD)" \
	  TMPDIR=/tmp $(PYTHON) dv/mutants/run_mutants.py \
	  --ci --build $(BUILD)/mutants --seed $(SEED) --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Synthesis, outside the per-landing CI
# ----------------------------------------------------------------------------
# The floorplan of the top is written for every run of the whole block, and
# FLOORPLAN=1 synthesizes in it. It is off by default because the run in it
# took 12.9 GB and missed the clock by more than the run without it.
FLOORPLAN     ?=
FLOORPLAN_DEF  = $(BUILD)/floorplan/$(TOP).def

$(FLOORPLAN_DEF): syn/floorplan.py
	@mkdir -p $(@D)
	$(PYTHON) syn/floorplan.py $@

synth synth-min: SYNTH_FLOORPLAN ?= $(if $(FLOORPLAN),$(FLOORPLAN_DEF))

synth: $(FLOORPLAN_DEF)
	$(call SYNTH_MODULE,$(TOP))

# The build without options at full size, into a folder of its own, with
# its options checked in the netlist
SYNTH_MIN_DIR = $(BUILD)/synth-min/$(TOP)

synth-min:
	$(MAKE) --no-print-directory synth SYNTH_LIST=$(RTL_MIN) SYNTH_DIR=$(BUILD)/synth-min
	@$(PYTHON) dv/gate/check_options.py $(SYNTH_MIN_DIR)/$(TOP).v --list $(RTL_MIN) \
	  > $(SYNTH_MIN_DIR)/options.txt; status=$$?; cat $(SYNTH_MIN_DIR)/options.txt; exit $$status

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<module>"; exit 1; }
	$(call SYNTH_MODULE,$(UNIT))

# Latest path of each crossing between units that has budgets of its own, in
# the whole-block netlist of make synth (CROSSINGS_NETLIST names another).
# Each crossing is a name, its starts and its ends, as cells or, where no
# cell matches, as ports.
CROSSINGS_NETLIST ?= $(SYNTH_DIR)/$(TOP)/$(TOP).v
CROSSINGS_DIR      = $(SYNTH_DIR)/crossings
CROSSINGS          = word   u_regs.u_ram.o_seq_lt_rdata*                   u_seq.*                 \
                     alloc  {u_regs.u_ram.o_seq_lt_rdata* u_seq.*}         u_lctx.*                 \
                     swap   {u_regs.u_ram.o_seq_lt_rdata* u_seq.*}         {u_regs.u_bank.active_r* u_regs.u_bank.pending_r* u_regs.u_csr.events_r*} \
                     sample u_dbuf.out_sample_r*                           u_rot.*                  \
                     trigger u_seq.*intake_count_r*                        {u_regs.*pready_r* u_regs.*pslverr_r* u_regs.*commit_r* u_regs.*local_read_r*} \
                     adc    i_adc_valid                                    u_seq.*                  \
                     event  u_delay.o_setup_event*                         u_lctx.*                 \
                     active {u_apod.*current_r* u_apod.*next_r* u_apod.*shadow0_r* u_apod.*shadow1_r*} u_dbuf.* \
                     ready  {u_dbuf.token_r* u_dbuf.match_r* u_dbuf.g_channel*.u_chan.ready_r*} {u_apod.* u_delay.* u_rot.*} \
                     apod_ready u_apod.u_out.ready_r*                          {u_dbuf.* u_delay.* u_rot.*}

synth-crossings:
	@$(call SYNTH_CROSSINGS,$(CROSSINGS_NETLIST),$(CROSSINGS_DIR),$(CROSSINGS))

# ----------------------------------------------------------------------------
# Layout and equivalence of each unit alone, outside the per-landing CI
# ----------------------------------------------------------------------------
CHANNELS ?= $(or $(PNR_CHANNELS_$(UNIT)),$(PNR_FULL_CHANNELS))
PNR_REPORT = $(PYTHON) pnr/report.py

# Without UNIT every unit of units.mk is laid out, PNR_JOBS at a time, each
# with PNR_CORES cores. Every unit runs to its end, and the target fails at
# the end when any unit missed. The errors of the inner make are ignored so
# that every unit runs, so a unit without a passing summary of this run
# counts as failed too.
PNR_JOBS ?= 1

ifdef UNIT
pnr: pnr-unit
else
pnr:
	@rm -f $(PNR_DIR)/failed $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/summary.txt) && mkdir -p $(PNR_DIR)
	-@$(MAKE) --no-print-directory -j$(PNR_JOBS) $(addprefix pnr-each-,$(PNR_UNITS))
	@for unit in $(PNR_UNITS); do                                                 \
	  grep -Eqx 'result +pass' $(PNR_DIR)/$$unit/summary.txt 2>/dev/null ||       \
	    grep -qx $$unit $(PNR_DIR)/failed 2>/dev/null || echo $$unit >> $(PNR_DIR)/failed; \
	done
	@test ! -s $(PNR_DIR)/failed || { echo "pnr failed:" $$(cat $(PNR_DIR)/failed); exit 1; }
endif

# The layout flow's own make is not safe for parallel jobs, so each unit
# runs with one job
pnr-each-%:
	@$(MAKE) -j1 --no-print-directory pnr-unit UNIT=$* > $(PNR_DIR)/$*.log 2>&1 || echo $* >> $(PNR_DIR)/failed
	@echo "pnr $*: $$(grep -m1 '^result' $(PNR_DIR)/$*/summary.txt 2>/dev/null || echo 'no summary')"

# The commit, the state of the tree at the start, and the wall time and peak
# memory of the steps are kept beside the figures of the unit. The peak is
# that of the largest single process. A unit whose steps stop still gets a
# summary that names the miss.
pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit needs UNIT=<module>"; exit 1; }
	rm -rf $(PNR_DIR)/$(UNIT) && mkdir -p $(PNR_DIR)/$(UNIT)
	echo $(CHANNELS) > $(PNR_DIR)/$(UNIT)/channels
	git rev-parse HEAD > $(PNR_DIR)/$(UNIT)/commit
	if git diff --quiet HEAD --; then echo clean; else echo modified; fi > $(PNR_DIR)/$(UNIT)/tree
	/usr/bin/time -f 'wall_s %e\npeak_kb %M' -o $(PNR_DIR)/$(UNIT)/usage.txt \
	  $(MAKE) --no-print-directory pnr-steps UNIT=$(UNIT) CHANNELS=$(CHANNELS); \
	  $(PNR_REPORT) $(PNR_DIR)/$(UNIT) --steps-status $$?

pnr-steps:
	$(call PNR_SYNTH,$(UNIT),$(CHANNELS),$(PNR_KEEP_$(UNIT)))
	$(call PNR_FLOW,$(UNIT),$(PNR_KEEP_$(UNIT)))
	$(call PNR_EQUIV,$(UNIT),$(CHANNELS),$(PNR_KEEP_$(UNIT)))

equiv:
	@test -n "$(UNIT)" || { echo "equiv needs UNIT=<module>"; exit 1; }
	$(call PNR_EQUIV,$(UNIT),$$(cat $(PNR_DIR)/$(UNIT)/channels),$(PNR_KEEP_$(UNIT)))
	$(PNR_REPORT) $(PNR_DIR)/$(UNIT)

# ----------------------------------------------------------------------------
# Gate-level check, outside the per-landing CI
# ----------------------------------------------------------------------------
# Each build of GATE_BUILDS is synthesized at its channel count, then each
# test of GATE_TESTS is recorded at the ports of the RTL and of its kept
# units and replayed into the netlist from unknown values by the simulators
# of the build. Every step of every build runs, and any miss fails.
gate:
	@rm -rf $(GATE_DIR) && mkdir -p $(GATE_DIR)
	@failed=""; start=$$(date +%s); summary=$(GATE_DIR)/summary.txt; \
	for build in $(GATE_BUILDS); do \
	  $(MAKE) --no-print-directory gate-build GATE_BUILD=$$build || failed="$$failed $$build"; \
	done; \
	printf '%-28s %s\n' commit "$$(git describe --always --dirty 2>/dev/null || echo unknown)" > $$summary; \
	for build in $(GATE_BUILDS); do \
	  echo "== $$build" >> $$summary; \
	  if [ -s $(GATE_DIR)/$$build/summary.txt ]; then \
	    cat $(GATE_DIR)/$$build/summary.txt >> $$summary; \
	  else \
	    echo "no summary" >> $$summary; failed="$$failed $${build}_summary"; \
	  fi; \
	done; \
	peak=$$(sed -n 's/^[a-z_0-9]* *[0-9]* s, \([0-9]*\) MB$$/\1/p' $$summary | sort -n | tail -n 1); \
	printf '%-28s %s\n' wall_s $$(( $$(date +%s) - start )) largest_step_mb "$${peak:-none}" >> $$summary; \
	if [ -n "$$failed" ]; then echo "gate failed:$$failed" >> $$summary; else echo "gate passed" >> $$summary; fi; \
	cat $$summary; \
	test -z "$$failed"

# Replays of one build, for gate-build and gate-replay; needs summary and
# failed in the shell
define GATE_REPLAY
if [ -z "$$failed" ]; then \
  for simulator in $(GATE_SIMULATORS_$(GATE_BUILD)); do \
    case $$simulator in \
      icarus) \
        mkdir -p $(GATE_BUILD_DIR)/icarus; \
        [ -n "$(GATE_KEEP)" ] || { echo "no units for Icarus Verilog"; failed="$$failed icarus"; }; \
        for unit in $(GATE_ICARUS_ITEMS); do \
          while [ $$(ls $(GATE_BUILD_DIR)/icarus | grep -c '\.running$$') -ge $(GATE_ICARUS_JOBS) ]; do \
            sleep 5; \
          done; \
          touch $(GATE_BUILD_DIR)/icarus/$$unit.running; \
          ( unit_failed=""; \
            if ! { $(call GATE_ICARUS_BUILD,$$unit); }; then \
              grep -v ifnone $(GATE_BUILD_DIR)/icarus/$$unit.build.log | tail -n 20; \
              unit_failed="$$unit_failed icarus_build_$$unit"; \
            fi; \
            printf '%-28s %s\n' icarus_build_$$unit "$$($(call GATE_PEAK,$(GATE_BUILD_DIR)/icarus/$$unit.build.log))" \
              > $(GATE_BUILD_DIR)/icarus/$$unit.summary; \
            tests="$(GATE_ICARUS_TESTS)"; \
            case " $(GATE_ICARUS_ALL_TESTS) " in *" $$unit "*) tests="$(GATE_TESTS)";; esac; \
            for test in $$tests; do \
              [ -f $(GATE_BUILD_DIR)/icarus/$$unit.vvp ] || { unit_failed="$$unit_failed icarus_$${unit}_$$test"; continue; }; \
              $(call GATE_ICARUS_RUN,$$unit,$$test); status=$$?; \
              log=$(GATE_BUILD_DIR)/icarus/$$unit.$$test.log; \
              if [ $$status -ne 0 ] || ! $(call GATE_JUDGE,$$log,PASS gate-level replay); then \
                unit_failed="$$unit_failed icarus_$${unit}_$$test"; \
              fi; \
              printf '%-28s %s\n' icarus_$${unit}_$$test "$$($(call GATE_PEAK,$$log))" \
                >> $(GATE_BUILD_DIR)/icarus/$$unit.summary; \
            done; \
            rm -f $(GATE_BUILD_DIR)/icarus/$$unit.vvp; \
            echo "$$unit_failed" > $(GATE_BUILD_DIR)/icarus/$$unit.failed; \
            rm -f $(GATE_BUILD_DIR)/icarus/$$unit.running ) & \
        done; \
        wait; \
        for unit in $(GATE_ICARUS_ITEMS); do \
          cat $(GATE_BUILD_DIR)/icarus/$$unit.summary >> $$summary 2>/dev/null; \
          if [ -f $(GATE_BUILD_DIR)/icarus/$$unit.failed ]; then \
            failed="$$failed$$(cat $(GATE_BUILD_DIR)/icarus/$$unit.failed)"; \
          else \
            failed="$$failed icarus_$$unit"; \
          fi; \
        done;; \
      sim) \
        $(GATE_SIM_BUILD); \
        for test in $(GATE_TESTS); do \
          $(call GATE_SIM_RUN,$$test); status=$$?; \
          log=$(GATE_BUILD_DIR)/sim/$$test.log; \
          if [ $$status -ne 0 ] || ! $(call GATE_JUDGE,$$log,PASS gate-level replay); then \
            failed="$$failed sim_$$test"; \
          fi; \
          printf '%-28s %s\n' sim_$$test "$$($(call GATE_PEAK,$$log))" >> $$summary; \
        done;; \
      *) \
        echo "unknown simulator $$simulator"; failed="$$failed $$simulator";; \
    esac; \
  done; \
fi; \
for log in $(foreach simulator,$(GATE_SIMULATORS_$(GATE_BUILD)),$(GATE_BUILD_DIR)/$(simulator)/*.log); do \
  [ -f $$log ] && grep -q 'cycles replayed' $$log || continue; \
  line=$$(grep -h '^[0-9]* cycles replayed' $$log) && \
    printf '%-28s %s\n' "$$(basename $$(dirname $$log))/$$(basename $$log .log)" "$$line" >> $$summary; \
done
endef

gate-build:
	@test -n "$(GATE_LIST_$(GATE_BUILD))" || { echo "gate-build needs GATE_BUILD=<one of $(GATE_BUILDS)>"; exit 1; }
	@rm -rf $(GATE_BUILD_DIR) && mkdir -p $(GATE_BUILD_DIR)
	@summary=$(GATE_BUILD_DIR)/summary.txt; failed=""; \
	printf '%-28s %s\n' list $(GATE_LIST_$(GATE_BUILD)) channels $(GATE_CHANNELS_$(GATE_BUILD)) > $$summary; \
	if $(GATE_SYNTH) && test -s $(GATE_NETLIST); then \
	  sed -n 's/^\(cells\|registers\) */\1 /p' $(GATE_BUILD_DIR)/synth/summary.txt | \
	    while read name value; do printf '%-28s %s\n' $$name $$value; done >> $$summary; \
	else \
	  tail -n 20 $(GATE_BUILD_DIR)/synth/synth.log; failed="synthesis"; \
	fi; \
	printf '%-28s %s\n' synthesis "$$($(call GATE_PEAK,$(GATE_BUILD_DIR)/synth/synth.log))" >> $$summary; \
	if [ -z "$$failed" ]; then \
	  if $(GATE_OPTION_CHECK); then \
	    sed 's/^/    /' $(GATE_BUILD_DIR)/synth/options.txt >> $$summary; \
	  else \
	    cat $(GATE_BUILD_DIR)/synth/options.txt; failed="options"; \
	  fi; \
	fi; \
	if [ -z "$$failed" ] && [ -n "$(GATE_KEEP)" ]; then \
	  if $(GATE_UNIT_BENCH); then \
	    sed 's/^/    /' $(GATE_BUILD_DIR)/synth/units.txt >> $$summary; \
	  else \
	    cat $(GATE_BUILD_DIR)/synth/units.txt; failed="unit_benches"; \
	  fi; \
	fi; \
	for test in $(GATE_TESTS); do \
	  $(call GATE_RECORD,$$test); status=$$?; \
	  log=$(GATE_BUILD_DIR)/vectors/$$test/record.log; \
	  if [ $$status -ne 0 ] || ! $(call GATE_JUDGE,$$log,PASS $$test) || \
	     ! test -s $(GATE_BUILD_DIR)/vectors/$$test/count.hex; then \
	    failed="$$failed record_$$test"; \
	  fi; \
	  printf '%-28s %s\n' record_$$test "$$($(call GATE_PEAK,$$log))" >> $$summary; \
	done; \
	$(GATE_REPLAY); \
	test -z "$$failed" || { echo "gate-build $(GATE_BUILD) failed:$$failed" | tee -a $$summary; exit 1; }

# Replays alone, on the netlist and recordings of an earlier gate-build. The
# results of simulators left out of GATE_SIMULATORS_<build> are kept.
gate-replay:
	@test -s $(GATE_NETLIST) || { echo "gate-replay needs the netlist of make gate-build GATE_BUILD=$(GATE_BUILD)"; exit 1; }
	@summary=$(GATE_BUILD_DIR)/summary.txt; failed=""; \
	for simulator in $(GATE_SIMULATORS_$(GATE_BUILD)); do \
	  rm -rf $(GATE_BUILD_DIR)/$$simulator; sed -i "/^$$simulator/d" $$summary; \
	done; \
	sed -i '/^\(gate-build\|gate-replay\)/d' $$summary; \
	$(GATE_REPLAY); \
	test -z "$$failed" || { echo "gate-replay $(GATE_BUILD) failed:$$failed" | tee -a $$summary; exit 1; }

tool-versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
