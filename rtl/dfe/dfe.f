rtl/dfe/jj_dfe_pair.sv
rtl/dfe/jj_tail_dfe.sv
