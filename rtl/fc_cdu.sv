module fc_cdu
  import fc_pkg::*;
#(
    parameter int unsigned NumLinks = 32,
    parameter bit HistEn = 1'b1,
    parameter bit DelayedEn = 1'b1,
    parameter int unsigned HistCacheLines = HistLines,
    parameter int unsigned HistMaxFills = 24,
    parameter int unsigned HistPendingDepth = 32,
    parameter int unsigned HistInputDepth = 16,
    parameter int unsigned HistQueueDepth = 4,
    parameter int unsigned CoincGroupMax = fc_coinc_pkg::GroupMaxDefault,
    parameter int unsigned CoincHistDepth = fc_coinc_pkg::HistDepthDefault,
    parameter int unsigned CoincFovModules = Modules,
    parameter int unsigned LorSpanEntries = SpanEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // detector links
    input  logic [NumLinks-1:0]            link_tvalid_i,
    output logic [NumLinks-1:0]            link_tready_o,
    input  logic [NumLinks-1:0][BeatW-1:0] link_tdata_i,

    // configuration
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic                  apb_pready_o,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    // memory write address
    output logic               axi_awvalid_o,
    input  logic               axi_awready_i,
    output logic [ AxiIdW-1:0] axi_awid_o,
    output logic [  AddrW-1:0] axi_awaddr_o,
    output logic [AxiLenW-1:0] axi_awlen_o,
    output logic [        2:0] axi_awsize_o,
    output logic [        1:0] axi_awburst_o,
    output logic               axi_awlock_o,
    output logic [        3:0] axi_awcache_o,
    output logic [        2:0] axi_awprot_o,

    // memory write data
    output logic                axi_wvalid_o,
    input  logic                axi_wready_i,
    output logic [AxiDataW-1:0] axi_wdata_o,
    output logic [AxiStrbW-1:0] axi_wstrb_o,
    output logic                axi_wlast_o,

    // memory write response
    input  logic              axi_bvalid_i,
    output logic              axi_bready_o,
    input  logic [AxiIdW-1:0] axi_bid_i,
    input  logic [       1:0] axi_bresp_i,

    // memory read address
    output logic               axi_arvalid_o,
    input  logic               axi_arready_i,
    output logic [ AxiIdW-1:0] axi_arid_o,
    output logic [  AddrW-1:0] axi_araddr_o,
    output logic [AxiLenW-1:0] axi_arlen_o,
    output logic [        2:0] axi_arsize_o,
    output logic [        1:0] axi_arburst_o,
    output logic               axi_arlock_o,
    output logic [        3:0] axi_arcache_o,
    output logic [        2:0] axi_arprot_o,

    // memory read data
    input  logic                axi_rvalid_i,
    output logic                axi_rready_o,
    input  logic [  AxiIdW-1:0] axi_rid_i,
    input  logic [AxiDataW-1:0] axi_rdata_i,
    input  logic [         1:0] axi_rresp_i,
    input  logic                axi_rlast_i,

    output logic irq_o
);

  `include "fc_assert.svh"

  logic rst_n;

  fc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // configuration buses
  global_cfg_t                    global_cfg;
  calib_bank_t   [           1:0] calib_bank;
  coinc_bank_t   [           1:0] coinc_bank;
  lor_bank_t     [           1:0] lor_bank;
  hist_bank_t    [           1:0] hist_bank;
  switch_req_t                    switch_req;
  switch_ack_t                    switch_ack;
  logic          [SwitchNumW-1:0] switch_number;
  logic                           active_epoch;
  logic                           active_table;
  logic                           list_released;
  logic                           hist_released;
  logic                           frame_done;

  // fov and span tables
  table_bus_t                     table_bus;
  bank_copy_t                     table_copy;
  logic          [  ApbDataW-1:0] fov_read;
  logic          [  ApbDataW-1:0] span_read;

  // calibration table access
  table_notice_t                  table_notice;
  logic                           table_request;
  logic                           table_write;
  logic                           table_bank;
  crystal_t                       table_addr;
  cal_entry_t                     table_write_data;
  logic                           table_read_valid;
  cal_entry_t                     table_read_data;

  // links and merge leaves
  wmark_t        [  NumLinks-1:0] last_arrival;
  logic          [  NumLinks-1:0] link_joined;
  logic          [  NumLinks-1:0] link_blocked;
  logic          [  NumLinks-1:0] link_arrival;
  logic          [  NumLinks-1:0] leaf_valid;
  raw_single_t   [  NumLinks-1:0] leaf_single;
  logic          [  NumLinks-1:0] leaf_ready;
  wmark_t        [  NumLinks-1:0] leaf_wmark;
  link_stat_t    [  NumLinks-1:0] link_stat;
  wmark_t                         latest_arrival;

  // merged raw stream
  logic                           merged_valid;
  raw_single_t                    merged_single;
  logic                           merged_ready;
  wmark_t                         merged_wmark;

  // calibrated stream
  logic                           cal_valid;
  cal_item_t                      cal_item;
  logic                           cal_ready;
  wmark_t                         cal_wmark;

  // events
  logic                           event_valid;
  event_t                         event_item;
  logic                           event_ready;

  // addressed events
  logic                           list_valid;
  lor_event_t                     list_item;
  logic                           list_ready;
  logic                           hist_valid;
  lor_event_t                     hist_item;
  logic                           hist_ready;

  // write channels toward the mux
  logic                           list_aw_valid;
  axi_addr_t                      list_aw;
  logic                           list_aw_ready;
  logic                           list_w_valid;
  axi_wdata_t                     list_w;
  logic                           list_w_ready;
  logic                           list_b_valid;
  axi_bresp_t                     list_b;
  logic                           list_b_ready;
  logic                           hist_aw_valid;
  axi_addr_t                      hist_aw;
  logic                           hist_aw_ready;
  logic                           hist_w_valid;
  axi_wdata_t                     hist_w;
  logic                           hist_w_ready;
  logic                           hist_b_valid;
  axi_bresp_t                     hist_b;
  logic                           hist_b_ready;
  logic                           hist_ar_valid;
  axi_addr_t                      hist_ar;
  logic                           hist_ar_ready;
  logic                           hist_r_valid;
  axi_rdata_t                     hist_r;
  logic                           hist_r_ready;

  // status toward the register block
  unit_count_t                    unit_count;
  logic          [          31:0] hist_lost_amount;
  logic                           ring_level_irq;
  logic                           ring_full_irq;
  logic                           marker_lost_irq;
  axi_error_t                     list_error;
  axi_error_t                     hist_error;
  logic                           ring_write_lap;
  logic          [          31:0] ring_write_offset;

  // ingress, one per link
  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    fc_ingress #(
        .LinkIndex(link)
    ) u_ingress (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .tvalid_i      (link_tvalid_i[link]),
        .tready_o      (link_tready_o[link]),
        .tdata_i       (link_tdata_i[link]),
        .enable_i      (global_cfg.link_enable[link]),
        .skew_i        (global_cfg.skew),
        .latest_i      (latest_arrival),
        .last_arrival_o(last_arrival[link]),
        .joined_o      (link_joined[link]),
        .blocked_o     (link_blocked[link]),
        .arrival_o     (link_arrival[link]),
        .head_valid_o  (leaf_valid[link]),
        .head_o        (leaf_single[link]),
        .head_ready_i  (leaf_ready[link]),
        .wmark_o       (leaf_wmark[link]),
        .stat_o        (link_stat[link])
    );
  end

  fc_merge #(
      .NumLinks(NumLinks)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .joined_i      (link_joined),
      .last_arrival_i(last_arrival),
      .blocked_i     (link_blocked),
      .arrival_i     (link_arrival),
      .latest_o      (latest_arrival),
      .leaf_valid_i  (leaf_valid),
      .leaf_i        (leaf_single),
      .leaf_ready_o  (leaf_ready),
      .leaf_wmark_i  (leaf_wmark),
      .out_valid_o   (merged_valid),
      .out_o         (merged_single),
      .out_ready_i   (merged_ready),
      .out_wmark_o   (merged_wmark)
  );

  fc_calib #(
      .NumLinks(NumLinks)
  ) u_calib (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .in_valid_i     (merged_valid),
      .in_i           (merged_single),
      .in_ready_o     (merged_ready),
      .in_wmark_i     (merged_wmark),
      .bank_i         (calib_bank),
      .switch_req_i   (switch_req),
      .switch_ack_o   (switch_ack),
      .table_notice_i (table_notice),
      .table_request_i(table_request),
      .table_write_i  (table_write),
      .table_bank_i   (table_bank),
      .table_addr_i   (table_addr),
      .table_data_i   (table_write_data),
      .table_valid_o  (table_read_valid),
      .table_data_o   (table_read_data),
      .active_epoch_o (active_epoch),
      .active_table_o (active_table),
      .out_valid_o    (cal_valid),
      .out_o          (cal_item),
      .out_ready_i    (cal_ready),
      .out_wmark_o    (cal_wmark),
      .count_window_o (unit_count.energy_window),
      .count_dead_o   (unit_count.dead),
      .count_pileup_o (unit_count.pileup),
      .count_reorder_o(unit_count.reorder_drop),
      .count_merged_o (unit_count.merged)
  );

  fc_coinc #(
      .DelayedEn (DelayedEn),
      .GroupMax  (CoincGroupMax),
      .HistDepth (CoincHistDepth),
      .FovModules(CoincFovModules)
  ) u_coinc (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .in_valid_i          (cal_valid),
      .in_i                (cal_item),
      .in_ready_o          (cal_ready),
      .in_wmark_i          (cal_wmark),
      .bank_i              (coinc_bank),
      .switch_req_i        (switch_req),
      .active_epoch_i      (active_epoch),
      .out_valid_o         (event_valid),
      .out_o               (event_item),
      .out_ready_i         (event_ready),
      .count_prompt_over_o (unit_count.prompt_over),
      .count_delayed_over_o(unit_count.delayed_over),
      .count_history_lost_o(unit_count.history_lost),
      .count_fov_reject_o  (unit_count.fov_reject),
      .table_bus_i         (table_bus),
      .table_copy_i        (table_copy),
      .fov_read_o          (fov_read)
  );

  fc_lor #(
      .SpanTableEntries(LorSpanEntries)
  ) u_lor (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .in_valid_i     (event_valid),
      .in_i           (event_item),
      .in_ready_o     (event_ready),
      .bank_i         (lor_bank),
      .list_valid_o   (list_valid),
      .list_o         (list_item),
      .list_ready_i   (list_ready),
      .hist_valid_o   (hist_valid),
      .hist_o         (hist_item),
      .hist_ready_i   (hist_ready),
      .count_radial_o (unit_count.radial_reject),
      .count_ring_o   (unit_count.ring_reject),
      .count_prompt_o (unit_count.prompts),
      .count_delayed_o(unit_count.delayeds),
      .table_bus_i    (table_bus),
      .table_copy_i   (table_copy),
      .span_read_o    (span_read)
  );

  fc_listmode u_listmode (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .in_valid_i       (list_valid),
      .in_i             (list_item),
      .in_ready_o       (list_ready),
      .cfg_i            (global_cfg),
      .switch_number_i  (switch_number),
      .aw_valid_o       (list_aw_valid),
      .aw_o             (list_aw),
      .aw_ready_i       (list_aw_ready),
      .w_valid_o        (list_w_valid),
      .w_o              (list_w),
      .w_ready_i        (list_w_ready),
      .b_valid_i        (list_b_valid),
      .b_i              (list_b),
      .b_ready_o        (list_b_ready),
      .write_lap_o      (ring_write_lap),
      .write_offset_o   (ring_write_offset),
      .released_o       (list_released),
      .error_o          (list_error),
      .count_written_o  (unit_count.records),
      .count_dropped_o  (unit_count.records_drop),
      .count_lost_o     (unit_count.records_lost),
      .irq_level_o      (ring_level_irq),
      .irq_full_o       (ring_full_irq),
      .irq_marker_lost_o(marker_lost_irq)
  );

  if (HistEn) begin : g_hist
    fc_hist #(
        .Lines       (HistCacheLines),
        .MaxFills    (HistMaxFills),
        .PendingDepth(HistPendingDepth),
        .InputDepth  (HistInputDepth),
        .QueueDepth  (HistQueueDepth)
    ) u_hist (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .in_valid_i   (hist_valid),
        .in_i         (hist_item),
        .in_ready_o   (hist_ready),
        .bank_i       (hist_bank),
        .cfg_i        (global_cfg),
        .aw_valid_o   (hist_aw_valid),
        .aw_o         (hist_aw),
        .aw_ready_i   (hist_aw_ready),
        .w_valid_o    (hist_w_valid),
        .w_o          (hist_w),
        .w_ready_i    (hist_w_ready),
        .b_valid_i    (hist_b_valid),
        .b_i          (hist_b),
        .b_ready_o    (hist_b_ready),
        .ar_valid_o   (hist_ar_valid),
        .ar_o         (hist_ar),
        .ar_ready_i   (hist_ar_ready),
        .r_valid_i    (hist_r_valid),
        .r_i          (hist_r),
        .r_ready_o    (hist_r_ready),
        .released_o   (hist_released),
        .frame_done_o (frame_done),
        .error_o      (hist_error),
        .count_incr_o (unit_count.hist_incr),
        .count_sat_o  (unit_count.hist_sat),
        .lost_amount_o(hist_lost_amount)
    );
  end else begin : g_no_hist
    // the hist output of fc_lor is drained and never carries a count
    assign hist_ready = 1'b1;
    assign hist_aw_valid = 1'b0;
    assign hist_aw = '0;
    assign hist_w_valid = 1'b0;
    assign hist_w = '0;
    assign hist_b_ready = 1'b1;
    assign hist_ar_valid = 1'b0;
    assign hist_ar = '0;
    assign hist_r_ready = 1'b1;
    assign hist_released = 1'b1;
    assign frame_done = 1'b0;
    assign hist_error = '0;
    assign unit_count.hist_incr = '0;
    assign unit_count.hist_sat = '0;
    assign hist_lost_amount = '0;

    // the hist outputs of fc_lor and fc_axi_mux have no consumer in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_hist;
    assign unused_hist = ^{hist_valid, hist_item, hist_aw_ready, hist_w_ready, hist_b_valid,
                           hist_b, hist_ar_ready, hist_r_valid, hist_r, hist_bank};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  fc_axi_mux u_axi_mux (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .list_aw_valid_i(list_aw_valid),
      .list_aw_i      (list_aw),
      .list_aw_ready_o(list_aw_ready),
      .list_w_valid_i (list_w_valid),
      .list_w_i       (list_w),
      .list_w_ready_o (list_w_ready),
      .list_b_valid_o (list_b_valid),
      .list_b_o       (list_b),
      .list_b_ready_i (list_b_ready),
      .hist_aw_valid_i(hist_aw_valid),
      .hist_aw_i      (hist_aw),
      .hist_aw_ready_o(hist_aw_ready),
      .hist_w_valid_i (hist_w_valid),
      .hist_w_i       (hist_w),
      .hist_w_ready_o (hist_w_ready),
      .hist_b_valid_o (hist_b_valid),
      .hist_b_o       (hist_b),
      .hist_b_ready_i (hist_b_ready),
      .hist_ar_valid_i(hist_ar_valid),
      .hist_ar_i      (hist_ar),
      .hist_ar_ready_o(hist_ar_ready),
      .hist_r_valid_o (hist_r_valid),
      .hist_r_o       (hist_r),
      .hist_r_ready_i (hist_r_ready),
      .awvalid_o      (axi_awvalid_o),
      .awready_i      (axi_awready_i),
      .awid_o         (axi_awid_o),
      .awaddr_o       (axi_awaddr_o),
      .awlen_o        (axi_awlen_o),
      .wvalid_o       (axi_wvalid_o),
      .wready_i       (axi_wready_i),
      .wdata_o        (axi_wdata_o),
      .wstrb_o        (axi_wstrb_o),
      .wlast_o        (axi_wlast_o),
      .bvalid_i       (axi_bvalid_i),
      .bready_o       (axi_bready_o),
      .bid_i          (axi_bid_i),
      .bresp_i        (axi_bresp_i),
      .arvalid_o      (axi_arvalid_o),
      .arready_i      (axi_arready_i),
      .arid_o         (axi_arid_o),
      .araddr_o       (axi_araddr_o),
      .arlen_o        (axi_arlen_o),
      .rvalid_i       (axi_rvalid_i),
      .rready_o       (axi_rready_o),
      .rid_i          (axi_rid_i),
      .rdata_i        (axi_rdata_i),
      .rresp_i        (axi_rresp_i),
      .rlast_i        (axi_rlast_i)
  );

  // fixed burst attributes: one 32-byte beat, incrementing, normal access
  assign axi_awsize_o  = 3'd5;
  assign axi_awburst_o = 2'b01;
  assign axi_awlock_o  = 1'b0;
  assign axi_awcache_o = 4'b0011;
  assign axi_awprot_o  = 3'b000;
  assign axi_arsize_o  = 3'd5;
  assign axi_arburst_o = 2'b01;
  assign axi_arlock_o  = 1'b0;
  assign axi_arcache_o = 4'b0011;
  assign axi_arprot_o  = 3'b000;

  fc_csr #(
      .NumLinks (NumLinks),
      .HistEn   (HistEn),
      .DelayedEn(DelayedEn)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .psel_i             (apb_psel_i),
      .penable_i          (apb_penable_i),
      .pwrite_i           (apb_pwrite_i),
      .paddr_i            (apb_paddr_i),
      .pwdata_i           (apb_pwdata_i),
      .pstrb_i            (apb_pstrb_i),
      .pprot_i            (apb_pprot_i),
      .pready_o           (apb_pready_o),
      .prdata_o           (apb_prdata_o),
      .pslverr_o          (apb_pslverr_o),
      .global_cfg_o       (global_cfg),
      .calib_bank_o       (calib_bank),
      .coinc_bank_o       (coinc_bank),
      .lor_bank_o         (lor_bank),
      .hist_bank_o        (hist_bank),
      .table_bus_o        (table_bus),
      .table_copy_o       (table_copy),
      .fov_read_i         (fov_read),
      .span_read_i        (span_read),
      .switch_req_o       (switch_req),
      .switch_ack_i       (switch_ack),
      .switch_number_o    (switch_number),
      .active_epoch_i     (active_epoch),
      .active_table_i     (active_table),
      .list_released_i    (list_released),
      .hist_released_i    (hist_released),
      .frame_done_i       (frame_done),
      .table_notice_o     (table_notice),
      .table_request_o    (table_request),
      .table_write_o      (table_write),
      .table_bank_o       (table_bank),
      .table_addr_o       (table_addr),
      .table_data_o       (table_write_data),
      .table_valid_i      (table_read_valid),
      .table_data_i       (table_read_data),
      .link_stat_i        (link_stat),
      .unit_count_i       (unit_count),
      .hist_lost_i        (hist_lost_amount),
      .list_error_i       (list_error),
      .hist_error_i       (hist_error),
      .ring_level_irq_i   (ring_level_irq),
      .ring_full_irq_i    (ring_full_irq),
      .marker_lost_irq_i  (marker_lost_irq),
      .ring_write_lap_i   (ring_write_lap),
      .ring_write_offset_i(ring_write_offset),
      .irq_o              (irq_o)
  );

  // no transfer is accepted while the block is in reset
`ifndef SYNTHESIS
  reset_ports_idle :
  assert property (@(posedge clk_i) !rst_n |-> link_tready_o == '0 && !apb_pready_o &&
                   !axi_awvalid_o && !axi_wvalid_o && !axi_arvalid_o)
  else $error("%m: port active in reset");
`endif

endmodule
