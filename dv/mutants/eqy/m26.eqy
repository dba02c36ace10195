[gold]
read_verilog -sv -I ROOT/rtl/include -I ROOT/rtl/ls SRC/gold/fi_ls_front.v ROOT/rtl/lib/fi_chest_phasor.v
prep -top fi_ls_front
flatten
memory_map
opt_clean

[gate]
read_verilog -sv -I ROOT/rtl/include -I ROOT/rtl/ls SRC/gate/fi_ls_front.v ROOT/rtl/lib/fi_chest_phasor.v
prep -top fi_ls_front
flatten
memory_map
opt_clean

# loop variables and temporaries of the unrolled loops
[match fi_ls_front]
gold-nomatch c_1
gate-nomatch c_1
gold-nomatch part_*
gate-nomatch part_*
gold-nomatch cross_*
gate-nomatch cross_*

[strategy sat]
use sat
depth 5
