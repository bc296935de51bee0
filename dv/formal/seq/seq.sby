[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 70
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS jj_pkg.sv jj_preset_pkg.sv jj_event_count.sv jj_window_count.sv jj_seq_bin.sv jj_seq_ovl.sv jj_seq_farend.sv jj_seq_search.sv jj_seq.sv jj_seq_formal.sv --top jj_seq_formal
prep -top jj_seq_formal

[files]
../../../rtl/pkg/jj_pkg.sv
../../../rtl/pkg/jj_preset_pkg.sv
../../../rtl/wrap/jj_event_count.sv
../../../rtl/wrap/jj_window_count.sv
../../../rtl/seq/jj_seq_bin.sv
../../../rtl/seq/jj_seq_ovl.sv
../../../rtl/seq/jj_seq_farend.sv
../../../rtl/seq/jj_seq_search.sv
../../../rtl/seq/jj_seq.sv
jj_seq_formal.sv
