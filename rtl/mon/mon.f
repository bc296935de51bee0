rtl/mon/jj_err_est.sv
rtl/mon/jj_impulse.sv
rtl/mon/jj_prop_detect.sv
rtl/mon/jj_monitor.sv
