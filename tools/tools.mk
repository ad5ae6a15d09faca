# ============================================================================
# tools.mk : commands of the simulation, synthesis and layout tools
# ============================================================================

# Simulator: compiles and runs in one call, exits 1 on $error or a failed
# assertion
SIM_CMD      ?= poppy sim
SIM_RANDOM    = --two-state=random:$(SEED) --two-state-module mbf_top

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
