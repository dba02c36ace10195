[options]
mode prove

[engines]
abc pdr

[script]
read -formal fi_loops_mul.v fi_loops_mul_m06.v m06_miter.sv
prep -top m06_miter
async2sync

[files]
fi_loops_mul.v
fi_loops_mul_m06.v
m06_miter.sv
