[tasks]
prove queue prove_mode
cover queue cover_mode
head lead prove_mode
head_cover lead cover_mode

[options]
prove_mode: mode prove
cover_mode: mode cover
head: depth 1
cover: depth 16
head_cover: depth 26
timeout 300

[engines]
prove: abc pdr
head: smtbmc bitwuzla
cover: smtbmc yices
head_cover: smtbmc bitwuzla

[script]
queue: read_slang --single-unit +incdir+rtl/include +incdir+rtl/fft rtl/include/fi_defs.vh rtl/lib/fi_fifo.v rtl/lib/fi_ram_1r1w.v rtl/lib/fi_ram_1r1w_tile.v rtl/fft/fi_fft_capture.v fi_fft_capture_formal.sv --top fi_fft_capture_formal
queue: prep -flatten -top fi_fft_capture_formal
lead: read_slang --single-unit +incdir+rtl/include +incdir+rtl/fft rtl/include/fi_defs.vh fi_fft_head_sizes.vh rtl/lib/fi_fifo.v rtl/lib/fi_ram_1r1w.v rtl/lib/fi_ram_1r1w_tile.v rtl/fft/fi_fft_capture.v fi_fft_head_formal.sv --top fi_fft_head_formal
lead: prep -flatten -top fi_fft_head_formal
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
fi_fft_head_formal.sv dv/formal/fi_fft_head_formal.sv
fi_fft_head_sizes.vh dv/formal/fi_fft_head_sizes.vh
fi_event_env.svh dv/formal/fi_event_env.svh
