// two chained digitizers and one fc_cdu; the module link between the clock domains is in C++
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

    // cdu memory port
    output logic                axi_awvalid_o,
    input  logic                axi_awready_i,
    output logic [  AxiIdW-1:0] axi_awid_o,
    output logic [   AddrW-1:0] axi_awaddr_o,
    output logic [ AxiLenW-1:0] axi_awlen_o,
    output logic [         2:0] axi_awsize_o,
    output logic [         1:0] axi_awburst_o,
    output logic                axi_awlock_o,
    output logic [         3:0] axi_awcache_o,
    output logic [         2:0] axi_awprot_o,
    output logic                axi_wvalid_o,
    input  logic                axi_wready_i,
    output logic [AxiDataW-1:0] axi_wdata_o,
    output logic [AxiStrbW-1:0] axi_wstrb_o,
    output logic                axi_wlast_o,
    input  logic                axi_bvalid_i,
    output logic                axi_bready_o,
    input  logic [  AxiIdW-1:0] axi_bid_i,
    input  logic [         1:0] axi_bresp_i,
    output logic                axi_arvalid_o,
    input  logic                axi_arready_i,
    output logic [  AxiIdW-1:0] axi_arid_o,
    output logic [   AddrW-1:0] axi_araddr_o,
    output logic [ AxiLenW-1:0] axi_arlen_o,
    output logic [         2:0] axi_arsize_o,
    output logic [         1:0] axi_arburst_o,
    output logic                axi_arlock_o,
    output logic [         3:0] axi_arcache_o,
    output logic [         2:0] axi_arprot_o,
    input  logic                axi_rvalid_i,
    output logic                axi_rready_o,
    input  logic [  AxiIdW-1:0] axi_rid_i,
    input  logic [AxiDataW-1:0] axi_rdata_i,
    input  logic [         1:0] axi_rresp_i,
    input  logic                axi_rlast_i
);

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
      .apb_penable_i  (dig_penable_i),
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
      .apb_penable_i  (dig_penable_i),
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
      .axi_awvalid_o(axi_awvalid_o),
      .axi_awready_i(axi_awready_i),
      .axi_awid_o   (axi_awid_o),
      .axi_awaddr_o (axi_awaddr_o),
      .axi_awlen_o  (axi_awlen_o),
      .axi_awsize_o (axi_awsize_o),
      .axi_awburst_o(axi_awburst_o),
      .axi_awlock_o (axi_awlock_o),
      .axi_awcache_o(axi_awcache_o),
      .axi_awprot_o (axi_awprot_o),
      .axi_wvalid_o (axi_wvalid_o),
      .axi_wready_i (axi_wready_i),
      .axi_wdata_o  (axi_wdata_o),
      .axi_wstrb_o  (axi_wstrb_o),
      .axi_wlast_o  (axi_wlast_o),
      .axi_bvalid_i (axi_bvalid_i),
      .axi_bready_o (axi_bready_o),
      .axi_bid_i    (axi_bid_i),
      .axi_bresp_i  (axi_bresp_i),
      .axi_arvalid_o(axi_arvalid_o),
      .axi_arready_i(axi_arready_i),
      .axi_arid_o   (axi_arid_o),
      .axi_araddr_o (axi_araddr_o),
      .axi_arlen_o  (axi_arlen_o),
      .axi_arsize_o (axi_arsize_o),
      .axi_arburst_o(axi_arburst_o),
      .axi_arlock_o (axi_arlock_o),
      .axi_arcache_o(axi_arcache_o),
      .axi_arprot_o (axi_arprot_o),
      .axi_rvalid_i (axi_rvalid_i),
      .axi_rready_o (axi_rready_o),
      .axi_rid_i    (axi_rid_i),
      .axi_rdata_i  (axi_rdata_i),
      .axi_rresp_i  (axi_rresp_i),
      .axi_rlast_i  (axi_rlast_i),
      .irq_o        (cdu_irq_o)
  );

endmodule
