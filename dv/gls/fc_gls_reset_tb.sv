`timescale 1ns / 1ps

module fc_gls_reset_tb;

  localparam int unsigned Links = `FC_GLS_LINKS;
  localparam int unsigned BeatW = 64;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 32;
  localparam realtime HalfPeriod = 1.1765ns;

  logic                        clk;
  logic                        rst_n;

  logic [Links-1:0]            link_tvalid;
  logic [Links-1:0]            link_tready;
  logic [Links-1:0][BeatW-1:0] link_tdata;

  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [     15:0]            paddr;
  logic [     31:0]            pwdata;
  logic [      3:0]            pstrb;
  logic                        pready;
  logic [     31:0]            prdata;
  logic                        pslverr;

  logic                        awvalid;
  logic                        wvalid;
  logic                        bready;
  logic                        arvalid;
  logic                        rready;
  logic                        irq;

  fc_cdu u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .link_tvalid_i(link_tvalid),
      .link_tready_o(link_tready),
      .link_tdata_i (link_tdata),
      .apb_psel_i   (psel),
      .apb_penable_i(penable),
      .apb_pwrite_i (pwrite),
      .apb_paddr_i  (paddr),
      .apb_pwdata_i (pwdata),
      .apb_pstrb_i  (pstrb),
      .apb_pprot_i  (3'b000),
      .apb_pready_o (pready),
      .apb_prdata_o (prdata),
      .apb_pslverr_o(pslverr),
      .axi_awvalid_o(awvalid),
      .axi_awready_i(1'b1),
      .axi_awid_o   (),
      .axi_awaddr_o (),
      .axi_awlen_o  (),
      .axi_awsize_o (),
      .axi_awburst_o(),
      .axi_awlock_o (),
      .axi_awcache_o(),
      .axi_awprot_o (),
      .axi_wvalid_o (wvalid),
      .axi_wready_i (1'b1),
      .axi_wdata_o  (),
      .axi_wstrb_o  (),
      .axi_wlast_o  (),
      .axi_bvalid_i (1'b0),
      .axi_bready_o (bready),
      .axi_bid_i    ('x),
      .axi_bresp_i  ('x),
      .axi_arvalid_o(arvalid),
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
      .axi_rready_o (rready),
      .axi_rid_i    ('x),
      .axi_rdata_i  ('x),
      .axi_rresp_i  ('x),
      .axi_rlast_i  ('x),
      .irq_o        (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // idle handshakes, with every data input unknown
  initial begin
    link_tvalid = '0;
    link_tdata  = 'x;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'bx;
    paddr       = 'x;
    pwdata      = 'x;
    pstrb       = 'x;
  end

  int unsigned errors = 0;

  task automatic check_controls(input string when);
    logic [8:0] controls;
    controls = {^link_tready, pready, pslverr, awvalid, wvalid, bready, arvalid, rready, irq};
    if ($isunknown(controls)) begin
      errors++;
      $display("%s: tready %b pready %b pslverr %b awvalid %b wvalid %b bready %b arvalid %b",
               when, link_tready, pready, pslverr, awvalid, wvalid, bready, arvalid);
      $display("%s: rready %b irq %b", when, rready, irq);
    end
  endtask

  // state starts unknown, and rst_ni is held low from the first instant
  initial begin
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #(HalfPeriod / 2);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_controls($sformatf("cycle %0d after reset release", cycle));
    end

    if (errors != 0) begin
      $fatal(1, "FAIL gls reset: %0d cycles with an unknown control output", errors);
    end
    $display("PASS gls reset: every control output known for %0d cycles after release",
             CheckCycles);
    $finish;
  end

endmodule
