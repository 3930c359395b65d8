# ring pointers and record order of the dma, two carriers, four slots, response queue of four.
# unbounded: k-induction at depth 4 with the helper invariants of the wrapper
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top nzc_dma_ring_fv nzc_pkg.sv nzc_dma_pkg.sv nzc_dma_alloc.sv nzc_dma_track.sv nzc_dma_ring_sva.sv nzc_dma_ring_fv.sv
hierarchy -top nzc_dma_ring_fv
proc
flatten
opt_clean
prep -top nzc_dma_ring_fv

[files]
../rtl/nzc_pkg.sv
../rtl/dma/nzc_dma_pkg.sv
../rtl/dma/nzc_dma_alloc.sv
../rtl/dma/nzc_dma_track.sv
../rtl/sva/nzc_dma_ring_sva.sv
nzc_dma_ring_fv.sv
