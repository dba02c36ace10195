+incdir+rtl/ingress
rtl/ingress/fi_ingress_align.v
rtl/ingress/fi_ingress_nco.v
rtl/ingress/fi_ingress_meas.v
rtl/ingress/fi_ingress.v
