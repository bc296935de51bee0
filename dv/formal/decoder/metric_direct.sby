[tasks]
edge_small
reach_small
edge_full
reach_full

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
edge_small: read_slang -G VARIANT=0 -G FULL_WIDTH=0 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_metric.sv jj_dec_select.sv jj_dec_metric_formal.sv --top jj_dec_metric_formal
reach_small: read_slang -G VARIANT=1 -G FULL_WIDTH=0 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_metric.sv jj_dec_select.sv jj_dec_metric_formal.sv --top jj_dec_metric_formal
edge_full: read_slang -G VARIANT=0 -G FULL_WIDTH=1 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_metric.sv jj_dec_select.sv jj_dec_metric_formal.sv --top jj_dec_metric_formal
reach_full: read_slang -G VARIANT=1 -G FULL_WIDTH=1 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_metric.sv jj_dec_select.sv jj_dec_metric_formal.sv --top jj_dec_metric_formal
prep -top jj_dec_metric_formal

[files]
../../../rtl/pkg/jj_pkg.sv
../../../rtl/pkg/jj_trellis_pkg.sv
jj_dec_formal_cfg.sv
../../../rtl/dec/jj_dec_metric.sv
../../../rtl/dec/jj_dec_select.sv
jj_dec_metric_formal.sv
