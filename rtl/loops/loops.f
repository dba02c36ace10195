+incdir+rtl/loops
rtl/loops/fi_loops_mul.v
rtl/loops/fi_loops_fuse.v
rtl/loops/fi_loops_rep.v
rtl/loops/fi_loops.v
