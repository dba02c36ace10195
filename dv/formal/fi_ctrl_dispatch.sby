[tasks]
order bmc_mode keep_order
progress prove_mode keep_progress fair
cover cover_mode

[options]
bmc_mode: mode bmc
bmc_mode: depth 20
prove_mode: mode prove
cover_mode: mode cover
cover_mode: depth 24
timeout 420

[engines]
bmc_mode: abc bmc3
prove_mode: abc pdr
cover_mode: smtbmc yices

[script]
fair: read_slang --single-unit -D FAIR +incdir+rtl/include +incdir+rtl/ctrl rtl/include/fi_defs.vh fi_ctrl_sizes.vh rtl/ctrl/fi_ctrl_list.v rtl/ctrl/fi_ctrl_dispatch.v fi_ctrl_dispatch_formal.sv --top fi_ctrl_dispatch_formal
~fair: read_slang --single-unit +incdir+rtl/include +incdir+rtl/ctrl rtl/include/fi_defs.vh fi_ctrl_sizes.vh rtl/ctrl/fi_ctrl_list.v rtl/ctrl/fi_ctrl_dispatch.v fi_ctrl_dispatch_formal.sv --top fi_ctrl_dispatch_formal
prep -flatten -top fi_ctrl_dispatch_formal
memory_map
techmap
opt -fast
setundef -undriven -zero
keep_order: chformal -assert -remove c:*_progress
keep_progress: chformal -assert -remove t:$check c:*_progress %d

[files]
rtl/include/fi_defs.vh rtl/include/fi_defs.vh
rtl/ctrl/fi_ctrl_list.v rtl/ctrl/fi_ctrl_list.v
rtl/ctrl/fi_ctrl_dispatch.v rtl/ctrl/fi_ctrl_dispatch.v
rtl/ctrl/fi_ctrl_functions.vh rtl/ctrl/fi_ctrl_functions.vh
fi_ctrl_sizes.vh dv/formal/fi_ctrl_sizes.vh
fi_ctrl_dispatch_formal.sv dv/formal/fi_ctrl_dispatch_formal.sv
