# Sequencer intake and firing queue
#   order   firing order, sequence numbers, nothing lost or duplicated, BUSY
#           runs of lines, of the sequencer and of run items, undecided
#           triggers, decision and queue progress bounds, any stimulus,
#           unbounded by k-induction (k = 4)
#   burst   every trigger decided with triggers in any cycle, under the
#           interface rules on table writes, walk writes and free tags and
#           without line setup reads, bounded at 8 cycles from reset

[tasks]
order
burst

[options]
order: mode prove
order: depth 4
burst: mode bmc
burst: depth 8

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS --top mbf_seq_formal mbf_pkg.sv mbf_seq.sv mbf_seq_shadow.sv mbf_seq_formal.sv
burst: read_slang -D SYNTHESIS -G LOSSLESS=1 --top mbf_seq_formal mbf_pkg.sv mbf_seq.sv mbf_seq_shadow.sv mbf_seq_formal.sv
prep -top mbf_seq_formal

[files]
../../../rtl/mbf_pkg.sv
../../../rtl/mbf_seq.sv
mbf_seq_shadow.sv
mbf_seq_formal.sv
