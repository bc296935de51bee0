+incdir+dv/tb
dv/tb/jj_tb_pkg.sv
dv/tb/jj_tb_apb_check.sv
dv/tb/tb_jj_dsp.sv
