[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS jj_pkg.sv jj_preset_pkg.sv jj_shadow_regs.sv jj_commit_formal.sv --top jj_commit_formal
prep -top jj_commit_formal

[files]
../../../rtl/pkg/jj_pkg.sv
../../../rtl/pkg/jj_preset_pkg.sv
../../../rtl/reg/jj_shadow_regs.sv
jj_commit_formal.sv
