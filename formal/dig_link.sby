[tasks]
depth2
depth2_cover

[options]
depth2: mode prove
depth2_cover: mode cover
depth2_cover: depth 16

[engines]
depth2: abc pdr
depth2_cover: smtbmc yices

[script]
depth2: read_slang -D SYNTHESIS -G Depth=2 -G OffsetW=2 -G Shift=13 fc_pkg.sv fc_dig_pkg.sv fc_fifo.sv fc_dig_link.sv fc_dig_link_check.sv --top fc_dig_link_check
depth2_cover: read_slang -D SYNTHESIS -D COVER -G Depth=2 -G OffsetW=2 -G Shift=13 fc_pkg.sv fc_dig_pkg.sv fc_fifo.sv fc_dig_link.sv fc_dig_link_check.sv --top fc_dig_link_check
prep -top fc_dig_link_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_dig_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_fifo.sv
../rtl/fc_dig_link.sv
fc_dig_link_check.sv
