[tasks]
prove prove_mode
cover cover_mode

[options]
prove_mode: mode prove
cover_mode: mode cover
cover_mode: depth 24
timeout 300

[engines]
prove_mode: abc pdr
cover_mode: smtbmc yices

[script]
read_slang --single-unit +incdir+rtl/include +incdir+rtl/lib rtl/include/fi_defs.vh rtl/lib/fi_ram_1r1w.v rtl/lib/fi_ram_1r1w_tile.v rtl/lib/fi_cordic.v rtl/lib/fi_recip.v rtl/lib/fi_norm.v rtl/lib/fi_cmul.v rtl/lib/fi_fifo.v rtl/cpml/fi_cpml_corr.v rtl/cpml/fi_cpml_search.v rtl/cpml/fi_cpml_final.v rtl/cpml/fi_cpml.v rtl/lib/macros/fakeregfile_128x64.v rtl/lib/macros/fakeregfile_64x64.v rtl/lib/macros/fakeregfile_32x46.v fi_cpml_formal.sv --top fi_cpml_formal
hierarchy -top fi_cpml_formal
cutpoint w:dut.best_*
prep -flatten -top fi_cpml_formal
cutpoint -blackbox
memory_map
opt -fast
setundef -anyseq

[files]
rtl/include rtl/include
rtl/lib rtl/lib
rtl/cpml rtl/cpml
fi_cpml_formal.sv dv/formal/fi_cpml_formal.sv
fi_event_env.svh dv/formal/fi_event_env.svh
