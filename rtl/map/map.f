rtl/map/jj_pair_map.sv
rtl/map/jj_ref_gen.sv
rtl/map/jj_deskew_corr.sv
rtl/map/jj_deskew_lock.sv
rtl/map/jj_deskew.sv
