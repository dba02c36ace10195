+incdir+rtl/include
+incdir+rtl/ls
+incdir+rtl/finterp
rtl/finterp/fi_finterp_plan.v
rtl/finterp/fi_finterp_filter.v
rtl/finterp/fi_finterp.v
