rtl/tim/jj_phase_out.sv
rtl/tim/jj_timing.sv
