# ============================================================================
# tools.mk : commands of the simulation, synthesis and layout tools
# ============================================================================

# Simulator: compiles and runs in one call, exits 1 on $error or a failed
# assertion
SIM_CMD      ?= poppy sim

# Random start state of the design under test, drawn from the seed:
# $(call SIM_RANDOM,SEED,MODULES). Every module needs its own option, because
# a module that the simulator does not find is passed over without a message.
SIM_RANDOM_SEED   = --two-state=random:$(1)
SIM_RANDOM_MODULE = --two-state-module $(1)
SIM_RANDOM        = $(call SIM_RANDOM_SEED,$(1)) $(foreach m,$(2),$(call SIM_RANDOM_MODULE,$(m)))

# Elaboration only, so a mutant that does not build is not counted as killed
SIM_ELAB_CMD ?= poppy elab

# Synthesis tool: design-rule lint for the elab target
ELAB_CMD     ?= gatesyn lint --rules chip --no-latches
ELAB_OURS     = $(foreach f,$(MODEL_FILES),--ours $(f))

# Synthesis, layout and equivalence, used by synth and pnr
SYNTH_CMD    ?= gatesyn
PNR_EXE      ?= /usr/local/bin/laypnr
EQUIV_CMD    ?= eqcheck

TOOL_VERSIONS = poppy --version; gatesyn --version | head -1; eqcheck --version | head -1
