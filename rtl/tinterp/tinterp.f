+incdir+rtl/include
+incdir+rtl/tinterp
rtl/tinterp/fi_tinterp.v
