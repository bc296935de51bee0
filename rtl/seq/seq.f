rtl/seq/jj_seq.sv
