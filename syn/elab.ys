read_slang -f rtl/fi_irx.f -f rtl/lib/macros/macros.f --top fi_irx
hierarchy -check -top fi_irx
proc
opt_clean
tee -o build/elab/latches.txt select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
log ELAB_CHECK_DONE
