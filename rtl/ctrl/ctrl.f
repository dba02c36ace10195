+incdir+rtl/include
+incdir+rtl/ctrl
rtl/ctrl/fi_ctrl_axil.v
rtl/ctrl/fi_ctrl_shadow.v
rtl/ctrl/fi_ctrl_regs.v
rtl/ctrl/fi_ctrl_epoch.v
rtl/ctrl/fi_ctrl_check.v
rtl/ctrl/fi_ctrl_list.v
rtl/ctrl/fi_ctrl_pages.v
rtl/ctrl/fi_ctrl_commit.v
rtl/ctrl/fi_ctrl_events.v
rtl/ctrl/fi_ctrl_release.v
rtl/ctrl/fi_ctrl_record.v
rtl/ctrl/fi_ctrl_dispatch.v
rtl/ctrl/fi_ctrl_jobs.v
rtl/ctrl/fi_ctrl_wi.v
rtl/ctrl/fi_ctrl_meas.v
rtl/ctrl/fi_ctrl.v
