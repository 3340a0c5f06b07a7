[tasks]
depth2
depth3
depth2_cover

[options]
depth2: mode prove
depth3: mode prove
depth2_cover: mode cover
depth2_cover: depth 12

[engines]
depth2: abc pdr
depth3: abc pdr
depth2_cover: smtbmc yices

[script]
depth2: read_slang -D SYNTHESIS -G Depth=2 fc_pkg.sv fc_dig_pkg.sv fc_dig_sort.sv fc_dig_sort_check.sv --top fc_dig_sort_check
depth3: read_slang -D SYNTHESIS -G Depth=3 fc_pkg.sv fc_dig_pkg.sv fc_dig_sort.sv fc_dig_sort_check.sv --top fc_dig_sort_check
depth2_cover: read_slang -D SYNTHESIS -D COVER -G Depth=2 fc_pkg.sv fc_dig_pkg.sv fc_dig_sort.sv fc_dig_sort_check.sv --top fc_dig_sort_check
prep -top fc_dig_sort_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_dig_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_dig_sort.sv
fc_dig_sort_check.sv
