+incdir+dv/tb
dv/tb/jj_tb_pkg.sv
dv/tb/jj_tb_link_end.sv
dv/tb/tb_jj_link.sv
