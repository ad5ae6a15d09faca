# ============================================================================
# units.mk : units laid out by make pnr and their channel counts
# ============================================================================

# Small units first. The per-lane units are laid out at a reduced channel
# count that keeps each lane whole; the others at the full 64 channels.
# mbf_reset keeps its defaults of one unit copy and one port copy, because
# mbf_top sets both counts from its own options and every copy is the same
# register from i_rst_n to its own output.
PNR_UNITS              = mbf_reset mbf_tap_delay mbf_rot_lane mbf_seq mbf_lctx   \
                         mbf_comp mbf_dma mbf_sum mbf_regs mbf_dbuf mbf_rot    \
                         mbf_cond mbf_delay mbf_apod mbf_bfilt

PNR_FULL_CHANNELS      = 64
PNR_CHANNELS_mbf_dbuf  = 8
PNR_CHANNELS_mbf_rot   = 2
PNR_CHANNELS_mbf_delay = 4
PNR_CHANNELS_mbf_apod  = 16

# Modules kept apart through synthesis and layout. The routed netlist of such
# a unit is proved in parts: each kept module once, from its own definition,
# and the rest of the unit with the kept modules as black boxes whose pins
# are compared. The lanes of mbf_rot hold the multipliers and CORDIC stages
# on which the proof of the flat unit ran out of time, and the acceptance
# unit of mbf_apod the piece products of its edge slopes and offsets. The
# reciprocal is kept with it for its Newton products. The FIR of mbf_bfilt
# holds the unit's 128 multipliers and their adder tree.
PNR_KEEP_mbf_rot       = mbf_rot_lane
PNR_KEEP_mbf_apod      = mbf_apod_accept mbf_apod_recip
PNR_KEEP_mbf_bfilt     = mbf_fir
