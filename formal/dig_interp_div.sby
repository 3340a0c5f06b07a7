[tasks]
cfd4
cfd4_ready
cfd4_cover

[options]
cfd4: mode prove
cfd4_ready: mode prove
cfd4_cover: mode cover
cfd4_cover: depth 12

[engines]
cfd4: abc pdr
cfd4_ready: abc pdr
cfd4_cover: smtbmc yices

[script]
cfd4: read_slang -D SYNTHESIS -G CfdW=4 -G FracW=3 fc_pkg.sv fc_dig_interp_div.sv fc_dig_interp_div_check.sv --top fc_dig_interp_div_check
cfd4_ready: read_slang -D SYNTHESIS -D READY -G CfdW=4 -G FracW=3 fc_pkg.sv fc_dig_interp_div.sv fc_dig_interp_div_check.sv --top fc_dig_interp_div_check
cfd4_cover: read_slang -D SYNTHESIS -D COVER -G CfdW=4 -G FracW=3 fc_pkg.sv fc_dig_interp_div.sv fc_dig_interp_div_check.sv --top fc_dig_interp_div_check
prep -top fc_dig_interp_div_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_dig_interp_div.sv
fc_dig_interp_div_check.sv
