[tasks]
cfd5
cfd5_ready
cfd5_cover

[options]
cfd5: mode prove
cfd5_ready: mode prove
cfd5_cover: mode cover
cfd5_cover: depth 12

[engines]
cfd5: abc pdr
cfd5_ready: abc pdr
cfd5_cover: smtbmc yices

[script]
cfd5: read_slang -D SYNTHESIS -G CfdW=5 -G FracW=3 fc_pkg.sv fc_dig_interp_div.sv fc_dig_interp_div_check.sv --top fc_dig_interp_div_check
cfd5_ready: read_slang -D SYNTHESIS -D READY -G CfdW=5 -G FracW=3 fc_pkg.sv fc_dig_interp_div.sv fc_dig_interp_div_check.sv --top fc_dig_interp_div_check
cfd5_cover: read_slang -D SYNTHESIS -D COVER -G CfdW=5 -G FracW=3 fc_pkg.sv fc_dig_interp_div.sv fc_dig_interp_div_check.sv --top fc_dig_interp_div_check
prep -top fc_dig_interp_div_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_dig_interp_div.sv
fc_dig_interp_div_check.sv
