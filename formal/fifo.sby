[tasks]
depth4
depth3

[options]
mode prove

[engines]
abc pdr

[script]
depth4: read_slang -D SYNTHESIS -G Depth=4 fc_pkg.sv fc_fifo.sv fc_fifo_check.sv --top fc_fifo_check
depth3: read_slang -D SYNTHESIS -G Depth=3 fc_pkg.sv fc_fifo.sv fc_fifo_check.sv --top fc_fifo_check
prep -top fc_fifo_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_fifo.sv
fc_fifo_check.sv
