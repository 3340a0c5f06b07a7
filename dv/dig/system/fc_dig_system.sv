module fc_dig_system
  import fc_pkg::*;
#(
    parameter int unsigned Channels = 8,
    parameter int unsigned NumLinks = 2
) (
    input logic clk_dig_i,
    input logic rst_dig_ni,
    input logic clk_cdu_i,
    input logic rst_cdu_ni,

    // digitizer inputs, first is upstream
    input logic [Channels-1:0][11:0] adc_first_i,
    input logic [Channels-1:0][11:0] adc_second_i,
    input logic                      sync_i,

    // digitizer configuration, one select per digitizer
    input  logic [           1:0]               dig_psel_i,
    input  logic                                dig_penable_i,
    input  logic                                dig_pwrite_i,
    input  logic [  ApbAddrW-1:0]               dig_paddr_i,
    input  logic [  ApbDataW-1:0]               dig_pwdata_i,
    input  logic [ApbDataW/8-1:0]               dig_pstrb_i,
    output logic [           1:0]               dig_pready_o,
    output logic [           1:0][ApbDataW-1:0] dig_prdata_o,
    output logic [           1:0]               dig_pslverr_o,
    output logic [           1:0]               dig_irq_o,

    // chain between the digitizers, observed
    output logic             chain_tvalid_o,
    output logic             chain_tready_o,
    output logic [BeatW-1:0] chain_tdata_o,

    // module link out of the second digitizer
    output logic             module_tvalid_o,
    input  logic             module_tready_i,
    output logic [BeatW-1:0] module_tdata_o,

    // cdu links after the clock crossing
    input  logic [NumLinks-1:0]            link_tvalid_i,
    output logic [NumLinks-1:0]            link_tready_o,
    input  logic [NumLinks-1:0][BeatW-1:0] link_tdata_i,

    // cdu configuration
    input  logic                  cdu_psel_i,
    input  logic                  cdu_penable_i,
    input  logic                  cdu_pwrite_i,
    input  logic [  ApbAddrW-1:0] cdu_paddr_i,
    input  logic [  ApbDataW-1:0] cdu_pwdata_i,
    input  logic [ApbDataW/8-1:0] cdu_pstrb_i,
    output logic                  cdu_pready_o,
    output logic [  ApbDataW-1:0] cdu_prdata_o,
    output logic                  cdu_pslverr_o,
    output logic                  cdu_irq_o,

    // list-mode writes answered so far, and any histogram read
    output logic [31:0] memory_writes_o,
    output logic        memory_read_o
);

  logic                axi_awvalid;
  logic                axi_awready;
  logic                axi_wvalid;
  logic                axi_wready;
  logic                axi_bvalid;
  logic                axi_arvalid;
  logic [        31:0] aw_count_q;
  logic [        31:0] w_count_q;
  logic [        31:0] b_count_q;

  logic             chain_tvalid;
  logic             chain_tready;
  logic [BeatW-1:0] chain_tdata;

  assign chain_tvalid_o = chain_tvalid;
  assign chain_tready_o = chain_tready;
  assign chain_tdata_o  = chain_tdata;

  // upstream digitizer with its cascade input idle
  fc_dig #(
      .Channels(Channels)
  ) u_first (
      .clk_i          (clk_dig_i),
      .rst_ni         (rst_dig_ni),
      .adc_data_i     (adc_first_i),
      .sync_i         (sync_i),
      .casc_tvalid_i  (1'b0),
      .casc_tready_o  (),
      .casc_tdata_i   ('0),
      .link_tvalid_o  (chain_tvalid),
      .link_tready_i  (chain_tready),
      .link_tdata_o   (chain_tdata),
      .apb_psel_i     (dig_psel_i[0]),
      .apb_penable_i  (dig_penable_i && dig_psel_i[0]),
      .apb_pwrite_i   (dig_pwrite_i),
      .apb_paddr_i    (dig_paddr_i),
      .apb_pwdata_i   (dig_pwdata_i),
      .apb_pstrb_i    (dig_pstrb_i),
      .apb_pprot_i    (3'b000),
      .apb_pready_o   (dig_pready_o[0]),
      .apb_prdata_o   (dig_prdata_o[0]),
      .apb_pslverr_o  (dig_pslverr_o[0]),
      .irq_o          (dig_irq_o[0])
  );

  // downstream digitizer, which drives the module link
  fc_dig #(
      .Channels(Channels)
  ) u_second (
      .clk_i          (clk_dig_i),
      .rst_ni         (rst_dig_ni),
      .adc_data_i     (adc_second_i),
      .sync_i         (sync_i),
      .casc_tvalid_i  (chain_tvalid),
      .casc_tready_o  (chain_tready),
      .casc_tdata_i   (chain_tdata),
      .link_tvalid_o  (module_tvalid_o),
      .link_tready_i  (module_tready_i),
      .link_tdata_o   (module_tdata_o),
      .apb_psel_i     (dig_psel_i[1]),
      .apb_penable_i  (dig_penable_i && dig_psel_i[1]),
      .apb_pwrite_i   (dig_pwrite_i),
      .apb_paddr_i    (dig_paddr_i),
      .apb_pwdata_i   (dig_pwdata_i),
      .apb_pstrb_i    (dig_pstrb_i),
      .apb_pprot_i    (3'b000),
      .apb_pready_o   (dig_pready_o[1]),
      .apb_prdata_o   (dig_prdata_o[1]),
      .apb_pslverr_o  (dig_pslverr_o[1]),
      .irq_o          (dig_irq_o[1])
  );

  // list-mode writes taken at once and answered in order
  assign axi_awready     = 1'b1;
  assign axi_wready      = 1'b1;
  assign axi_bvalid      = aw_count_q != b_count_q && w_count_q != b_count_q;
  assign memory_writes_o = b_count_q;
  assign memory_read_o   = axi_arvalid;

  always_ff @(posedge clk_cdu_i or negedge rst_cdu_ni) begin
    if (!rst_cdu_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
    end else begin
      if (axi_awvalid && axi_awready) aw_count_q <= aw_count_q + 1;
      if (axi_wvalid && axi_wready) w_count_q <= w_count_q + 1;
      if (axi_bvalid) b_count_q <= b_count_q + 1;
    end
  end

  // smallest build
  fc_cdu #(
      .NumLinks (NumLinks),
      .HistEn   (1'b0),
      .DelayedEn(1'b0)
  ) u_cdu (
      .clk_i        (clk_cdu_i),
      .rst_ni       (rst_cdu_ni),
      .link_tvalid_i(link_tvalid_i),
      .link_tready_o(link_tready_o),
      .link_tdata_i (link_tdata_i),
      .apb_psel_i   (cdu_psel_i),
      .apb_penable_i(cdu_penable_i),
      .apb_pwrite_i (cdu_pwrite_i),
      .apb_paddr_i  (cdu_paddr_i),
      .apb_pwdata_i (cdu_pwdata_i),
      .apb_pstrb_i  (cdu_pstrb_i),
      .apb_pprot_i  (3'b000),
      .apb_pready_o (cdu_pready_o),
      .apb_prdata_o (cdu_prdata_o),
      .apb_pslverr_o(cdu_pslverr_o),
      .axi_awvalid_o(axi_awvalid),
      .axi_awready_i(axi_awready),
      .axi_awid_o   (),
      .axi_awaddr_o (),
      .axi_awlen_o  (),
      .axi_awsize_o (),
      .axi_awburst_o(),
      .axi_awlock_o (),
      .axi_awcache_o(),
      .axi_awprot_o (),
      .axi_wvalid_o (axi_wvalid),
      .axi_wready_i (axi_wready),
      .axi_wdata_o  (),
      .axi_wstrb_o  (),
      .axi_wlast_o  (),
      .axi_bvalid_i (axi_bvalid),
      .axi_bready_o (),
      .axi_bid_i    (ListModeId),
      .axi_bresp_i  (2'b00),
      .axi_arvalid_o(axi_arvalid),
      .axi_arready_i(1'b1),
      .axi_arid_o   (),
      .axi_araddr_o (),
      .axi_arlen_o  (),
      .axi_arsize_o (),
      .axi_arburst_o(),
      .axi_arlock_o (),
      .axi_arcache_o(),
      .axi_arprot_o (),
      .axi_rvalid_i (1'b0),
      .axi_rready_o (),
      .axi_rid_i    ('0),
      .axi_rdata_i  ('0),
      .axi_rresp_i  (2'b00),
      .axi_rlast_i  (1'b0),
      .irq_o        (cdu_irq_o)
  );

endmodule
