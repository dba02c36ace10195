rtl/cpml/fi_cpml_corr.v
rtl/cpml/fi_cpml_search.v
rtl/cpml/fi_cpml_final.v
rtl/cpml/fi_cpml.v
