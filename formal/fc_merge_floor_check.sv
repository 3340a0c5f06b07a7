module fc_merge_floor_check
  import fc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               tvalid_i,
    input logic   [BeatW-1:0] tdata_i,
    input logic               enable_i,
    input logic   [SkewW-1:0] skew_i,
    input wmark_t             latest_i,
    input logic               head_ready_i,
    input time_t              anchor_i
);

  localparam int unsigned ReachW = 44;
  localparam int unsigned HelperW = 46;

  function automatic logic near(input time_t value, input time_t anchor, input int unsigned width);
    time_t distance;
    distance = value - anchor;
    return (distance >> width) == '0 || (~distance >> width) == '0;
  endfunction

  wmark_t      last_arrival;
  logic        tready;
  logic        joined;
  logic        blocked;
  logic        arrival;
  logic        head_valid;
  raw_single_t head;
  wmark_t      wmark;
  link_stat_t  stat;

  // reset in the first cycle only
  logic        started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // M from the merge stays valid and never decreases, and the skew bound holds still
  wmark_t             latest_q;
  logic   [SkewW-1:0] skew_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
      skew_q   <= '0;
    end else begin
      latest_q <= latest_i;
      skew_q   <= skew_i;
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      if (latest_q.valid) assume (latest_i.valid && !time_before(latest_i.value, latest_q.value));
      assume (skew_i == skew_q);
    end
  end

  fc_ingress #(
      .LinkIndex(0)
  ) u_ingress (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tvalid_i      (tvalid_i),
      .tready_o      (tready),
      .tdata_i       (tdata_i),
      .enable_i      (enable_i),
      .skew_i        (skew_i),
      .latest_i      (latest_i),
      .last_arrival_o(last_arrival),
      .joined_o      (joined),
      .blocked_o     (blocked),
      .arrival_o     (arrival),
      .head_valid_o  (head_valid),
      .head_o        (head),
      .head_ready_i  (head_ready_i),
      .wmark_o       (wmark),
      .stat_o        (stat)
  );

  // M and the floor candidate, which follows P or M, stay near one fixed time, far inside the 2^47
  // of the modulo compare
  time_t anchor_q;

  always_ff @(posedge clk_i) begin
    anchor_q <= anchor_i;
  end

  always_comb begin
    if (started_q) assume (anchor_i == anchor_q);
    if (latest_i.valid) assume (near(latest_i.value, anchor_i, ReachW));
    if (u_ingress.candidate_q.valid) assume (near(u_ingress.candidate_q.value, anchor_i, ReachW));
  end

  // the floor against its value in the previous cycle, while the link stays joined
  wmark_t floor;
  wmark_t last_floor_q;
  logic   last_joined_q;

  assign floor = u_ingress.floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_floor_q  <= '0;
      last_joined_q <= 1'b0;
    end else begin
      last_floor_q  <= floor;
      last_joined_q <= joined;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!floor.valid || near(floor.value, anchor_i, HelperW));
      assert (!u_ingress.latest_q.valid || near(u_ingress.latest_q.value, anchor_i, HelperW));
      assert (!u_ingress.latest_back_q.valid || near(
          u_ingress.latest_back_q.value, anchor_i, HelperW
      ));
    end
    if (rst_ni && joined && last_joined_q && last_floor_q.valid) begin
      assert (floor.valid && !time_before(floor.value, last_floor_q.value));
    end
  end

`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (joined && last_joined_q && last_floor_q.valid && floor != last_floor_q &&
             u_ingress.running);
    end
  end
`endif

endmodule
