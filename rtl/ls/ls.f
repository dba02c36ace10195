+incdir+rtl/include
+incdir+rtl/ls
rtl/ls/fi_ls_acc.v
rtl/ls/fi_ls_setup.v
rtl/ls/fi_ls_front.v
rtl/ls/fi_ls_corr.v
rtl/ls/fi_ls_resid.v
rtl/ls/fi_ls_cov.v
rtl/ls/fi_ls_div.v
rtl/ls/fi_ls_sqrt.v
rtl/ls/fi_ls_meas.v
rtl/ls/fi_ls_tail.v
rtl/ls/fi_ls.v
