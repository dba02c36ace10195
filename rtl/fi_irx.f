+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/ingress/ingress.f
-f rtl/search/search.f
-f rtl/cpml/cpml.f
-f rtl/loops/loops.f
-f rtl/fft/fft.f
-f rtl/ssb/ssb.f
-f rtl/pilot/pilot.f
-f rtl/ls/ls.f
-f rtl/finterp/finterp.f
-f rtl/tinterp/tinterp.f
-f rtl/eq/eq.f
-f rtl/ctrl/ctrl.f
rtl/top/fi_irx.v
