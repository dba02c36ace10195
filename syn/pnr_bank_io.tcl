# pins of a RAM bank block on two sides, as they face the unit logic, so that the
# input and output registers sit together and share a short clock tree
set_io_pin_constraint -region bottom:* -pin_names [get_ports -quiet {en we addr* wdata* aclk aresetn}]
set_io_pin_constraint -region left:* -pin_names [get_ports -quiet {rdata*}]
