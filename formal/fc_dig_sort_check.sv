module fc_dig_sort_check
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Depth   = 2,
    parameter int unsigned OffsetW = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input logic [OffsetW-1:0] in_offset_i,
    input logic [        1:0] in_index_i,
    input logic               in_tag_i,
    input logic               wmark_valid_i,
    input logic [OffsetW-1:0] wmark_offset_i,
    input logic               hold_i,
    input logic               out_ready_i
);

  localparam int unsigned HighW = TimeW - OffsetW;

  // every time shares one upper part, past 2^47, so the modulo compare is exact
  localparam logic [HighW-1:0] High = {1'b1, (HighW - 1)'(0)} | HighW'(3);

  dig_single_t in_single;
  wmark_t      in_wmark;
  logic        in_ready;
  logic        out_valid;
  dig_single_t out_single;
  wmark_t      out_wmark;
  logic        drop;

  // the tag rides in the pile-up bit, which the buffer only carries
  assign in_single = '{
          single_time: {High, in_offset_i},
          local_index: LocalW'(in_index_i),
          energy: '0,
          pileup: in_tag_i,
          reserved: 1'b0
      };
  assign in_wmark.valid = wmark_valid_i;
  assign in_wmark.value = {High, wmark_offset_i};

  fc_dig_sort #(
      .Depth(Depth)
  ) u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_single),
      .in_wmark_i (in_wmark),
      .hold_i     (hold_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out_single),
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

  // input contract: held until taken, never below a watermark already given
  typedef struct packed {
    logic               tag;
    logic [1:0]         index;
    logic [OffsetW-1:0] offset;
  } item_bits_t;

  typedef struct packed {
    logic               valid;
    logic [OffsetW-1:0] offset;
  } bound_t;

  item_bits_t in_bits;
  logic       held_q;
  item_bits_t held_bits_q;
  bound_t     floor_q;

  assign in_bits = '{tag: in_tag_i, index: in_index_i, offset: in_offset_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_bits_q <= '0;
      floor_q <= '0;
    end else begin
      held_q <= in_valid_i && !in_ready;
      held_bits_q <= in_bits;
      if (wmark_valid_i && (!floor_q.valid || floor_q.offset < wmark_offset_i)) begin
        floor_q <= '{valid: 1'b1, offset: wmark_offset_i};
      end
    end
  end

  always_comb begin
    if (held_q) assume (in_valid_i && in_bits == held_bits_q);
    if (in_valid_i && floor_q.valid) assume (in_offset_i >= floor_q.offset);
    if (in_valid_i && wmark_valid_i) assume (in_offset_i >= wmark_offset_i);
  end

  // One tagged single between resets, and only it has index 3, so no other single has its key.
  logic               tag_in_q;
  logic               tag_out_q;
  logic               tag_dropped_q;
  logic [OffsetW-1:0] tag_offset_q;
  logic               tag_inside;
  logic [OffsetW-1:0] tag_offset;
  logic               tag_last;
  logic [        2:0] tag_copies;

  always_comb begin
    if (in_valid_i) assume (in_tag_i == (in_index_i == 2'd3));
    if (in_valid_i && in_tag_i) assume (!tag_in_q && !tag_dropped_q);
  end

  assign tag_inside = tag_in_q && !tag_out_q && !tag_dropped_q;
  assign tag_offset = tag_inside ? tag_offset_q : in_offset_i;

  // the buffer drops the latest single, which is the tag when nothing else is later
  always_comb begin
    tag_last   = tag_inside || (in_valid_i && in_tag_i);
    tag_copies = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (u_sort.valid_q[entry] && !u_sort.entry_q[entry].pileup &&
          u_sort.entry_q[entry].single_time[OffsetW-1:0] > tag_offset) begin
        tag_last = 1'b0;
      end
      tag_copies += 3'(u_sort.valid_q[entry] && u_sort.entry_q[entry].pileup);
    end
    if (in_valid_i && !in_tag_i && in_offset_i > tag_offset) begin
      tag_last = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_in_q <= 1'b0;
      tag_out_q <= 1'b0;
      tag_dropped_q <= 1'b0;
      tag_offset_q <= '0;
    end else begin
      if (in_valid_i && in_ready && in_tag_i) begin
        tag_in_q <= 1'b1;
        tag_offset_q <= in_offset_i;
      end
      if (drop && tag_last) begin
        tag_dropped_q <= 1'b1;
      end
      if (out_valid && out_ready_i && out_single.pileup) begin
        tag_out_q <= 1'b1;
      end
    end
  end

  // last single taken
  logic               last_valid_q;
  logic [OffsetW-1:0] last_offset_q;
  logic [        1:0] last_index_q;
  logic [OffsetW-1:0] out_offset;
  logic [        1:0] out_index;

  assign out_offset = out_single.single_time[OffsetW-1:0];
  assign out_index  = out_single.local_index[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q  <= 1'b0;
      last_offset_q <= '0;
      last_index_q  <= '0;
    end else if (out_valid && out_ready_i) begin
      last_valid_q  <= 1'b1;
      last_offset_q <= out_offset;
      last_index_q  <= out_index;
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      if (out_valid) begin
        assert (out_single.single_time[TimeW-1:OffsetW] == High &&
                out_single.local_index[LocalW-1:2] == '0);
        assert (floor_q.valid && out_offset < floor_q.offset);
      end
      if (out_valid && out_ready_i && last_valid_q) begin
        assert (out_offset > last_offset_q ||
                (out_offset == last_offset_q && out_index >= last_index_q));
      end
      if (out_wmark.valid) begin
        assert (out_wmark.value[TimeW-1:OffsetW] == High);
        assert (floor_q.valid && out_wmark.value[OffsetW-1:0] <= floor_q.offset);
      end
      if (out_wmark.valid && u_sort.valid_q[0]) begin
        assert (u_sort.entry_q[0].single_time[OffsetW-1:0] >= out_wmark.value[OffsetW-1:0]);
      end
      if (out_valid && out_single.pileup) begin
        assert (tag_inside && out_offset == tag_offset_q && out_index == 2'd3);
      end
      assert (tag_copies == 3'(tag_inside));
    end
  end

  // reachability of the checked cases
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (tag_out_q && out_valid && out_ready_i && last_valid_q);
      cover (tag_dropped_q);
      cover (drop && !tag_last && tag_inside);
    end
  end
`endif

endmodule
