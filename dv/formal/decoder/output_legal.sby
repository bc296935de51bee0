[tasks]
small
full

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
small: read_slang -G FULL_WIDTH=0 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_output.sv jj_dec_output_formal.sv --top jj_dec_output_formal
full: read_slang -G FULL_WIDTH=1 jj_pkg.sv jj_trellis_pkg.sv jj_dec_formal_cfg.sv jj_dec_output.sv jj_dec_output_formal.sv --top jj_dec_output_formal
prep -top jj_dec_output_formal

[files]
../../../rtl/pkg/jj_pkg.sv
../../../rtl/pkg/jj_trellis_pkg.sv
jj_dec_formal_cfg.sv
../../../rtl/dec/jj_dec_output.sv
jj_dec_output_formal.sv
