# ============================================================================
# mutants.mk : equivalence checker of the mutant proofs
# ============================================================================

# Synthesis of the mutant against a reference of the unchanged RTL, at the
# slow corner with the SRAM macros as boxes
MUTANT_EQUIV_LIBS = $(SYNTH_CELL_LIB) $(SYNTH_MACRO_LIBS)
MUTANT_EQUIV_CMD  = tools/mutant_equiv.sh $(foreach lib,$(MUTANT_EQUIV_LIBS),--lib $(lib))
