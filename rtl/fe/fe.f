rtl/fe/jj_dc_restore.sv
rtl/fe/jj_overload.sv
rtl/fe/jj_agc.sv
rtl/fe/jj_frontend.sv
