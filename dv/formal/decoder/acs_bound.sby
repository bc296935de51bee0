[tasks]
edge_bounds edge
reach_bounds reach
edge_survivors edge
reach_survivors reach
edge_bounds_tiny edge
reach_bounds_tiny reach

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
edge_bounds: read_slang -G VARIANT=0 -G DEPTH=3 -G BOUNDS=1 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_select.sv jj_dec_acs.sv jj_dec_acs_formal.sv --top jj_dec_acs_formal
edge_bounds_tiny: read_slang -G VARIANT=0 -G DEPTH=3 -G BOUNDS=1 -G ERROR_W=1 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_select.sv jj_dec_acs.sv jj_dec_acs_formal.sv --top jj_dec_acs_formal
edge_survivors: read_slang -G VARIANT=0 -G DEPTH=3 -G BOUNDS=0 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_select.sv jj_dec_acs.sv jj_dec_acs_formal.sv --top jj_dec_acs_formal
reach_bounds: read_slang -G VARIANT=1 -G DEPTH=3 -G BOUNDS=1 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_select.sv jj_dec_acs.sv jj_dec_acs_formal.sv --top jj_dec_acs_formal
reach_bounds_tiny: read_slang -G VARIANT=1 -G DEPTH=3 -G BOUNDS=1 -G ERROR_W=1 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_select.sv jj_dec_acs.sv jj_dec_acs_formal.sv --top jj_dec_acs_formal
reach_survivors: read_slang -G VARIANT=1 -G DEPTH=3 -G BOUNDS=0 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_select.sv jj_dec_acs.sv jj_dec_acs_formal.sv --top jj_dec_acs_formal
prep -top jj_dec_acs_formal
flatten
cutpoint w:u_acs.branch_metric

[files]
../../../rtl/pkg/jj_pkg.sv
../../../rtl/pkg/jj_trellis_pkg.sv
jj_dec_formal_cfg.sv
../../../rtl/dec/jj_dec_select.sv
../../../rtl/dec/jj_dec_acs.sv
jj_dec_acs_formal.sv
