rtl/dec/jj_dec_metric.sv
rtl/dec/jj_dec_select.sv
rtl/dec/jj_dec_acs.sv
rtl/dec/jj_dec_output.sv
rtl/dec/jj_decoder.sv
