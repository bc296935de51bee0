rtl/tim/jj_phase_out.sv
