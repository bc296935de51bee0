rtl/fir/jj_ffe.sv
rtl/fir/jj_slicer_gain.sv
rtl/fir/jj_ffe_sum.sv
