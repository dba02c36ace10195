+incdir+rtl/include
+incdir+rtl/tinterp
rtl/tinterp/fi_tinterp.v
rtl/tinterp/fi_tinterp_bank.v
