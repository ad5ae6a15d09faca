# Line context store, unbounded proofs, one task per property group
#   own     exclusive ownership, nothing lost or duplicated, no event, settings
#           write or release on a free tag (property-directed reachability)
#   status  status of a tag, first drop cause stands (k-induction, k = 2)
#   ctx     context of a tag, BUSY run of the newest tag (k-induction, k = 4)
#   cfg     settings of a tag (property-directed reachability on the model
#           after ABC's register correspondence and rewriting)
# The ownership properties are part of every group.
# The harness takes the parameters that mbf_top gives the store: seven event
# sources and two release sources.

[tasks]
own
status
ctx
cfg

[options]
mode prove
status: depth 2
ctx: depth 4

[engines]
own: abc pdr
status: smtbmc bitwuzla
ctx: smtbmc yices
cfg: abc scorr; dc2; pdr

[script]
own: read_slang -D SYNTHESIS -G GROUP=1 --top mbf_lctx_formal mbf_pkg.sv mbf_lctx.sv mbf_lctx_shadow.sv mbf_lctx_formal.sv
status: read_slang -D SYNTHESIS -G GROUP=2 --top mbf_lctx_formal mbf_pkg.sv mbf_lctx.sv mbf_lctx_shadow.sv mbf_lctx_formal.sv
ctx: read_slang -D SYNTHESIS -G GROUP=3 --top mbf_lctx_formal mbf_pkg.sv mbf_lctx.sv mbf_lctx_shadow.sv mbf_lctx_formal.sv
cfg: read_slang -D SYNTHESIS -G GROUP=4 --top mbf_lctx_formal mbf_pkg.sv mbf_lctx.sv mbf_lctx_shadow.sv mbf_lctx_formal.sv
prep -top mbf_lctx_formal

[files]
../../../rtl/mbf_pkg.sv
../../../rtl/mbf_lctx.sv
mbf_lctx_shadow.sv
mbf_lctx_formal.sv
