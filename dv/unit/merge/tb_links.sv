module tb_links
  import fc_pkg::*;
#(
    parameter int unsigned NumLinks = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic        [NumLinks-1:0]            tvalid_i,
    output logic        [NumLinks-1:0]            tready_o,
    input  logic        [NumLinks-1:0][BeatW-1:0] tdata_i,
    input  logic        [NumLinks-1:0]            enable_i,
    input  logic        [   SkewW-1:0]            skew_i,
    output link_stat_t  [NumLinks-1:0]            stat_o,
    output wmark_t                                latest_o,
    output logic                                  out_valid_o,
    output raw_single_t                           out_o,
    input  logic                                  out_ready_i
);

  logic        [NumLinks-1:0] joined;
  wmark_t      [NumLinks-1:0] last_arrival;
  logic        [NumLinks-1:0] blocked;
  logic        [NumLinks-1:0] arrival;
  logic        [NumLinks-1:0] leaf_valid;
  raw_single_t [NumLinks-1:0] leaf;
  logic        [NumLinks-1:0] leaf_ready;
  wmark_t      [NumLinks-1:0] leaf_wmark;
  wmark_t                     out_wmark;

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    fc_ingress #(
        .LinkIndex(link)
    ) u_ingress (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .tvalid_i      (tvalid_i[link]),
        .tready_o      (tready_o[link]),
        .tdata_i       (tdata_i[link]),
        .enable_i      (enable_i[link]),
        .skew_i        (skew_i),
        .latest_i      (latest_o),
        .last_arrival_o(last_arrival[link]),
        .joined_o      (joined[link]),
        .blocked_o     (blocked[link]),
        .arrival_o     (arrival[link]),
        .head_valid_o  (leaf_valid[link]),
        .head_o        (leaf[link]),
        .head_ready_i  (leaf_ready[link]),
        .wmark_o       (leaf_wmark[link]),
        .stat_o        (stat_o[link])
    );
  end

  fc_merge #(
      .NumLinks(NumLinks)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .joined_i      (joined),
      .last_arrival_i(last_arrival),
      .blocked_i     (blocked),
      .arrival_i     (arrival),
      .latest_o      (latest_o),
      .leaf_valid_i  (leaf_valid),
      .leaf_i        (leaf),
      .leaf_ready_o  (leaf_ready),
      .leaf_wmark_i  (leaf_wmark),
      .out_valid_o   (out_valid_o),
      .out_o         (out_o),
      .out_ready_i   (out_ready_i),
      .out_wmark_o   (out_wmark)
  );

endmodule
