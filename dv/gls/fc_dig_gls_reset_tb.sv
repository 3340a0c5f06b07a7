`timescale 1ns / 1ps

module fc_dig_gls_reset_tb;

  localparam int unsigned Channels = `FC_GLS_CHANNELS;
  localparam int unsigned SampleW = 12;
  localparam int unsigned BeatW = 64;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 32;
  localparam realtime HalfPeriod = 2ns;

  logic                             clk;
  logic                             rst_n;

  logic [Channels-1:0][SampleW-1:0] adc_data;
  logic                             sync;
  logic                             casc_tvalid;
  logic                             casc_tready;
  logic [   BeatW-1:0]              casc_tdata;
  logic                             link_tvalid;
  logic [   BeatW-1:0]              link_tdata;

  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic [        15:0]              paddr;
  logic [        31:0]              pwdata;
  logic [         3:0]              pstrb;
  logic                             pready;
  logic [        31:0]              prdata;
  logic                             pslverr;
  logic                             irq;

  fc_dig u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc_data_i   (adc_data),
      .sync_i       (sync),
      .casc_tvalid_i(casc_tvalid),
      .casc_tready_o(casc_tready),
      .casc_tdata_i (casc_tdata),
      .link_tvalid_o(link_tvalid),
      .link_tready_i(1'b1),
      .link_tdata_o (link_tdata),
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
      .irq_o        (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // idle handshakes, with every data input and sample unknown
  initial begin
    adc_data    = 'x;
    sync        = 1'b0;
    casc_tvalid = 1'b0;
    casc_tdata  = 'x;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'bx;
    paddr       = 'x;
    pwdata      = 'x;
    pstrb       = 'x;
  end

  int unsigned errors = 0;

  // icarus reports a concatenation of these nets as unknown even when every bit is known, so
  // they are copied to a variable first
  logic [4:0] controls;

  task automatic report(input string when);
    errors++;
    $display("%s: link_tvalid %b casc_tready %b pready %b pslverr %b irq %b", when, link_tvalid,
             casc_tready, pready, pslverr, irq);
  endtask

  // state starts unknown, and rst_ni is held low from the first instant
  initial begin
    rst_n = 1'b0;
    for (int unsigned cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if ({link_tvalid, casc_tready, pready} !== 3'b000) begin
        report($sformatf("cycle %0d in reset", cycle));
      end
    end
    #(HalfPeriod / 2);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      controls = {link_tvalid, casc_tready, pready, pslverr, irq};
      if ($isunknown(controls)) begin
        report($sformatf("cycle %0d after reset release", cycle));
      end
    end

    if (errors != 0) begin
      $fatal(1, "FAIL gls reset: %0d cycles with a control output unknown or not held low", errors);
    end
    $display("PASS gls reset: every control output low in reset and known for %0d cycles after",
             CheckCycles);
    $finish;
  end

endmodule
