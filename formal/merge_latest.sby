[tasks]
links2
links4

[options]
mode prove

[engines]
smtbmc yices

[script]
links2: read_slang -D SYNTHESIS -G NumLinks=2 fc_pkg.sv fc_skid.sv fc_merge_node.sv fc_merge.sv fc_merge_latest_check.sv --top fc_merge_latest_check
links4: read_slang -D SYNTHESIS -G NumLinks=4 fc_pkg.sv fc_skid.sv fc_merge_node.sv fc_merge.sv fc_merge_latest_check.sv --top fc_merge_latest_check
prep -top fc_merge_latest_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_skid.sv
../rtl/fc_merge_node.sv
../rtl/fc_merge.sv
fc_merge_latest_check.sv
