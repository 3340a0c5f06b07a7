module fc_dig_collect_check
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Channels = 2,
    parameter int unsigned OffsetW = 3,
    parameter int unsigned ProgressBound = 4
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [Channels-1:0]              in_valid_i,
    input logic [Channels-1:0][OffsetW-1:0] in_offset_i,
    input logic [Channels-1:0]              in_tag_i,
    input logic [Channels-1:0]              wmark_valid_i,
    input logic [Channels-1:0][OffsetW-1:0] wmark_offset_i,
    input logic                             out_ready_i
);

  localparam int unsigned HighW = TimeW - OffsetW;
  localparam int unsigned AgeW = $clog2(ProgressBound + 2);
  localparam int unsigned Levels = (Channels <= 4) ? 1 : (Channels <= 16) ? 2 : 3;

  // every time shares one upper part, past 2^47, so the modulo compare is exact
  localparam logic [HighW-1:0] High = {1'b1, (HighW - 1)'(0)} | HighW'(10);

  queue_entry_t [Channels-1:0] in_record;
  wmark_t       [Channels-1:0] in_wmark;
  logic         [Channels-1:0] in_ready;
  logic                        out_valid;
  chan_record_t                out_record;
  wmark_t                      out_wmark;

  // the tree fills in the channel number, and the tag rides in the pile-up bit
  for (genvar channel = 0; channel < Channels; channel++) begin : g_in
    assign in_record[channel] = '{
            sample_time: {High, in_offset_i[channel]},
            cfd_before: '0,
            cfd_after: '0,
            energy_sum: '0,
            energy_shift: '0,
            pileup: in_tag_i[channel]
        };
    assign in_wmark[channel].valid = wmark_valid_i[channel];
    assign in_wmark[channel].value = {High, wmark_offset_i[channel]};
  end

  fc_dig_collect #(
      .Channels(Channels)
  ) u_collect (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_i       (in_record),
      .in_wmark_i (in_wmark),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_o      (out_record),
      .out_wmark_o(out_wmark)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
`ifdef READY
    assume (out_ready_i);
`endif
  end

  // queue contract: held until taken, never below a watermark its channel has given
  typedef struct packed {
    logic               tag;
    logic [OffsetW-1:0] offset;
  } item_bits_t;

  typedef struct packed {
    logic               valid;
    logic [OffsetW-1:0] offset;
  } bound_t;

  item_bits_t [Channels-1:0] in_bits;
  logic       [Channels-1:0] held_q;
  item_bits_t [Channels-1:0] held_bits_q;
  bound_t     [Channels-1:0] floor_q;

  for (genvar channel = 0; channel < Channels; channel++) begin : g_contract
    assign in_bits[channel] = '{tag: in_tag_i[channel], offset: in_offset_i[channel]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[channel] <= 1'b0;
        held_bits_q[channel] <= '0;
        floor_q[channel] <= '0;
      end else begin
        held_q[channel] <= in_valid_i[channel] && !in_ready[channel];
        held_bits_q[channel] <= in_bits[channel];
        if (wmark_valid_i[channel] && (!floor_q[channel].valid ||
                                       floor_q[channel].offset < wmark_offset_i[channel])) begin
          floor_q[channel] <= '{valid: 1'b1, offset: wmark_offset_i[channel]};
        end
      end
    end

    always_comb begin
      if (held_q[channel]) begin
        assume (in_valid_i[channel] && in_bits[channel] == held_bits_q[channel]);
      end
      if (in_valid_i[channel] && floor_q[channel].valid) begin
        assume (in_offset_i[channel] >= floor_q[channel].offset);
      end
      if (in_valid_i[channel] && wmark_valid_i[channel]) begin
        assume (in_offset_i[channel] >= wmark_offset_i[channel]);
      end
    end
  end

  // one tagged record between resets
  logic                tag_offered;
  logic                tag_in_q;
  logic                tag_out_q;
  logic [ChannelW-1:0] tag_channel_q;
  logic [ OffsetW-1:0] tag_offset_q;
  logic [    AgeW-1:0] tag_age_q;
  logic                tag_waiting;
  logic [         2:0] tag_copies;

  always_comb begin
    tag_offered = 1'b0;
    for (int channel = 0; channel < Channels; channel++) begin
      if (in_valid_i[channel] && in_tag_i[channel]) begin
        assume (!tag_in_q && !tag_offered);
        tag_offered = 1'b1;
      end
    end
  end

  assign tag_waiting = tag_offered || (tag_in_q && !tag_out_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_in_q <= 1'b0;
      tag_out_q <= 1'b0;
      tag_channel_q <= '0;
      tag_offset_q <= '0;
      tag_age_q <= '0;
    end else begin
      for (int channel = 0; channel < Channels; channel++) begin
        if (in_valid_i[channel] && in_ready[channel] && in_tag_i[channel]) begin
          tag_in_q <= 1'b1;
          tag_channel_q <= ChannelW'(channel);
          tag_offset_q <= in_offset_i[channel];
        end
      end
      if (out_valid && out_ready_i && out_record.pileup) begin
        tag_out_q <= 1'b1;
      end
      if (tag_waiting && tag_age_q != '1) begin
        tag_age_q <= tag_age_q + 1'b1;
      end
    end
  end

  always_comb begin
    tag_copies = '0;
    for (int level = 1; level <= Levels; level++) begin
      for (int node = 0; node < Channels; node++) begin
        tag_copies += 3'(u_collect.level_valid[level][node] &&
                         u_collect.level_data[level][node].pileup);
      end
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      if (out_valid) begin
        assert (out_record.sample_time[TimeW-1:OffsetW] == High &&
                32'(out_record.channel) < Channels && out_record.cfd_before == '0 &&
                out_record.cfd_after == '0 && out_record.energy_sum == '0 &&
                out_record.energy_shift == '0);
      end
      if (out_valid && out_record.pileup) begin
        assert (tag_in_q && !tag_out_q && out_record.channel == tag_channel_q &&
                out_record.sample_time[OffsetW-1:0] == tag_offset_q);
      end
      assert (tag_copies == 3'(tag_in_q && !tag_out_q));
      if (out_wmark.valid) begin
        assert (out_wmark.value[TimeW-1:OffsetW] == High);
        for (int channel = 0; channel < Channels; channel++) begin
          assert (floor_q[channel].valid &&
                  out_wmark.value[OffsetW-1:0] <= floor_q[channel].offset);
        end
      end
      if (out_valid && out_wmark.valid) begin
        assert (out_record.sample_time[OffsetW-1:0] >= out_wmark.value[OffsetW-1:0]);
      end
`ifdef READY
      assert (tag_age_q < AgeW'(ProgressBound));
`endif
    end
  end

  // reachability of the checked cases
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (tag_out_q && tag_age_q == AgeW'(ProgressBound - 1));
      cover (tag_out_q && out_valid && !out_ready_i);
    end
  end
`endif

endmodule
