[tasks]
prove prove_mode
cover cover_mode

[options]
prove_mode: mode prove
cover_mode: mode cover
cover_mode: depth 12
timeout 240

[engines]
prove_mode: abc pdr
cover_mode: smtbmc yices

[script]
read_slang --single-unit +incdir+rtl/include rtl/include/fi_defs.vh fi_fft_ring_sizes.vh rtl/lib/fi_ram_sp.v rtl/lib/fi_ram_sp_tile.v rtl/fft/fi_fft_ring.v fi_fft_ring_formal.sv --top fi_fft_ring_formal
prep -top fi_fft_ring_formal
flatten
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/fi_defs.vh rtl/include/fi_defs.vh
rtl/lib/fi_ram_sp.v rtl/lib/fi_ram_sp.v
rtl/lib/fi_ram_sp_tile.v rtl/lib/fi_ram_sp_tile.v
rtl/fft/fi_fft_ring.v rtl/fft/fi_fft_ring.v
fi_fft_ring_sizes.vh dv/formal/fi_fft_ring_sizes.vh
fi_fft_ring_formal.sv dv/formal/fi_fft_ring_formal.sv
