[tasks]
pending2
pending4
pending2_cover

[options]
pending2: mode prove
pending2: depth 12
pending4: mode prove
pending4: depth 12
pending2_cover: mode cover
pending2_cover: depth 40

[engines]
pending2: smtbmc yices
pending4: smtbmc yices
pending2_cover: smtbmc bitwuzla

[script]
pending2: read_slang -D SYNTHESIS -G PendingDepth=2 fc_pkg.sv fc_fifo.sv fc_hist_pending.sv fc_hist_lines.sv fc_hist_mem.sv fc_hist_lines_check.sv --top fc_hist_lines_check
pending4: read_slang -D SYNTHESIS -G PendingDepth=4 fc_pkg.sv fc_fifo.sv fc_hist_pending.sv fc_hist_lines.sv fc_hist_mem.sv fc_hist_lines_check.sv --top fc_hist_lines_check
pending2_cover: read_slang -D SYNTHESIS -D COVER -G PendingDepth=2 fc_pkg.sv fc_fifo.sv fc_hist_pending.sv fc_hist_lines.sv fc_hist_mem.sv fc_hist_lines_check.sv --top fc_hist_lines_check
prep -top fc_hist_lines_check

[files]
../rtl/fc_pkg.sv
../rtl/fc_assert.svh
../rtl/fc_fifo.sv
../rtl/fc_hist_pending.sv
../rtl/fc_hist_lines.sv
../rtl/fc_hist_mem.sv
fc_hist_lines_check.sv
