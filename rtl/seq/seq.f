rtl/seq/jj_seq_bin.sv
rtl/seq/jj_seq_ovl.sv
rtl/seq/jj_seq_farend.sv
rtl/seq/jj_seq_search.sv
rtl/seq/jj_seq.sv
rtl/seq/jj_preset_load.sv
