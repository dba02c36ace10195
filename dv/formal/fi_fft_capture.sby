[tasks]
prove prove_mode
cover cover_mode

[options]
prove_mode: mode prove
cover_mode: mode cover
cover_mode: depth 16
timeout 300

[engines]
prove_mode: abc pdr
cover_mode: smtbmc yices

[script]
read_slang --single-unit +incdir+rtl/include +incdir+rtl/fft rtl/include/fi_defs.vh rtl/lib/fi_fifo.v rtl/lib/fi_ram_1r1w.v rtl/lib/fi_ram_1r1w_tile.v rtl/fft/fi_fft_capture.v fi_fft_capture_formal.sv --top fi_fft_capture_formal
prep -flatten -top fi_fft_capture_formal
memory_map
opt -fast
setundef -anyseq

[files]
rtl/include rtl/include
rtl/lib/fi_fifo.v rtl/lib/fi_fifo.v
rtl/lib/fi_ram_1r1w.v rtl/lib/fi_ram_1r1w.v
rtl/lib/fi_ram_1r1w_tile.v rtl/lib/fi_ram_1r1w_tile.v
rtl/fft/fi_fft_capture.v rtl/fft/fi_fft_capture.v
rtl/fft/fi_fft_defs.vh rtl/fft/fi_fft_defs.vh
fi_fft_capture_formal.sv dv/formal/fi_fft_capture_formal.sv
fi_event_env.svh dv/formal/fi_event_env.svh
