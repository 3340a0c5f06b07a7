[tasks]
fifo2
fifo2_cover

[options]
fifo2: mode prove
fifo2_cover: mode cover
fifo2_cover: depth 16

[engines]
fifo2: abc pdr
fifo2_cover: smtbmc yices

[script]
fifo2: read_slang -D SYNTHESIS -G FifoDepth=2 -G OffsetW=2 fc_pkg.sv fc_dig_pkg.sv fc_fifo.sv fc_dig_cascade.sv fc_dig_cascade_check.sv --top fc_dig_cascade_check
fifo2_cover: read_slang -D SYNTHESIS -D COVER -G FifoDepth=2 -G OffsetW=2 fc_pkg.sv fc_dig_pkg.sv fc_fifo.sv fc_dig_cascade.sv fc_dig_cascade_check.sv --top fc_dig_cascade_check
prep -top fc_dig_cascade_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_dig_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_fifo.sv
../rtl/fc_dig_cascade.sv
fc_dig_cascade_check.sv
