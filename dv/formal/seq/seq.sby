# Sequencer intake and firing queue
#   order   firing order, sequence numbers, nothing lost or duplicated, BUSY
#           runs of lines, of the sequencer and of run items, undecided
#           triggers, decision and queue progress bounds, any stimulus,
#           unbounded by k-induction (k = 4)
#   burst   every trigger decided with triggers in any cycle, under the
#           interface rules on table writes, walk writes and free tags and
#           without line setup reads, bounded at 8 cycles from reset (the
#           intake can be full at a trigger 15 cycles after reset)
#   drained the burst property where WALK_POS and FRAME_LEN change only while
#           no trigger waits, unbounded by k-induction (k = 2)
#   spaced  triggers two or more cycles apart under the burst task's rules and
#           a register bus that ends a transfer at most every second cycle,
#           with WALK_POS and FRAME_LEN written while triggers wait: fewer
#           than three triggers wait at each trigger, so every trigger is
#           decided, together with every other property of the harness and
#           the lemmas of the spaced rules, unbounded by k-induction (k = 6)

[tasks]
order
burst
drained
spaced

[options]
order: mode prove
order: depth 4
burst: mode bmc
burst: depth 8
drained: mode prove
drained: depth 2
spaced: mode prove
spaced: depth 6

[engines]
order: smtbmc bitwuzla
burst: smtbmc bitwuzla
drained: smtbmc bitwuzla
spaced: smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS --top mbf_seq_formal mbf_pkg.sv mbf_seq_pkg.sv mbf_seq_intake.sv mbf_seq_walk.sv mbf_seq_decide.sv mbf_seq_queue.sv mbf_seq.sv mbf_seq_shadow.sv mbf_seq_formal.sv
burst: read_slang -D SYNTHESIS -G LOSSLESS=1 --top mbf_seq_formal mbf_pkg.sv mbf_seq_pkg.sv mbf_seq_intake.sv mbf_seq_walk.sv mbf_seq_decide.sv mbf_seq_queue.sv mbf_seq.sv mbf_seq_shadow.sv mbf_seq_formal.sv
drained: read_slang -D SYNTHESIS -G LOSSLESS=1 -G DRAINED_WRITES=1 --top mbf_seq_formal mbf_pkg.sv mbf_seq_pkg.sv mbf_seq_intake.sv mbf_seq_walk.sv mbf_seq_decide.sv mbf_seq_queue.sv mbf_seq.sv mbf_seq_shadow.sv mbf_seq_formal.sv
spaced: read_slang -D SYNTHESIS -G LOSSLESS=1 -G SPACED=1 --top mbf_seq_formal mbf_pkg.sv mbf_seq_pkg.sv mbf_seq_intake.sv mbf_seq_walk.sv mbf_seq_decide.sv mbf_seq_queue.sv mbf_seq.sv mbf_seq_shadow.sv mbf_seq_formal.sv
prep -top mbf_seq_formal

[files]
../../../rtl/mbf_pkg.sv
../../../rtl/mbf_seq_pkg.sv
../../../rtl/mbf_seq_intake.sv
../../../rtl/mbf_seq_walk.sv
../../../rtl/mbf_seq_decide.sv
../../../rtl/mbf_seq_queue.sv
../../../rtl/mbf_seq.sv
mbf_seq_shadow.sv
mbf_seq_formal.sv
