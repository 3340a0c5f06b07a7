[tasks]
links2
links4
links4_reset
links2_cover

[options]
links2: mode prove
links4: mode prove
links4_reset: mode prove
links2_cover: mode cover
links2_cover: depth 12

[engines]
links2: abc pdr
links4: abc pdr
links4_reset: abc pdr
links2_cover: smtbmc yices

[script]
links2: read_slang -D SYNTHESIS -G NumLinks=2 -G OffsetW=4 fc_pkg.sv fc_skid.sv fc_merge_node.sv fc_merge.sv fc_merge_check.sv --top fc_merge_check
links4: read_slang -D SYNTHESIS -G NumLinks=4 -G OffsetW=3 -G ResetOnce=1 fc_pkg.sv fc_skid.sv fc_merge_node.sv fc_merge.sv fc_merge_check.sv --top fc_merge_check
links4_reset: read_slang -D SYNTHESIS -G NumLinks=4 -G OffsetW=3 fc_pkg.sv fc_skid.sv fc_merge_node.sv fc_merge.sv fc_merge_check.sv --top fc_merge_check
links2_cover: read_slang -D SYNTHESIS -D COVER -G NumLinks=2 -G OffsetW=4 fc_pkg.sv fc_skid.sv fc_merge_node.sv fc_merge.sv fc_merge_check.sv --top fc_merge_check
prep -top fc_merge_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_skid.sv
../rtl/fc_merge_node.sv
../rtl/fc_merge.sv
fc_merge_check.sv
