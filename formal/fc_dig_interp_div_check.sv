module fc_dig_interp_div_check
  import fc_pkg::*;
#(
    parameter int unsigned CfdW = 4,
    parameter int unsigned FracW = 3,
    parameter int unsigned OffsetW = 3
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      valid_i,
    input logic signed [   CfdW-1:0] before_i,
    input logic signed [   CfdW-1:0] after_i,
    input logic        [OffsetW-1:0] offset_i,
    input logic                      tag_i,
    input logic                      wmark_valid_i,
    input logic        [OffsetW-1:0] wmark_offset_i,
    input logic                      ready_i
);

  localparam int unsigned HighW = TimeW - OffsetW;
  localparam int unsigned Stages = FracW + 1;
  localparam int unsigned ProductW = CfdW + FracW + 1;
  localparam int unsigned AgeW = $clog2(Stages + 2);

  // every time shares one upper part, past 2^47, so the modulo compare is exact
  localparam logic [HighW-1:0] High = {1'b1, (HighW - 1)'(0)} | HighW'(6);

  logic               ready;
  logic               out_valid;
  logic   [FracW-1:0] fraction;
  time_t              out_time;
  logic   [      1:0] out_payload;
  wmark_t             in_wmark;
  wmark_t             out_wmark;

  assign in_wmark.valid = wmark_valid_i;
  assign in_wmark.value = {High, wmark_offset_i};

  // payload bit 0 is the tag, bit 1 its inverse, so the payload is checked both ways
  fc_dig_interp_div #(
      .CfdW    (CfdW),
      .FracW   (FracW),
      .PayloadW(2)
  ) u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .ready_o   (ready),
      .before_i  (before_i),
      .after_i   (after_i),
      .time_i    ({High, offset_i}),
      .payload_i ({!tag_i, tag_i}),
      .wmark_i   (in_wmark),
      .valid_o   (out_valid),
      .ready_i   (ready_i),
      .fraction_o(fraction),
      .time_o    (out_time),
      .payload_o (out_payload),
      .wmark_o   (out_wmark)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // collect contract: a crossing, held until taken, never below a watermark already given
  typedef struct packed {
    logic                   tag;
    logic signed [CfdW-1:0] cfd_before;
    logic signed [CfdW-1:0] cfd_after;
    logic [OffsetW-1:0]     offset;
  } item_bits_t;

  typedef struct packed {
    logic               valid;
    logic [OffsetW-1:0] offset;
  } bound_t;

  item_bits_t in_bits;
  logic       held_q;
  item_bits_t held_bits_q;
  bound_t     floor_q;

  assign in_bits = '{tag: tag_i, cfd_before: before_i, cfd_after: after_i, offset: offset_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_bits_q <= '0;
      floor_q <= '0;
    end else begin
      held_q <= valid_i && !ready;
      held_bits_q <= in_bits;
      if (wmark_valid_i && (!floor_q.valid || floor_q.offset < wmark_offset_i)) begin
        floor_q <= '{valid: 1'b1, offset: wmark_offset_i};
      end
    end
  end

  always_comb begin
    if (valid_i) assume (before_i <= 0 && after_i > 0);
    if (held_q) assume (valid_i && in_bits == held_bits_q);
    if (valid_i && floor_q.valid) assume (offset_i >= floor_q.offset);
    if (valid_i && wmark_valid_i) assume (offset_i >= wmark_offset_i);
`ifdef READY
    assume (ready_i);
`endif
  end

  // one tagged record between resets
  logic                      tag_in_q;
  logic                      tag_out_q;
  item_bits_t                tag_bits_q;
  logic       [    AgeW-1:0] tag_age_q;
  logic       [ProductW-1:0] numerator;
  logic       [ProductW-1:0] divisor;
  logic       [ProductW-1:0] low;
  logic       [ProductW-1:0] high;
  logic       [         2:0] tag_copies;

  always_comb begin
    if (valid_i && tag_i) assume (!tag_in_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_in_q   <= 1'b0;
      tag_out_q  <= 1'b0;
      tag_bits_q <= '0;
      tag_age_q  <= '0;
    end else begin
      if (valid_i && ready && tag_i) begin
        tag_in_q   <= 1'b1;
        tag_bits_q <= in_bits;
      end
      if (out_valid && ready_i && out_payload[0]) begin
        tag_out_q <= 1'b1;
      end
      if (tag_in_q && !tag_out_q && tag_age_q != '1) begin
        tag_age_q <= tag_age_q + 1'b1;
      end
    end
  end

  // the fraction is the quotient of -c[m-1] and c[m] - c[m-1], rounded down
  assign numerator = ProductW'(-tag_bits_q.cfd_before) << FracW;
  assign divisor = ProductW'(tag_bits_q.cfd_after) - ProductW'(tag_bits_q.cfd_before);
  assign low = ProductW'(fraction) * divisor;
  assign high = low + divisor;

  always_comb begin
    tag_copies = '0;
    for (int stage = 0; stage < Stages; stage++) begin
      tag_copies += 3'(u_div.valid_q[stage] && u_div.stage_q[stage].payload[0]);
    end
  end

  // output held until taken
  logic              hold_q;
  logic  [FracW-1:0] hold_fraction_q;
  time_t             hold_time_q;
  logic  [      1:0] hold_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_fraction_q <= '0;
      hold_time_q <= '0;
      hold_payload_q <= '0;
    end else begin
      hold_q <= out_valid && !ready_i;
      hold_fraction_q <= fraction;
      hold_time_q <= out_time;
      hold_payload_q <= out_payload;
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      if (hold_q) begin
        assert (out_valid && fraction == hold_fraction_q && out_time == hold_time_q &&
                out_payload == hold_payload_q);
      end
      if (out_valid) begin
        assert (out_payload[1] == !out_payload[0] && out_time[TimeW-1:OffsetW] == High);
      end
      if (out_valid && out_payload[0]) begin
        assert (tag_in_q && !tag_out_q && out_time[OffsetW-1:0] == tag_bits_q.offset);
        assert (low <= numerator && numerator < high);
      end
      assert (tag_copies == 3'(tag_in_q && !tag_out_q));
      if (out_wmark.valid) begin
        assert (out_wmark.value[TimeW-1:OffsetW] == High);
        assert (floor_q.valid && out_wmark.value[OffsetW-1:0] <= floor_q.offset);
      end
      for (int stage = 0; stage < Stages; stage++) begin
        if (u_div.valid_q[stage] && out_wmark.valid) begin
          assert (u_div.stage_q[stage].record_time[OffsetW-1:0] >= out_wmark.value[OffsetW-1:0]);
        end
      end
`ifdef READY
      assert (tag_age_q <= AgeW'(Stages));
`endif
    end
  end

  // reachability of the checked cases
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (tag_out_q && fraction == '1);
      cover (out_valid && out_payload[0] && fraction == FracW'(1));
      cover (u_div.valid_q == '1 && !ready_i);
    end
  end
`endif

endmodule
