rtl/adapt/jj_adapt.sv
