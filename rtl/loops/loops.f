rtl/loops/fi_loops_rep.v
rtl/loops/fi_loops.v
