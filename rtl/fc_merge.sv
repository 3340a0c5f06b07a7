module fc_merge
  import fc_pkg::*;
#(
    parameter int unsigned NumLinks = 32
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [NumLinks-1:0] joined_i,
    input  wmark_t      [NumLinks-1:0] last_arrival_i,
    input  logic        [NumLinks-1:0] blocked_i,
    input  logic        [NumLinks-1:0] arrival_i,
    output wmark_t                     latest_o,
    input  logic        [NumLinks-1:0] leaf_valid_i,
    input  raw_single_t [NumLinks-1:0] leaf_i,
    output logic        [NumLinks-1:0] leaf_ready_o,
    input  wmark_t      [NumLinks-1:0] leaf_wmark_i,
    output logic                       out_valid_o,
    output raw_single_t                out_o,
    input  logic                       out_ready_i,
    output wmark_t                     out_wmark_o
);

  `include "fc_assert.svh"

  localparam int unsigned HeapSize = 2 * NumLinks;
  localparam int unsigned Levels = $clog2(NumLinks);
  localparam int unsigned StallDelay = Levels + 3;

  // heap order with the root at 1, the children of n at 2n and 2n+1, and link k at NumLinks+k
  logic        [HeapSize-1:1] tree_valid;
  raw_single_t [HeapSize-1:1] tree_single;
  logic        [HeapSize-1:1] tree_ready;
  logic        [HeapSize-1:1] tree_active;
  wmark_t      [HeapSize-1:1] tree_wmark;

  // leaves
  for (genvar link = 0; link < NumLinks; link++) begin : g_leaf
    assign tree_valid[NumLinks+link] = leaf_valid_i[link] && joined_i[link];
    assign tree_single[NumLinks+link] = leaf_i[link];
    assign tree_active[NumLinks+link] = joined_i[link];
    assign tree_wmark[NumLinks+link] = leaf_wmark_i[link];
    assign leaf_ready_o[link] = tree_ready[NumLinks+link];
  end

  // sort tree
  for (genvar node = 1; node < NumLinks; node++) begin : g_node
    fc_merge_node u_node (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .left_valid_i  (tree_valid[2*node]),
        .left_i        (tree_single[2*node]),
        .left_ready_o  (tree_ready[2*node]),
        .left_active_i (tree_active[2*node]),
        .left_wmark_i  (tree_wmark[2*node]),
        .right_valid_i (tree_valid[2*node+1]),
        .right_i       (tree_single[2*node+1]),
        .right_ready_o (tree_ready[2*node+1]),
        .right_active_i(tree_active[2*node+1]),
        .right_wmark_i (tree_wmark[2*node+1]),
        .out_valid_o   (tree_valid[node]),
        .out_o         (tree_single[node]),
        .out_ready_i   (tree_ready[node]),
        .out_active_o  (tree_active[node]),
        .out_wmark_o   (tree_wmark[node])
    );
  end

  assign out_valid_o = tree_valid[1];
  assign out_o = tree_single[1];
  assign tree_ready[1] = out_ready_i;

  // output watermark, held when the root bound falls back
  wmark_t out_wmark_q;
  logic   root_ahead;

  assign root_ahead = tree_active[1] && tree_wmark[1].valid && (!out_wmark_q.valid || time_before(
      out_wmark_q.value, tree_wmark[1].value
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wmark_q <= '0;
    end else if (root_ahead) begin
      out_wmark_q <= tree_wmark[1];
    end
  end

  assign out_wmark_o = out_wmark_q;

  // latest new P over the links, each P present for one cycle
  wmark_t [HeapSize-1:1] peak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q <= '0;
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        peak_q[NumLinks+link] <= last_arrival_i[link];
      end
      for (int node = 1; node < NumLinks; node++) begin
        if (!peak_q[2*node].valid || (peak_q[2*node+1].valid && time_before(
                peak_q[2*node].value, peak_q[2*node+1].value
            ))) begin
          peak_q[node] <= peak_q[2*node+1];
        end else begin
          peak_q[node] <= peak_q[2*node];
        end
      end
    end
  end

  // stall advance, delayed to meet the P values of the same cycle at the ports
  wmark_t                  peak_top_q;
  time_t                   peak_back_q;
  logic   [StallDelay-1:0] stall_q;
  wmark_t                  latest_q;
  wmark_t                  latest_d;
  time_t                   latest_step;
  logic                    peak_after_latest;
  logic                    peak_after_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_top_q <= '0;
      peak_back_q <= '0;
      stall_q <= '0;
    end else begin
      peak_top_q <= peak_q[1];
      peak_back_q <= peak_q[1].value - time_t'(StallAdvance);
      stall_q <= {stall_q[StallDelay-2:0], !(|arrival_i) && |blocked_i};
    end
  end

  assign latest_step = latest_q.value + time_t'(StallAdvance);
  assign peak_after_latest = time_before(latest_q.value, peak_top_q.value);
  assign peak_after_step = time_before(latest_q.value, peak_back_q);

  always_comb begin
    latest_d = latest_q;
    if (!latest_q.valid) begin
      latest_d = peak_top_q;
    end else if (stall_q[StallDelay-1]) begin
      latest_d.value = (peak_top_q.valid && peak_after_step) ? peak_top_q.value : latest_step;
    end else if (peak_top_q.valid && peak_after_latest) begin
      latest_d.value = peak_top_q.value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
    end else begin
      latest_q <= latest_d;
    end
  end

  assign latest_o = latest_q;

  `FC_COVER(cov_merge_stall_advance, latest_q.valid && stall_q[StallDelay-1])

  // checks
`ifndef SYNTHESIS
  wmark_t last_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_out_q <= '0;
    end else if (out_valid_o && out_ready_i) begin
      last_out_q <= '{valid: 1'b1, value: out_o.raw_time};
    end
  end
`endif

  `FC_ASSERT(merge_out_order, out_valid_o && out_ready_i && last_out_q.valid |-> !time_before(
                              out_o.raw_time, last_out_q.value))
  `FC_ASSERT(merge_out_above_wmark,
             out_valid_o && out_ready_i && out_wmark_q.valid |-> !time_before(out_o.raw_time,
                                                                              out_wmark_q.value))
  `FC_ASSERT(merge_wmark_monotone, out_wmark_q.valid |=> out_wmark_q.valid && !time_before(
                                   out_wmark_q.value, $past(out_wmark_q.value)))
  `FC_ASSERT(merge_latest_monotone, latest_q.valid |=> latest_q.valid && !time_before(
                                    latest_q.value, $past(latest_q.value)))
  `FC_ASSERT(merge_leaf_joined, |(leaf_ready_o & ~joined_i) == 1'b0)
  `FC_ASSERT_HANDSHAKE(merge_out, out_valid_o, out_ready_i, out_o)

  `FC_ASSERT_INIT(merge_links_param,
                  NumLinks >= 2 && NumLinks <= MaxLinks && (NumLinks & (NumLinks - 1)) == 0)

endmodule
