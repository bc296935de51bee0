rtl/map/jj_pair_map.sv
