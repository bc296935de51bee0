-f rtl/fir/ffe.f
-f rtl/fir/canceller.f
