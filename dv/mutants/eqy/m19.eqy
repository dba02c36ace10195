[options]

[gold]
read_verilog -sv -I SRC/gold SRC/gold/fi_eq_dline.v SRC/gold/lib.v SRC/m19_top.sv
chparam -set W WIDTH -set N DEPTH m19_top
prep -top m19_top
flatten
memory -nomap

[gate]
read_verilog -sv -I SRC/gate SRC/gate/fi_eq_dline.v SRC/gold/lib.v SRC/m19_top.sv
chparam -set W WIDTH -set N DEPTH m19_top
prep -top m19_top
flatten
memory -nomap

[match m19_top]
gold-nomatch valid_reg
gate-nomatch valid_reg
gold-nomatch line_data
gate-nomatch line_data
gold-nomatch u_line.*
gate-nomatch u_line.*

[strategy sby]
use sby
depth STEPS
engine smtbmc
xprop off
