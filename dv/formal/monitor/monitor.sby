[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS jj_pkg.sv jj_impulse.sv jj_impulse_formal.sv --top jj_impulse_formal
prep -top jj_impulse_formal

[files]
../../../rtl/pkg/jj_pkg.sv
../../../rtl/mon/jj_impulse.sv
jj_impulse_formal.sv
