rtl/mon/jj_err_est.sv
