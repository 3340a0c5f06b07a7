module fc_merge_latest_check
  import fc_pkg::*;
#(
    parameter int unsigned NumLinks = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic   [NumLinks-1:0] joined_i,
    input wmark_t [NumLinks-1:0] last_arrival_i,
    input logic   [NumLinks-1:0] blocked_i,
    input logic   [NumLinks-1:0] arrival_i,
    input time_t                 anchor_i
);

  localparam int unsigned ReachW = 40;
  localparam int unsigned FarW = 41;
  localparam int unsigned LimitW = 42;

  wmark_t                     latest;
  logic        [NumLinks-1:0] leaf_ready;
  logic                       out_valid;
  raw_single_t                out;
  wmark_t                     out_wmark;

  // reset in the first cycle only
  logic                       started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // every time stays within 2^42 of one fixed time, far inside the 2^47 of the modulo compare,
  // so stall steps are only offered while M is within 2^41 of it
  time_t anchor_q;
  time_t latest_distance;

  always_ff @(posedge clk_i) begin
    anchor_q <= anchor_i;
  end

  assign latest_distance = latest.value - anchor_i;

  always_comb begin
    if (started_q) assume (anchor_i == anchor_q);
    if (latest.valid && latest_distance[TimeW-1:FarW] != '0) assume (blocked_i == '0);
  end

  for (genvar link = 0; link < NumLinks; link++) begin : g_reach
    time_t distance;

    assign distance = last_arrival_i[link].value - anchor_i;

    always_comb begin
      if (last_arrival_i[link].valid) assume (distance[TimeW-1:ReachW] == '0);
    end
  end

  fc_merge #(
      .NumLinks(NumLinks)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .joined_i      (joined_i),
      .last_arrival_i(last_arrival_i),
      .blocked_i     (blocked_i),
      .arrival_i     (arrival_i),
      .latest_o      (latest),
      .leaf_valid_i  ('0),
      .leaf_i        ('0),
      .leaf_ready_o  (leaf_ready),
      .leaf_wmark_i  ('0),
      .out_valid_o   (out_valid),
      .out_o         (out),
      .out_ready_i   (1'b1),
      .out_wmark_o   (out_wmark)
  );

  // M against its previous value, with arrivals and stall steps free
  wmark_t last_latest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_latest_q <= '0;
    end else begin
      last_latest_q <= latest;
    end
  end

  always_comb begin
    if (rst_ni && latest.valid) begin
      assert (latest_distance[TimeW-1:LimitW] == '0);
    end
    if (rst_ni && last_latest_q.valid) begin
      assert (latest.valid && !time_before(latest.value, last_latest_q.value));
    end
  end

endmodule
