# =============================================================================
# align_fifo.sby
# Alignment FIFO order and count proof
# =============================================================================

[tasks]
prove_d4 prove depth4
prove_d3 prove depth3
prove_d8 prove depth8
cover_d4 cover depth4

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc

[script]
depth4: read_slang -D SYNTHESIS jj_align_fifo.sv fv_align_fifo.sv --top fv_align_fifo -G Depth=4 -G DataW=2
depth8: read_slang -D SYNTHESIS jj_align_fifo.sv fv_align_fifo.sv --top fv_align_fifo -G Depth=8 -G DataW=2
depth3: read_slang -D SYNTHESIS jj_align_fifo.sv fv_align_fifo.sv --top fv_align_fifo -G Depth=3 -G DataW=2
prep -top fv_align_fifo

[files]
../../../rtl/wrap/jj_align_fifo.sv
fv_align_fifo.sv
