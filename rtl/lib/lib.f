+incdir+rtl/include
+incdir+rtl/lib
rtl/lib/fi_fifo.v
rtl/lib/fi_reg_slice.v
rtl/lib/fi_ram_sp.v
rtl/lib/fi_ram_sp_tile.v
rtl/lib/fi_ram_1r1w.v
rtl/lib/fi_ram_1r1w_tile.v
rtl/lib/fi_cmul.v
rtl/lib/fi_cordic.v
rtl/lib/fi_recip.v
rtl/lib/fi_norm.v
rtl/lib/fi_gold.v
rtl/lib/fi_chest_phasor.v
