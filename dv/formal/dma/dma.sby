# Output DMA at a 32-word FIFO, four line records and lines of at most 128
# samples, unbounded proofs by k-induction (k = 4 for the line properties,
# k = 2 for the outstanding count)
#   order        one final descriptor per line, in line order, after the
#                line's last sample and after every data burst of the line
#                has been answered, a BUSY descriptor right after it
#   seq          descriptor sequence numbers of the in-progress, final and
#                BUSY descriptors follow the line order
#   data         one in-progress descriptor per data line, no data burst
#                before it is answered without error, none after an error
#                response on the line
#   outstanding  never more than eight writes outstanding
# Each line group also proves the induction helpers that tie the records,
# cursors and response queue to the model.

[tasks]
order
seq
data
outstanding

[options]
mode prove
depth 2
order: depth 4
data: depth 4
seq: depth 4

[engines]
smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -G GROUP=1 --top mbf_dma_formal mbf_pkg.sv mbf_dma_pkg.sv mbf_ram_tp.sv mbf_dma_pack.sv mbf_dma_issue.sv mbf_dma_resp.sv mbf_dma_wchan.sv mbf_dma.sv mbf_dma_shadow.sv mbf_dma_formal.sv
seq: read_slang -D SYNTHESIS -G GROUP=2 --top mbf_dma_formal mbf_pkg.sv mbf_dma_pkg.sv mbf_ram_tp.sv mbf_dma_pack.sv mbf_dma_issue.sv mbf_dma_resp.sv mbf_dma_wchan.sv mbf_dma.sv mbf_dma_shadow.sv mbf_dma_formal.sv
data: read_slang -D SYNTHESIS -G GROUP=3 --top mbf_dma_formal mbf_pkg.sv mbf_dma_pkg.sv mbf_ram_tp.sv mbf_dma_pack.sv mbf_dma_issue.sv mbf_dma_resp.sv mbf_dma_wchan.sv mbf_dma.sv mbf_dma_shadow.sv mbf_dma_formal.sv
outstanding: read_slang -D SYNTHESIS -G GROUP=4 --top mbf_dma_formal mbf_pkg.sv mbf_dma_pkg.sv mbf_ram_tp.sv mbf_dma_pack.sv mbf_dma_issue.sv mbf_dma_resp.sv mbf_dma_wchan.sv mbf_dma.sv mbf_dma_shadow.sv mbf_dma_formal.sv
prep -top mbf_dma_formal

[files]
../../../rtl/mbf_pkg.sv
../../../rtl/mbf_dma_pkg.sv
../../../rtl/mbf_ram_tp.sv
../../../rtl/mbf_dma_pack.sv
../../../rtl/mbf_dma_issue.sv
../../../rtl/mbf_dma_resp.sv
../../../rtl/mbf_dma_wchan.sv
../../../rtl/mbf_dma.sv
mbf_dma_shadow.sv
mbf_dma_formal.sv
