[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS fc_pkg.sv fc_dig_pkg.sv fc_dig_channel.sv fc_dig_queue_check.sv --top fc_dig_queue_check
cover: read_slang -D SYNTHESIS -D COVER fc_pkg.sv fc_dig_pkg.sv fc_dig_channel.sv fc_dig_queue_check.sv --top fc_dig_queue_check
prep -top fc_dig_queue_check
flatten
cutpoint w:u_channel.keep w:u_channel.found_q w:u_channel.found_time_q w:u_channel.finish_flag
opt_clean

[files]
../rtl/fc_pkg.sv
../rtl/fc_dig_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_dig_channel.sv
fc_dig_queue_check.sv
