module fc_merge_check
  import fc_pkg::*;
#(
    parameter int unsigned NumLinks = 2,
    parameter int unsigned OffsetW = 4,
    parameter int unsigned ProgressBound = 8,
    parameter bit ResetOnce = 1'b0
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [NumLinks-1:0]              leaf_valid_i,
    input logic [NumLinks-1:0][OffsetW-1:0] leaf_offset_i,
    input logic [NumLinks-1:0][        1:0] leaf_crystal_i,
    input logic [NumLinks-1:0]              leaf_tag_i,
    input logic [NumLinks-1:0]              wmark_valid_i,
    input logic [NumLinks-1:0][OffsetW-1:0] wmark_offset_i,
    input logic                             out_ready_i
);

  localparam int unsigned HighW = TimeW - OffsetW;
  localparam int unsigned StuckW = $clog2(ProgressBound + 1);

  // every time shares one upper part, past 2^47, so the modulo compare is exact
  localparam logic [HighW-1:0] High = {1'b1, (HighW - 1)'(0)} | HighW'(5);

  raw_single_t [NumLinks-1:0] leaf;
  wmark_t      [NumLinks-1:0] leaf_wmark;
  logic        [NumLinks-1:0] leaf_ready;
  logic                       out_valid;
  raw_single_t                out;
  wmark_t                     out_wmark;
  wmark_t                     latest;

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    assign leaf[link].raw_time = {High, leaf_offset_i[link]};
    assign leaf[link].crystal = crystal_t'(leaf_crystal_i[link]);
    assign leaf[link].energy = '0;
    assign leaf[link].pileup = leaf_tag_i[link];
    assign leaf_wmark[link].valid = wmark_valid_i[link];
    assign leaf_wmark[link].value = {High, wmark_offset_i[link]};
  end

  fc_merge #(
      .NumLinks(NumLinks)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .joined_i      ('1),
      .last_arrival_i('0),
      .blocked_i     ('0),
      .arrival_i     ('0),
      .latest_o      (latest),
      .leaf_valid_i  (leaf_valid_i),
      .leaf_i        (leaf),
      .leaf_ready_o  (leaf_ready),
      .leaf_wmark_i  (leaf_wmark),
      .out_valid_o   (out_valid),
      .out_o         (out),
      .out_ready_i   (out_ready_i),
      .out_wmark_o   (out_wmark)
  );

  // reset in the first cycle, free afterwards unless ResetOnce is set
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q || ResetOnce) assume (rst_ni == started_q);
  end

  // link contract, on the free low bits only
  typedef struct packed {
    logic               tag;
    logic [1:0]         crystal;
    logic [OffsetW-1:0] offset;
  } item_bits_t;

  typedef struct packed {
    logic               valid;
    logic [OffsetW-1:0] offset;
  } bound_t;

  item_bits_t [NumLinks-1:0] leaf_bits;
  logic       [NumLinks-1:0] held_q;
  item_bits_t [NumLinks-1:0] held_bits_q;
  bound_t     [NumLinks-1:0] accepted_q;
  bound_t     [NumLinks-1:0] floor_q;

  for (genvar link = 0; link < NumLinks; link++) begin : g_contract
    assign leaf_bits[link] = '{
            tag: leaf_tag_i[link],
            crystal: leaf_crystal_i[link],
            offset: leaf_offset_i[link]
        };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[link] <= 1'b0;
        held_bits_q[link] <= '0;
        accepted_q[link] <= '0;
        floor_q[link] <= '0;
      end else begin
        held_q[link] <= leaf_valid_i[link] && !leaf_ready[link];
        held_bits_q[link] <= leaf_bits[link];
        if (leaf_valid_i[link] && leaf_ready[link]) begin
          accepted_q[link] <= '{valid: 1'b1, offset: leaf_offset_i[link]};
        end
        if (wmark_valid_i[link] && (!floor_q[link].valid ||
                                    floor_q[link].offset < wmark_offset_i[link])) begin
          floor_q[link] <= '{valid: 1'b1, offset: wmark_offset_i[link]};
        end
      end
    end

    always_comb begin
      if (held_q[link]) assume (leaf_valid_i[link] && leaf_bits[link] == held_bits_q[link]);
      if (leaf_valid_i[link] && accepted_q[link].valid) begin
        assume (leaf_offset_i[link] >= accepted_q[link].offset);
      end
      if (leaf_valid_i[link] && floor_q[link].valid) begin
        assume (leaf_offset_i[link] >= floor_q[link].offset);
      end
      if (leaf_valid_i[link]) begin
        assume (wmark_valid_i[link] && wmark_offset_i[link] == leaf_offset_i[link]);
      end
    end
  end

  // one tagged single between resets
  logic       tag_in_q;
  logic       tag_out_q;
  item_bits_t tag_bits_q;
  logic       tag_offered;
  item_bits_t out_bits;
  logic       out_high;

  assign out_bits = '{
          tag: out.pileup,
          crystal: out.crystal[1:0],
          offset: out.raw_time[OffsetW-1:0]
      };
  assign out_high = out.raw_time[TimeW-1:OffsetW] == High && out.crystal[CrystalW-1:2] == '0 &&
      out.energy == '0;

  always_comb begin
    tag_offered = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      if (leaf_valid_i[link] && leaf_tag_i[link]) begin
        assume (!tag_in_q && !tag_offered);
        tag_offered = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_in_q   <= 1'b0;
      tag_out_q  <= 1'b0;
      tag_bits_q <= '0;
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        if (leaf_valid_i[link] && leaf_ready[link] && leaf_tag_i[link]) begin
          tag_in_q   <= 1'b1;
          tag_bits_q <= leaf_bits[link];
        end
      end
      if (out_valid && out_ready_i && out.pileup) begin
        tag_out_q <= 1'b1;
      end
    end
  end

  // copies of the tagged single held in the node buffers
  logic [NumLinks-1:1] tag_in_data;
  logic [NumLinks-1:1] tag_in_spare;
  logic [         2:0] tag_copies;

  for (genvar node = 1; node < NumLinks; node++) begin : g_copies
    assign tag_in_data[node] = u_merge.g_node[node].u_node.u_buffer.valid_q &&
        u_merge.g_node[node].u_node.u_buffer.data_q.pileup;
    assign tag_in_spare[node] = u_merge.g_node[node].u_node.u_buffer.spare_valid_q &&
        u_merge.g_node[node].u_node.u_buffer.spare_q.pileup;
  end

  always_comb begin
    tag_copies = '0;
    for (int node = 1; node < NumLinks; node++) begin
      tag_copies += 3'(tag_in_data[node]) + 3'(tag_in_spare[node]);
    end
  end

  // previous output and watermark
  bound_t last_out_q;
  bound_t last_wmark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_out_q   <= '0;
      last_wmark_q <= '0;
    end else begin
      if (out_valid && out_ready_i) begin
        last_out_q <= '{valid: 1'b1, offset: out.raw_time[OffsetW-1:0]};
      end
      last_wmark_q <= '{valid: out_wmark.valid, offset: out_wmark.value[OffsetW-1:0]};
    end
  end

  // progress while the earliest bound over the links is a head
  logic              all_bounded;
  logic              head_first;
  logic              stuck;
  logic [StuckW-1:0] stuck_q;

  always_comb begin
    all_bounded = 1'b1;
    head_first  = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      logic first;
      all_bounded &= leaf_valid_i[link] || wmark_valid_i[link];
      first = leaf_valid_i[link];
      for (int other = 0; other < NumLinks; other++) begin
        if (other != link) begin
          if (leaf_valid_i[other]) begin
            first &= !time_before(leaf[other].raw_time, leaf[link].raw_time);
          end else begin
            first &= !time_before(leaf_wmark[other].value, leaf[link].raw_time);
          end
        end
      end
      head_first |= first;
    end
  end

  assign stuck = out_ready_i && all_bounded && head_first && !out_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_q <= '0;
    end else if (!stuck) begin
      stuck_q <= '0;
    end else if (stuck_q != StuckW'(ProgressBound)) begin
      stuck_q <= stuck_q + 1'b1;
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      if (out_valid) begin
        assert (out_high);
      end
      if (out_wmark.valid) begin
        assert (out_wmark.value[TimeW-1:OffsetW] == High);
      end
      if (out_valid && out_ready_i && last_out_q.valid) begin
        assert (out.raw_time[OffsetW-1:0] >= last_out_q.offset);
      end
      if (out_valid && out_ready_i && out_wmark.valid) begin
        assert (!time_before(out.raw_time, out_wmark.value));
      end
      if (last_wmark_q.valid) begin
        assert (out_wmark.valid && out_wmark.value[OffsetW-1:0] >= last_wmark_q.offset);
      end
      if (out_valid && out.pileup) begin
        assert (tag_in_q && !tag_out_q && out_bits == tag_bits_q);
      end
      assert (tag_copies == 3'(tag_in_q && !tag_out_q));
      assert (stuck_q < StuckW'(ProgressBound));
    end
  end

  // reachability of the checked cases
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (tag_out_q && out_valid && out_ready_i && last_out_q.valid);
      cover (stuck_q != '0 && out_valid);
    end
  end
`endif

endmodule
