# Compounding accumulator with every weight one, lines of at most four
# decimated samples, groups of two or three places and every tag used once,
# bounded checks from reset
#   sum    beats of lines outside a group and of closing items leave four
#          cycles later with their markers, members leave only the drop token
#          of a broken group, lines outside a group pass unchanged, the
#          closing line carries the clamped sum of its members or zero, and
#          the read of a member's sample is never displaced, to 10 cycles
#   owned  the banks are written only for the samples of the open group or
#          in the write-back slot of a group item's beat, to 10 cycles

[tasks]
sum
owned

[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top mbf_comp_formal mbf_pkg.sv mbf_sram_1p_model.sv RM_IHPSG13_1P_2048x64_c2_bm_bist.sv mbf_ram_sp.sv mbf_comp.sv mbf_comp_shadow.sv mbf_comp_formal.sv
prep -top mbf_comp_formal
sum: chformal -assert -remove n:*a_bank_owned*
owned: chformal -assert -remove t:$check n:*a_bank_owned* %d

[files]
../../../rtl/mbf_pkg.sv
../../../rtl/mbf_ram_sp.sv
../../../rtl/mbf_comp.sv
../../models/mbf_sram_1p_model.sv
../../models/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
mbf_comp_shadow.sv
mbf_comp_formal.sv
