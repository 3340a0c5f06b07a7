module fc_reorder_check
  import fc_pkg::*;
#(
    parameter int unsigned Entries = 2,
    parameter int unsigned OffsetW = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input logic               in_token_i,
    input logic [OffsetW-1:0] in_offset_i,
    input logic [        1:0] in_crystal_i,
    input logic               in_tag_i,
    input logic               raw_wmark_valid_i,
    input logic [OffsetW-1:0] raw_wmark_offset_i,
    input logic               out_ready_i
);

  localparam int unsigned HighW = TimeW - OffsetW;
  localparam int unsigned RankW = CrystalW + 1;

  // every time shares one upper part, past 2^47, so the modulo compare is exact
  localparam logic [HighW-1:0] High = {1'b1, (HighW - 1)'(0)} | HighW'(9);

  cal_item_t in_item;
  logic      in_ready;
  wmark_t    raw_wmark;
  logic      out_valid;
  cal_item_t out_item;
  wmark_t    out_wmark;
  logic      drop;

  // the tag rides in the late bit, which the buffer only carries
  assign in_item = '{
          kind: in_token_i ? ItemToken : ItemSingle,
          epoch: 1'b0,
          cal_time: {High, in_offset_i},
          crystal: crystal_t'(in_crystal_i),
          energy: '0,
          flags: '0,
          late: in_tag_i
      };
  assign raw_wmark.valid = raw_wmark_valid_i;
  assign raw_wmark.value = {High, raw_wmark_offset_i} + time_t'(CalSlack);

  fc_reorder #(
      .Entries(Entries)
  ) u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_i       (in_item),
      .in_ready_o (in_ready),
      .raw_wmark_i(raw_wmark),
      .out_valid_o(out_valid),
      .out_o      (out_item),
      .out_ready_i(out_ready_i),
      .out_wmark_o(out_wmark),
      .drop_o     (drop)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // one tagged single between resets
  logic tag_in_q;
  logic tag_out_q;
  logic tag_dropped_q;
  logic [1:0] tag_crystal_q;
  logic [OffsetW-1:0] tag_offset_q;
  logic tag_accept;

  always_comb begin
    if (in_valid_i && in_tag_i) assume (!in_token_i && !tag_in_q && !tag_dropped_q);
  end

  assign tag_accept = in_valid_i && in_ready && in_tag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_in_q <= 1'b0;
      tag_out_q <= 1'b0;
      tag_dropped_q <= 1'b0;
      tag_crystal_q <= '0;
      tag_offset_q <= '0;
    end else begin
      if (tag_accept && drop) begin
        tag_dropped_q <= 1'b1;
      end else if (tag_accept) begin
        tag_in_q <= 1'b1;
        tag_crystal_q <= in_crystal_i;
        tag_offset_q <= in_offset_i;
      end
      if (out_valid && out_ready_i && out_item.late) begin
        tag_out_q <= 1'b1;
      end
    end
  end

  logic [2:0] tag_copies;

  always_comb begin
    tag_copies = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      tag_copies += 3'(u_reorder.valid_q[entry] && u_reorder.entry_q[entry].late);
    end
  end

  // last single released
  logic               last_valid_q;
  logic [OffsetW-1:0] last_offset_q;
  logic [        1:0] last_crystal_q;
  logic               out_after_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q   <= 1'b0;
      last_offset_q  <= '0;
      last_crystal_q <= '0;
    end else if (out_valid && out_ready_i && out_item.kind == ItemSingle) begin
      last_valid_q   <= 1'b1;
      last_offset_q  <= out_item.cal_time[OffsetW-1:0];
      last_crystal_q <= out_item.crystal[1:0];
    end
  end

  assign out_after_last = out_item.cal_time[OffsetW-1:0] > last_offset_q ||
      (out_item.cal_time[OffsetW-1:0] == last_offset_q && out_item.crystal[1:0] >= last_crystal_q);

  // output held until taken
  logic      hold_q;
  cal_item_t hold_item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_item_q <= '0;
    end else begin
      hold_q <= out_valid && !out_ready_i;
      hold_item_q <= out_item;
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (out_valid) begin
        assert (out_item.cal_time[TimeW-1:OffsetW] == High);
      end
      if (out_valid && out_ready_i && out_item.kind == ItemSingle && last_valid_q) begin
        assert (out_after_last);
      end
      if (hold_q) begin
        assert (out_valid && out_item == hold_item_q);
      end
      if (out_valid && out_item.late) begin
        assert (tag_in_q && !tag_out_q && out_item.kind == ItemSingle &&
                out_item.crystal[1:0] == tag_crystal_q &&
                out_item.cal_time[OffsetW-1:0] == tag_offset_q);
      end
      assert (tag_copies == 3'(tag_in_q && !tag_out_q));
    end
  end

  // reachability of the checked cases
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (tag_out_q && out_valid && out_ready_i && out_item.kind == ItemSingle && last_valid_q);
      cover (tag_dropped_q);
    end
  end
`endif

endmodule
