+incdir+rtl
rtl/fc_pkg.sv
rtl/fc_dig_pkg.sv
rtl/fc_rst_sync.sv
rtl/fc_ram_1r1w.sv
rtl/fc_fifo.sv
rtl/fc_skid.sv
rtl/fc_dig_time.sv
rtl/fc_dig_channel.sv
rtl/fc_dig_collect_node.sv
rtl/fc_dig_collect.sv
rtl/fc_dig_interp_div.sv
rtl/fc_dig_interp.sv
rtl/fc_dig_sort.sv
rtl/fc_dig_cascade.sv
rtl/fc_dig_link.sv
rtl/fc_dig_csr_counters.sv
rtl/fc_dig_csr_irq.sv
rtl/fc_dig_csr.sv
rtl/fc_dig.sv
