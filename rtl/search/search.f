+incdir+rtl/search
rtl/search/fi_search_sat.v
rtl/search/fi_search_mix.v
rtl/search/fi_search_hb.v
rtl/search/fi_search_hist.v
rtl/search/fi_search_psum.v
rtl/search/fi_search_seq.v
rtl/search/fi_search_rot.v
rtl/search/fi_search_corr.v
rtl/search/fi_search_norm.v
rtl/search/fi_search_peak.v
rtl/search/fi_search.v
