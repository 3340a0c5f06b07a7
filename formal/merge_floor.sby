[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 80

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS fc_pkg.sv fc_fifo.sv fc_ram_1r1w.sv fc_ingress.sv fc_merge_floor_check.sv --top fc_merge_floor_check
cover: read_slang -D SYNTHESIS -D COVER fc_pkg.sv fc_fifo.sv fc_ram_1r1w.sv fc_ingress.sv fc_merge_floor_check.sv --top fc_merge_floor_check
prep -top fc_merge_floor_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_fifo.sv
../rtl/fc_ram_1r1w.sv
../rtl/fc_ingress.sv
fc_merge_floor_check.sv
