module fc_dig_collect_node
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Fanin = 4,
    parameter int unsigned Level = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [Fanin-1:0] in_valid_i,
    output logic         [Fanin-1:0] in_ready_o,
    input  chan_record_t [Fanin-1:0] in_i,
    input  wmark_t       [Fanin-1:0] in_wmark_i,

    output logic         out_valid_o,
    input  logic         out_ready_i,
    output chan_record_t out_o,
    output wmark_t       out_wmark_o
);

  `include "fc_assert.svh"

  localparam int unsigned PointerW = $clog2(Fanin);
  localparam int unsigned DigitLsb = (Level - 1) * PointerW;

  function automatic wmark_t wmark_min(input wmark_t a, input wmark_t b);
    wmark_t lower;
    lower.valid = a.valid && b.valid;
    lower.value = time_before(b.value, a.value) ? b.value : a.value;
    return lower;
  endfunction

  logic         [   Fanin-1:0] grant;
  logic         [PointerW-1:0] pointer_q;
  logic                        take;
  logic                        stay;
  logic                        out_valid_q;
  chan_record_t                out_q;
  wmark_t       [         1:0] pair_wmark_q;
  wmark_t                      node_wmark;
  wmark_t                      wmark_q;

  // round robin from the child after the last one served
  always_comb begin
    grant = '0;
    for (int unsigned offset = 0; offset < Fanin; offset++) begin
      if (grant == '0 && in_valid_i[pointer_q+PointerW'(offset)]) begin
        grant[pointer_q+PointerW'(offset)] = 1'b1;
      end
    end
  end

  assign take = !out_valid_q || out_ready_i;
  assign stay = out_valid_q && !out_ready_i;
  assign in_ready_o = take ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      pointer_q   <= '0;
    end else if (take) begin
      out_valid_q <= in_valid_i != '0;
      for (int unsigned child = 0; child < Fanin; child++) begin
        if (grant[child]) begin
          pointer_q <= PointerW'(child + 1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int unsigned child = 0; child < Fanin; child++) begin
        if (grant[child]) begin
          out_q <= in_i[child];
          out_q.channel[DigitLsb+:PointerW] <= PointerW'(child);
        end
      end
    end
  end

  // The watermark takes two cycles, one compare level in each. A newly taken record is covered by
  // its child's earlier watermark, so only a record that stays needs its own time in the minimum.
  always_comb begin
    node_wmark = wmark_min(pair_wmark_q[0], pair_wmark_q[1]);
    if (stay && time_before(out_q.sample_time, node_wmark.value)) begin
      node_wmark.value = out_q.sample_time;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_wmark_q <= '0;
      wmark_q <= '0;
    end else begin
      pair_wmark_q[0] <= wmark_min(in_wmark_i[0], in_wmark_i[1]);
      pair_wmark_q[1] <= wmark_min(in_wmark_i[2], in_wmark_i[3]);
      wmark_q <= node_wmark;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign out_wmark_o = wmark_q;

  `FC_ASSERT_INIT(node_fanin, Fanin == 4)
  `FC_ASSERT_INIT(node_level, Level >= 1 && DigitLsb + PointerW <= ChannelW)
  `FC_ASSERT(node_one_grant, $onehot0(grant))
  `FC_ASSERT(node_grant_valid, (grant & ~in_valid_i) == '0)
  `FC_ASSERT_HANDSHAKE(node_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(node_wmark_bound, out_valid_o && out_wmark_o.valid |-> !time_before(
                               out_o.sample_time, out_wmark_o.value))

  `FC_COVER(cov_node_stall, stay && in_valid_i != '0)
  `FC_COVER(cov_node_wmark_held, stay && time_before(out_q.sample_time, wmark_min(
                                                     pair_wmark_q[0], pair_wmark_q[1]).value))

endmodule
