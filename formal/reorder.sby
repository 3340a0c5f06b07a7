[tasks]
entries2
entries3
entries2_cover

[options]
entries2: mode prove
entries3: mode prove
entries2_cover: mode cover
entries2_cover: depth 12

[engines]
entries2: abc pdr
entries3: abc pdr
entries2_cover: smtbmc yices

[script]
entries2: read_slang -D SYNTHESIS -G Entries=2 fc_pkg.sv fc_reorder.sv fc_reorder_check.sv --top fc_reorder_check
entries3: read_slang -D SYNTHESIS -G Entries=3 fc_pkg.sv fc_reorder.sv fc_reorder_check.sv --top fc_reorder_check
entries2_cover: read_slang -D SYNTHESIS -D COVER -G Entries=2 fc_pkg.sv fc_reorder.sv fc_reorder_check.sv --top fc_reorder_check
prep -top fc_reorder_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_reorder.sv
fc_reorder_check.sv
