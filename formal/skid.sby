[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS fc_pkg.sv fc_skid.sv fc_skid_check.sv --top fc_skid_check
prep -top fc_skid_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_skid.sv
fc_skid_check.sv
