// stands in for rtl/fc_ingress.sv in the gate-level build. LinkIndex is a constant inside each
// synthesized netlist, so every link has its own netlist, renamed ingress<link>_fc_ingress.
module fc_ingress
  import fc_pkg::*;
#(
    parameter int unsigned LinkIndex = 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    tvalid_i,
    output logic                    tready_o,
    input  logic        [BeatW-1:0] tdata_i,
    input  logic                    enable_i,
    input  logic        [SkewW-1:0] skew_i,
    input  wmark_t                  latest_i,
    output wmark_t                  last_arrival_o,
    output logic                    joined_o,
    output logic                    blocked_o,
    output logic                    arrival_o,
    output logic                    head_valid_o,
    output raw_single_t             head_o,
    input  logic                    head_ready_i,
    output wmark_t                  wmark_o,
    output link_stat_t              stat_o
);

  `define FC_GLS_INGRESS(netlist) \
  netlist u_netlist ( \
      .clk_i         (clk_i), \
      .rst_ni        (rst_ni), \
      .tvalid_i      (tvalid_i), \
      .tready_o      (tready_o), \
      .tdata_i       (tdata_i), \
      .enable_i      (enable_i), \
      .skew_i        (skew_i), \
      .latest_i      (latest_i), \
      .last_arrival_o(last_arrival_o), \
      .joined_o      (joined_o), \
      .blocked_o     (blocked_o), \
      .arrival_o     (arrival_o), \
      .head_valid_o  (head_valid_o), \
      .head_o        (head_o), \
      .head_ready_i  (head_ready_i), \
      .wmark_o       (wmark_o), \
      .stat_o        (stat_o) \
  );

  if (LinkIndex == 0) begin : g_link0
    `FC_GLS_INGRESS(ingress0_fc_ingress)
  end else if (LinkIndex == 1) begin : g_link1
    `FC_GLS_INGRESS(ingress1_fc_ingress)
  end else if (LinkIndex == 2) begin : g_link2
    `FC_GLS_INGRESS(ingress2_fc_ingress)
  end else if (LinkIndex == 3) begin : g_link3
    `FC_GLS_INGRESS(ingress3_fc_ingress)
  end else begin : g_missing
    $error("no ingress netlist for link %0d", LinkIndex);
  end

  `undef FC_GLS_INGRESS

endmodule
