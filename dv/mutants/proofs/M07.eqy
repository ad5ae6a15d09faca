# ============================================================================
# M07.eqy : line context store against mutant M07, at the ports
# ============================================================================

# golden.f and candidate.f are written beside this file by the mutant runner
[gold]
read_slang -f golden.f --top mbf_lctx_view
prep -top mbf_lctx_view
memory_map

[gate]
read_slang -f candidate.f --top mbf_lctx_view
prep -top mbf_lctx_view
memory_map

# The stored contexts differ in free tags, so only the view's outputs and the
# tag state are matched
[match *]
gold-nomatch stored_ctx
gold-nomatch u_lctx.o_line_ctx
gold-nomatch u_lctx.ctx_r

# One partition, so that the induction sees the tag state of both sides
[collect *]
group *

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
