[tasks]
links2
links4_bmc
links2_cover

[options]
links2: mode prove
links4_bmc: mode bmc
links4_bmc: depth 24
links2_cover: mode cover
links2_cover: depth 48

[engines]
links2: abc pdr
links4_bmc: smtbmc yices
links2_cover: smtbmc yices

[script]
links2: read_slang -D SYNTHESIS -G NumLinks=2 -G OffsetW=2 -G JoinCycles=6 fc_pkg.sv fc_skid.sv fc_merge_node.sv fc_merge.sv fc_merge_join_check.sv --top fc_merge_join_check
links4_bmc: read_slang -D SYNTHESIS -G NumLinks=4 -G OffsetW=2 -G JoinCycles=10 fc_pkg.sv fc_skid.sv fc_merge_node.sv fc_merge.sv fc_merge_join_check.sv --top fc_merge_join_check
links2_cover: read_slang -D SYNTHESIS -D COVER -G NumLinks=2 -G OffsetW=2 -G JoinCycles=6 fc_pkg.sv fc_skid.sv fc_merge_node.sv fc_merge.sv fc_merge_join_check.sv --top fc_merge_join_check
prep -top fc_merge_join_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_skid.sv
../rtl/fc_merge_node.sv
../rtl/fc_merge.sv
fc_merge_join_check.sv
