# =============================================================================
# lane.sby
# Update lane saturation proof at four-bit coefficients
# =============================================================================

[tasks]
signed_leak signed_with_leak
signed_noleak
shifted_leak shifted_with_leak
shifted_noleak
unsigned_leak unsigned_with_leak
unsigned_noleak
cover_signed cover signed_with_leak
cover_unsigned cover unsigned_with_leak

[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 1

[engines]
smtbmc yices

# Four used bits and two guard bits stand for the FFE (signed_*), the tail DFE
# (shifted_leak), the cancellers without guard bits or leak (shifted_noleak) and
# the slicer gain on the target sign (unsigned_*).
[script]
signed_with_leak: read_slang -D SYNTHESIS jj_pkg.sv jj_update_lane.sv fv_update_lane.sv --top fv_update_lane -G CoefW=4 -G GuardW=2 -G RegW=3 -G PreShift=0 -G Unsigned=0 -G Negate=1 -G Leak=1
signed_noleak: read_slang -D SYNTHESIS jj_pkg.sv jj_update_lane.sv fv_update_lane.sv --top fv_update_lane -G CoefW=4 -G GuardW=2 -G RegW=3 -G PreShift=0 -G Unsigned=0 -G Negate=1 -G Leak=0
shifted_with_leak: read_slang -D SYNTHESIS jj_pkg.sv jj_update_lane.sv fv_update_lane.sv --top fv_update_lane -G CoefW=4 -G GuardW=2 -G RegW=3 -G PreShift=2 -G Unsigned=0 -G Negate=0 -G Leak=1
shifted_noleak: read_slang -D SYNTHESIS jj_pkg.sv jj_update_lane.sv fv_update_lane.sv --top fv_update_lane -G CoefW=4 -G GuardW=0 -G RegW=3 -G PreShift=2 -G Unsigned=0 -G Negate=0 -G Leak=0
unsigned_with_leak: read_slang -D SYNTHESIS jj_pkg.sv jj_update_lane.sv fv_update_lane.sv --top fv_update_lane -G CoefW=4 -G GuardW=2 -G RegW=2 -G PreShift=1 -G Unsigned=1 -G Negate=1 -G Leak=1
unsigned_noleak: read_slang -D SYNTHESIS jj_pkg.sv jj_update_lane.sv fv_update_lane.sv --top fv_update_lane -G CoefW=4 -G GuardW=2 -G RegW=2 -G PreShift=1 -G Unsigned=1 -G Negate=1 -G Leak=0
prep -top fv_update_lane

[files]
../../../rtl/pkg/jj_pkg.sv
../../../rtl/wrap/jj_update_lane.sv
fv_update_lane.sv
