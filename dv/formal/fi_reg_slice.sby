[tasks]
prove prove_mode
cover cover_mode

[options]
prove_mode: mode prove
cover_mode: mode cover
cover_mode: depth 10
timeout 120

[engines]
prove_mode: abc pdr
cover_mode: smtbmc yices

[script]
read_slang -G WIDTH=4 rtl/lib/fi_reg_slice.v fi_reg_slice_formal.sv --top fi_reg_slice_formal
prep -top fi_reg_slice_formal

[files]
rtl/lib/fi_reg_slice.v rtl/lib/fi_reg_slice.v
fi_reg_slice_formal.sv dv/formal/fi_reg_slice_formal.sv
