module fc_dig_collect
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Channels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // channel queues
    input  logic         [Channels-1:0] in_valid_i,
    output logic         [Channels-1:0] in_ready_o,
    input  queue_entry_t [Channels-1:0] in_i,
    input  wmark_t       [Channels-1:0] in_wmark_i,

    // toward interpolation
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output chan_record_t out_o,
    output wmark_t       out_wmark_o
);

  `include "fc_assert.svh"

  localparam int unsigned Fanin = 4;
  localparam int unsigned Levels = (Channels <= 4) ? 1 : (Channels <= 16) ? 2 : (Channels <= 64) ?
      3 : 4;

  function automatic int unsigned width_at(input int unsigned level);
    int unsigned width;
    width = Channels;
    for (int unsigned step = 0; step < level; step++) begin
      width = (width + Fanin - 1) / Fanin;
    end
    return width;
  endfunction

  // level 0 is the channel queues, level Levels the root's output
  logic         level_valid[Levels+1][Channels];
  logic         level_ready[Levels+1][Channels]  /* verilator split_var */;
  chan_record_t level_data [Levels+1][Channels];
  wmark_t       level_wmark[Levels+1][Channels];

  // the nodes fill in the channel number, two bits per level
  for (genvar channel = 0; channel < Channels; channel++) begin : g_leaf
    assign level_valid[0][channel] = in_valid_i[channel];
    assign level_data[0][channel] = '{
            channel: '0,
            sample_time: in_i[channel].sample_time,
            cfd_before: in_i[channel].cfd_before,
            cfd_after: in_i[channel].cfd_after,
            energy_sum: in_i[channel].energy_sum,
            energy_shift: in_i[channel].energy_shift,
            pileup: in_i[channel].pileup
        };
    assign level_wmark[0][channel] = in_wmark_i[channel];
    assign in_ready_o[channel] = level_ready[0][channel];
  end

  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = width_at(level);
    localparam int unsigned Below = width_at(level - 1);

    for (genvar node = 0; node < Nodes; node++) begin : g_node
      logic         [Fanin-1:0] child_valid;
      // verilator lint_off UNUSEDSIGNAL
      // a padded child is never granted, so its ready goes nowhere
      logic         [Fanin-1:0] child_ready;
      // verilator lint_on UNUSEDSIGNAL
      chan_record_t [Fanin-1:0] child_data;
      wmark_t       [Fanin-1:0] child_wmark;

      // missing children repeat the first child's watermark, which leaves the minimum unchanged
      for (genvar child = 0; child < Fanin; child++) begin : g_child
        if (node * Fanin + child < Below) begin : g_real
          assign child_valid[child] = level_valid[level-1][node*Fanin+child];
          assign child_data[child] = level_data[level-1][node*Fanin+child];
          assign child_wmark[child] = level_wmark[level-1][node*Fanin+child];
          assign level_ready[level-1][node*Fanin+child] = child_ready[child];
        end else begin : g_pad
          assign child_valid[child] = 1'b0;
          assign child_data[child]  = '0;
          assign child_wmark[child] = level_wmark[level-1][node*Fanin];
        end
      end

      fc_dig_collect_node #(
          .Fanin(Fanin),
          .Level(level)
      ) u_node (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .in_valid_i (child_valid),
          .in_ready_o (child_ready),
          .in_i       (child_data),
          .in_wmark_i (child_wmark),
          .out_valid_o(level_valid[level][node]),
          .out_ready_i(level_ready[level][node]),
          .out_o      (level_data[level][node]),
          .out_wmark_o(level_wmark[level][node])
      );
    end

    for (genvar unused = Nodes; unused < Channels; unused++) begin : g_unused
      assign level_valid[level][unused] = 1'b0;
      assign level_ready[level][unused] = 1'b0;
      assign level_data[level][unused]  = '0;
      assign level_wmark[level][unused] = '0;
    end
  end

  assign level_ready[Levels][0] = out_ready_i;

  assign out_valid_o = level_valid[Levels][0];
  assign out_o = level_data[Levels][0];
  assign out_wmark_o = level_wmark[Levels][0];

  // checks
  `FC_ASSERT_INIT(collect_channels, Channels >= 2 && Channels <= MaxChannels)
  `FC_ASSERT_HANDSHAKE(collect_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(collect_out_bound, out_valid_o && out_wmark_o.valid |-> !time_before(
                                out_o.sample_time, out_wmark_o.value))
  `FC_COVER(cov_collect_stall, out_valid_o && !out_ready_i && in_valid_i != '0)

endmodule
