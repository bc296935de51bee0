[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS jj_pkg.sv jj_event_count.sv jj_window_count.sv jj_err_est.sv jj_impulse.sv jj_prop_detect.sv jj_monitor.sv jj_impulse_formal.sv jj_bad_window_formal.sv jj_monitor_formal.sv --top jj_monitor_formal
prep -top jj_monitor_formal

[files]
../../../rtl/pkg/jj_pkg.sv
../../../rtl/wrap/jj_event_count.sv
../../../rtl/wrap/jj_window_count.sv
../../../rtl/mon/jj_err_est.sv
../../../rtl/mon/jj_impulse.sv
../../../rtl/mon/jj_prop_detect.sv
../../../rtl/mon/jj_monitor.sv
jj_impulse_formal.sv
jj_bad_window_formal.sv
jj_monitor_formal.sv
