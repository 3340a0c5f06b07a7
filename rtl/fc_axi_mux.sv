module fc_axi_mux
  import fc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // list mode
    input  logic       list_aw_valid_i,
    input  axi_addr_t  list_aw_i,
    output logic       list_aw_ready_o,
    input  logic       list_w_valid_i,
    input  axi_wdata_t list_w_i,
    output logic       list_w_ready_o,
    output logic       list_b_valid_o,
    output axi_bresp_t list_b_o,
    input  logic       list_b_ready_i,

    // histogram
    input  logic       hist_aw_valid_i,
    input  axi_addr_t  hist_aw_i,
    output logic       hist_aw_ready_o,
    input  logic       hist_w_valid_i,
    input  axi_wdata_t hist_w_i,
    output logic       hist_w_ready_o,
    output logic       hist_b_valid_o,
    output axi_bresp_t hist_b_o,
    input  logic       hist_b_ready_i,
    input  logic       hist_ar_valid_i,
    input  axi_addr_t  hist_ar_i,
    output logic       hist_ar_ready_o,
    output logic       hist_r_valid_o,
    output axi_rdata_t hist_r_o,
    input  logic       hist_r_ready_i,

    // memory
    output logic                awvalid_o,
    input  logic                awready_i,
    output logic [  AxiIdW-1:0] awid_o,
    output logic [   AddrW-1:0] awaddr_o,
    output logic [ AxiLenW-1:0] awlen_o,
    output logic                wvalid_o,
    input  logic                wready_i,
    output logic [AxiDataW-1:0] wdata_o,
    output logic [AxiStrbW-1:0] wstrb_o,
    output logic                wlast_o,
    input  logic                bvalid_i,
    output logic                bready_o,
    input  logic [  AxiIdW-1:0] bid_i,
    input  logic [         1:0] bresp_i,
    output logic                arvalid_o,
    input  logic                arready_i,
    output logic [  AxiIdW-1:0] arid_o,
    output logic [   AddrW-1:0] araddr_o,
    output logic [ AxiLenW-1:0] arlen_o,
    input  logic                rvalid_i,
    output logic                rready_o,
    input  logic [  AxiIdW-1:0] rid_i,
    input  logic [AxiDataW-1:0] rdata_i,
    input  logic [         1:0] rresp_i,
    input  logic                rlast_i
);

  `include "fc_assert.svh"

  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);

  typedef enum logic {
    SourceList = 1'b0,
    SourceHist = 1'b1
  } source_e;

  // ready only once out of reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // address input buffers
  logic      list_aw_skid_ready;
  logic      list_aw_head_valid;
  axi_addr_t list_aw_head;
  logic      list_aw_head_ready;
  logic      hist_aw_skid_ready;
  logic      hist_aw_head_valid;
  axi_addr_t hist_aw_head;
  logic      hist_aw_head_ready;

  fc_skid #(
      .T(axi_addr_t)
  ) u_list_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (list_aw_valid_i && alive_q),
      .in_ready_o (list_aw_skid_ready),
      .in_data_i  (list_aw_i),
      .out_valid_o(list_aw_head_valid),
      .out_ready_i(list_aw_head_ready),
      .out_data_o (list_aw_head)
  );

  fc_skid #(
      .T(axi_addr_t)
  ) u_hist_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hist_aw_valid_i && alive_q),
      .in_ready_o (hist_aw_skid_ready),
      .in_data_i  (hist_aw_i),
      .out_valid_o(hist_aw_head_valid),
      .out_ready_i(hist_aw_head_ready),
      .out_data_o (hist_aw_head)
  );

  assign list_aw_ready_o = list_aw_skid_ready && alive_q;
  assign hist_aw_ready_o = hist_aw_skid_ready && alive_q;

  // round-robin address grant
  logic      prefer_hist_q;
  logic      aw_out_ready;
  logic      order_push_ready;
  logic      grant_allowed;
  source_e   grant_source;
  logic      grant_valid;
  axi_addr_t grant_aw;

  always_comb begin
    grant_allowed = aw_out_ready && order_push_ready;
    if (hist_aw_head_valid && (!list_aw_head_valid || prefer_hist_q)) begin
      grant_source = SourceHist;
    end else begin
      grant_source = SourceList;
    end
    grant_valid = grant_allowed && (list_aw_head_valid || hist_aw_head_valid);
    grant_aw = (grant_source == SourceHist) ? hist_aw_head : list_aw_head;
    list_aw_head_ready = grant_allowed && (grant_source == SourceList);
    hist_aw_head_ready = grant_allowed && (grant_source == SourceHist);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_hist_q <= 1'b0;
    end else if (grant_valid) begin
      prefer_hist_q <= (grant_source == SourceList);
    end
  end

  axi_addr_t aw_out;

  fc_skid #(
      .T(axi_addr_t)
  ) u_aw_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant_valid),
      .in_ready_o (aw_out_ready),
      .in_data_i  (grant_aw),
      .out_valid_o(awvalid_o),
      .out_ready_i(awready_i),
      .out_data_o (aw_out)
  );

  assign awid_o   = aw_out.id;
  assign awaddr_o = aw_out.addr;
  assign awlen_o  = aw_out.len;

  // sources of granted addresses, oldest first
  logic                      order_valid;
  source_e                   order_head;
  logic                      order_pop;
  logic    [OrderCountW-1:0] order_count;

  fc_fifo #(
      .T    (source_e),
      .Depth(OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant_valid),
      .in_ready_o (order_push_ready),
      .in_data_i  (grant_source),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // write data in address order
  logic       w_out_ready;
  logic       w_in_valid;
  axi_wdata_t w_in;
  axi_wdata_t w_out;

  always_comb begin
    list_w_ready_o = alive_q && order_valid && (order_head == SourceList) && w_out_ready;
    hist_w_ready_o = alive_q && order_valid && (order_head == SourceHist) && w_out_ready;
    w_in_valid = order_valid && ((order_head == SourceHist) ? hist_w_valid_i : list_w_valid_i);
    w_in = (order_head == SourceHist) ? hist_w_i : list_w_i;
    order_pop = w_in_valid && w_out_ready;
  end

  fc_skid #(
      .T(axi_wdata_t)
  ) u_w_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_out_ready),
      .in_data_i  (w_in),
      .out_valid_o(wvalid_o),
      .out_ready_i(wready_i),
      .out_data_o (w_out)
  );

  assign wdata_o = w_out.data;
  assign wstrb_o = w_out.strb;
  assign wlast_o = w_out.last;

  // read address
  logic      ar_skid_ready;
  axi_addr_t ar_out;

  fc_skid #(
      .T(axi_addr_t)
  ) u_ar_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hist_ar_valid_i && alive_q),
      .in_ready_o (ar_skid_ready),
      .in_data_i  (hist_ar_i),
      .out_valid_o(arvalid_o),
      .out_ready_i(arready_i),
      .out_data_o (ar_out)
  );

  assign hist_ar_ready_o = ar_skid_ready && alive_q;
  assign arid_o = ar_out.id;
  assign araddr_o = ar_out.addr;
  assign arlen_o = ar_out.len;

  // responses, routed by id
  logic       list_b_valid_q;
  logic       hist_b_valid_q;
  axi_bresp_t b_q;
  logic       r_valid_q;
  axi_rdata_t r_q;

  assign bready_o = alive_q;
  assign rready_o = alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_b_valid_q <= 1'b0;
      hist_b_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      list_b_valid_q <= bvalid_i && bready_o && (bid_i == ListModeId);
      hist_b_valid_q <= bvalid_i && bready_o && (bid_i == HistWriteId);
      r_valid_q <= rvalid_i && rready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bvalid_i) begin
      b_q.id   <= bid_i;
      b_q.resp <= bresp_i;
    end
    if (rvalid_i) begin
      r_q.id   <= rid_i;
      r_q.data <= rdata_i;
      r_q.resp <= rresp_i;
      r_q.last <= rlast_i;
    end
  end

  assign list_b_valid_o = list_b_valid_q;
  assign list_b_o = b_q;
  assign hist_b_valid_o = hist_b_valid_q;
  assign hist_b_o = b_q;
  assign hist_r_valid_o = r_valid_q;
  assign hist_r_o = r_q;

  // granted but not yet sent write beats per source
  logic [OrderCountW-1:0] list_pending_q;
  logic [OrderCountW-1:0] hist_pending_q;
  logic                   list_w_taken;
  logic                   hist_w_taken;

  assign list_w_taken = list_w_valid_i && list_w_ready_o;
  assign hist_w_taken = hist_w_valid_i && hist_w_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_pending_q <= '0;
      hist_pending_q <= '0;
    end else begin
      list_pending_q <= list_pending_q + OrderCountW'(grant_valid && grant_source == SourceList) -
          OrderCountW'(list_w_taken);
      hist_pending_q <= hist_pending_q + OrderCountW'(grant_valid && grant_source == SourceHist) -
          OrderCountW'(hist_w_taken);
    end
  end

  `FC_COVER(cov_mux_writeback_slverr,
            bvalid_i && bready_o && bid_i == HistWriteId && bresp_i == 2'b10)
  `FC_COVER(cov_mux_writeback_decerr,
            bvalid_i && bready_o && bid_i == HistWriteId && bresp_i == 2'b11)
  `FC_COVER(cov_mux_fill_slverr, rvalid_i && rready_o && rresp_i == 2'b10)
  `FC_COVER(cov_mux_fill_decerr, rvalid_i && rready_o && rresp_i == 2'b11)
  `FC_ASSERT_HANDSHAKE(mux_list_aw, list_aw_valid_i, list_aw_ready_o, list_aw_i)
  `FC_ASSERT_HANDSHAKE(mux_list_w, list_w_valid_i, list_w_ready_o, list_w_i)
  `FC_ASSERT_HANDSHAKE(mux_hist_aw, hist_aw_valid_i, hist_aw_ready_o, hist_aw_i)
  `FC_ASSERT_HANDSHAKE(mux_hist_w, hist_w_valid_i, hist_w_ready_o, hist_w_i)
  `FC_ASSERT_HANDSHAKE(mux_hist_ar, hist_ar_valid_i, hist_ar_ready_o, hist_ar_i)
  `FC_ASSERT_HANDSHAKE(mux_aw, awvalid_o, awready_i, aw_out)
  `FC_ASSERT_HANDSHAKE(mux_w, wvalid_o, wready_i, w_out)
  `FC_ASSERT_HANDSHAKE(mux_ar, arvalid_o, arready_i, ar_out)
  `FC_ASSERT(mux_w_order_list, list_w_taken |-> list_pending_q != '0 && order_head == SourceList)
  `FC_ASSERT(mux_w_order_hist, hist_w_taken |-> hist_pending_q != '0 && order_head == SourceHist)
  `FC_ASSERT(mux_w_order_count, list_pending_q + hist_pending_q == order_count)
  `FC_ASSERT(mux_one_w_taken, !(list_w_taken && hist_w_taken))
  `FC_ASSERT(mux_b_id_known, bvalid_i |-> bid_i == ListModeId || bid_i == HistWriteId)
  `FC_ASSERT(mux_r_id_known, rvalid_i |-> rid_i < AxiIdW'(HistLines))
  `FC_ASSERT(mux_list_b_id, list_b_valid_o |-> list_b_o.id == ListModeId)
  `FC_ASSERT(mux_hist_b_id, hist_b_valid_o |-> hist_b_o.id == HistWriteId)
  `FC_ASSERT(mux_list_b_ready, list_b_valid_o |-> list_b_ready_i)
  `FC_ASSERT(mux_hist_b_ready, hist_b_valid_o |-> hist_b_ready_i)
  `FC_ASSERT(mux_hist_r_ready, hist_r_valid_o |-> hist_r_ready_i)
  `FC_ASSERT(mux_responses_ready, $past(rst_ni) |-> bready_o && rready_o)
  `FC_ASSERT_KNOWN(mux_awvalid, awvalid_o)
  `FC_ASSERT_KNOWN(mux_wvalid, wvalid_o)
  `FC_ASSERT_KNOWN(mux_arvalid, arvalid_o)

endmodule
