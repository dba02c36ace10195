+incdir+rtl/include
+incdir+rtl/ls
+incdir+rtl/finterp
rtl/finterp/fi_finterp.v
