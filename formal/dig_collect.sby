[tasks]
channels2
channels2_ready
channels2_cover
channels5
channels5_ready

[options]
channels2: mode prove
channels2_ready: mode prove
channels5: mode prove
channels5_ready: mode prove
channels2_cover: mode cover
channels2_cover: depth 12

[engines]
channels2: abc pdr
channels2_ready: abc pdr
channels5: abc pdr
channels5_ready: abc pdr
channels2_cover: smtbmc yices

[script]
channels2: read_slang -D SYNTHESIS -G Channels=2 fc_pkg.sv fc_dig_pkg.sv fc_dig_collect_node.sv fc_dig_collect.sv fc_dig_collect_check.sv --top fc_dig_collect_check
channels2_ready: read_slang -D SYNTHESIS -D READY -G Channels=2 fc_pkg.sv fc_dig_pkg.sv fc_dig_collect_node.sv fc_dig_collect.sv fc_dig_collect_check.sv --top fc_dig_collect_check
channels2_cover: read_slang -D SYNTHESIS -D COVER -G Channels=2 fc_pkg.sv fc_dig_pkg.sv fc_dig_collect_node.sv fc_dig_collect.sv fc_dig_collect_check.sv --top fc_dig_collect_check
channels5: read_slang -D SYNTHESIS -G Channels=5 fc_pkg.sv fc_dig_pkg.sv fc_dig_collect_node.sv fc_dig_collect.sv fc_dig_collect_check.sv --top fc_dig_collect_check
channels5_ready: read_slang -D SYNTHESIS -D READY -G Channels=5 -G ProgressBound=12 fc_pkg.sv fc_dig_pkg.sv fc_dig_collect_node.sv fc_dig_collect.sv fc_dig_collect_check.sv --top fc_dig_collect_check
prep -top fc_dig_collect_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_dig_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_dig_collect_node.sv
../rtl/fc_dig_collect.sv
fc_dig_collect_check.sv
