+incdir+rtl/ssb
rtl/ssb/fi_ssb_sat.v
rtl/ssb/fi_ssb_scale.v
rtl/ssb/fi_ssb_align.v
rtl/ssb/fi_ssb_rd.v
rtl/ssb/fi_ssb_ls.v
rtl/ssb/fi_ssb_cmac.v
rtl/ssb/fi_ssb_recip.v
rtl/ssb/fi_ssb_log2.v
rtl/ssb/fi_ssb_db.v
rtl/ssb/fi_ssb_eq.v
rtl/ssb/fi_ssb_sss.v
rtl/ssb/fi_ssb_out.v
rtl/ssb/fi_ssb.v
