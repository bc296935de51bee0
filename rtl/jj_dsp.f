rtl/pkg/jj_pkg.sv
rtl/pkg/jj_preset_pkg.sv
rtl/pkg/jj_trellis_pkg.sv
-f rtl/wrap/wrap.f
-f rtl/fe/fe.f
-f rtl/fir/fir.f
-f rtl/dfe/dfe.f
-f rtl/map/map.f
-f rtl/adapt/adapt.f
-f rtl/dec/dec.f
-f rtl/tim/tim.f
-f rtl/reg/reg.f
-f rtl/mon/mon.f
-f rtl/seq/seq.f
rtl/top/jj_dsp.sv
