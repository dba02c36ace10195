[tasks]
flop prove_mode flop_size
ram prove_mode ram_size
flop_cover cover_mode flop_size
ram_cover cover_mode ram_size

[options]
prove_mode: mode prove
cover_mode: mode cover
cover_mode: depth 14
timeout 240

[engines]
prove_mode: abc pdr
cover_mode: smtbmc yices

[script]
flop_size: read_slang -G WIDTH=4 -G DEPTH_LOG2=3 rtl/lib/fi_fifo.v rtl/lib/fi_ram_1r1w.v rtl/lib/fi_ram_1r1w_tile.v fi_fifo_formal.sv --top fi_fifo_formal
ram_size: read_slang -G WIDTH=1100 -G DEPTH_LOG2=2 -G CHECK_W=8 rtl/lib/fi_fifo.v rtl/lib/fi_ram_1r1w.v rtl/lib/fi_ram_1r1w_tile.v fakeregfile_32x46.v fi_fifo_formal.sv --top fi_fifo_formal
prep -top fi_fifo_formal

[files]
rtl/lib rtl/lib
fi_fifo_formal.sv dv/formal/fi_fifo_formal.sv
fakeregfile_32x46.v dv/formal/models/fakeregfile_32x46.v
