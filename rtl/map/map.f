rtl/map/jj_pair_map.sv
rtl/map/jj_ref_gen.sv
