+incdir+rtl/include
+incdir+rtl/eq
rtl/eq/fi_eq_dline.v
rtl/eq/fi_eq_vpipe.v
rtl/eq/fi_eq_shsat.v
rtl/eq/fi_eq_bnorm.v
rtl/eq/fi_eq_bnorm_fold.v
rtl/eq/fi_eq_cdot.v
rtl/eq/fi_eq_piv.v
rtl/eq/fi_eq_log2.v
rtl/eq/fi_eq_ldl_col.v
rtl/eq/fi_eq_ldl_prod.v
rtl/eq/fi_eq_ldl_step.v
rtl/eq/fi_eq_ldl.v
rtl/eq/fi_eq_walk.v
rtl/eq/fi_eq_ctx.v
rtl/eq/fi_eq_ctl.v
rtl/eq/fi_eq_fac.v
rtl/eq/fi_eq_front.v
rtl/eq/fi_eq_gather.v
rtl/eq/fi_eq_gram.v
rtl/eq/fi_eq_load.v
rtl/eq/fi_eq_mse.v
rtl/eq/fi_eq_vsum.v
rtl/eq/fi_eq_wsum.v
rtl/eq/fi_eq_wgt.v
rtl/eq/fi_eq_apply.v
rtl/eq/fi_eq_out.v
rtl/eq/fi_eq.v
