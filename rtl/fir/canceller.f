rtl/fir/jj_sym_fir.sv
rtl/fir/jj_tx_line.sv
rtl/fir/jj_rep_out.sv
rtl/fir/jj_can_coef.sv
rtl/fir/jj_echo.sv
rtl/fir/jj_next.sv
rtl/fir/jj_canceller.sv
