+incdir+rtl
rtl/fc_pkg.sv
rtl/fc_coinc_pkg.sv
rtl/fc_rst_sync.sv
rtl/fc_ram_1r1w.sv
rtl/fc_ram_1rw.sv
rtl/fc_fifo.sv
rtl/fc_skid.sv
rtl/fc_ingress.sv
rtl/fc_merge_node.sv
rtl/fc_merge.sv
rtl/fc_reorder.sv
rtl/fc_calib.sv
rtl/fc_coinc_former.sv
rtl/fc_coinc_fov.sv
rtl/fc_coinc_history.sv
rtl/fc_coinc_prompt.sv
rtl/fc_coinc_delayed.sv
rtl/fc_coinc_hold.sv
rtl/fc_coinc.sv
rtl/fc_lor_span.sv
rtl/fc_lor.sv
rtl/fc_listmode.sv
rtl/fc_hist_addr.sv
rtl/fc_hist_pending.sv
rtl/fc_hist_exec.sv
rtl/fc_hist_lines.sv
rtl/fc_hist_mem.sv
rtl/fc_hist.sv
rtl/fc_axi_mux.sv
rtl/fc_csr_banks.sv
rtl/fc_csr_counters.sv
rtl/fc_csr_table.sv
rtl/fc_csr_switch.sv
rtl/fc_csr_irq.sv
rtl/fc_csr.sv
rtl/fc_cdu.sv
