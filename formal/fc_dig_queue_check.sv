module fc_dig_queue_check
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned OffsetW = 3
) (
    input logic       clk_i,
    input logic       rst_ni,
    input sample_t    sample_i,
    input cycle_t     cycle_i,
    input logic       enable_i,
    input pulse_cfg_t pulse_cfg_i,
    input chan_cfg_t  chan_cfg_i,
    input logic       record_ready_i
);

  localparam int unsigned HighW = TimeW - CycleShift - OffsetW;
  localparam int unsigned CountW = $clog2(RecordQueueDepth + 1);

  // Channel times are whole cycles. Every time shares one upper part, past 2^47, so the modulo
  // compare is exact, and the free bits are the low bits of the cycle.
  localparam logic [HighW-1:0] High = {1'b1, (HighW - 1)'(0)} | HighW'(12);

  function automatic logic in_window(input time_t value);
    return value[TimeW-1-:HighW] == High && value[CycleShift-1:0] == '0;
  endfunction

  function automatic logic [OffsetW-1:0] offset(input time_t value);
    return value[CycleShift+:OffsetW];
  endfunction

  sample_t      baseline;
  logic         record_valid;
  queue_entry_t record;
  wmark_t       wmark;
  chan_count_t  count;

  // The script cuts the pulse logic off at keep, found_q, found_time_q and finish_flag, so the
  // queue sees a free record of any time in any cycle.
  fc_dig_channel u_channel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_i      (sample_i),
      .cycle_i       (cycle_i),
      .enable_i      (enable_i),
      .pulse_cfg_i   (pulse_cfg_i),
      .chan_cfg_i    (chan_cfg_i),
      .baseline_o    (baseline),
      .record_valid_o(record_valid),
      .record_ready_i(record_ready_i),
      .record_o      (record),
      .wmark_o       (wmark),
      .count_o       (count)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // pulse side
  logic               push;
  logic               tag_push;
  logic [OffsetW-1:0] push_offset;

  assign push = u_channel.push;
  assign tag_push = push && u_channel.finish_flag;
  assign push_offset = offset(u_channel.found_time_q);

  // a record is kept only for a pulse whose crossing was found
  always_comb begin
    assume (!u_channel.keep || u_channel.found_q);
    assume (in_window(u_channel.found_time_q));
    assume (in_window(u_channel.bound_time));
  end

  // one tagged record between resets
  logic               tag_in_q;
  logic               tag_out_q;
  logic [OffsetW-1:0] tag_offset_q;
  logic [        2:0] tag_copies;
  logic [ CountW-1:0] count_q;
  logic               pop;

  assign count_q = u_channel.count_q;
  assign pop = record_valid && record_ready_i;

  always_comb begin
    if (tag_push) assume (!tag_in_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_in_q <= 1'b0;
      tag_out_q <= 1'b0;
      tag_offset_q <= '0;
    end else begin
      if (tag_push) begin
        tag_in_q <= 1'b1;
        tag_offset_q <= push_offset;
      end
      if (pop && record.pileup) begin
        tag_out_q <= 1'b1;
      end
    end
  end

  always_comb begin
    tag_copies = '0;
    for (int entry = 0; entry < RecordQueueDepth; entry++) begin
      tag_copies += 3'(CountW'(entry) < count_q && u_channel.entry_q[entry].pileup);
    end
  end

  // output held until taken
  logic         hold_q;
  queue_entry_t hold_record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_record_q <= '0;
    end else begin
      hold_q <= record_valid && !record_ready_i;
      hold_record_q <= record;
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      assert (count_q <= CountW'(RecordQueueDepth));
      assert (record_valid == (count_q != '0));
      if (push) begin
        assert (count_q < CountW'(RecordQueueDepth) || pop);
      end
      if (hold_q) begin
        assert (record_valid && record == hold_record_q);
      end
      if (record_valid) begin
        assert (in_window(record.sample_time));
      end
      if (record_valid && record.pileup) begin
        assert (tag_in_q && !tag_out_q && offset(record.sample_time) == tag_offset_q);
      end
      assert (tag_copies == 3'(tag_in_q && !tag_out_q));
      if (wmark.valid && count_q != '0) begin
        assert (in_window(wmark.value) && offset(record.sample_time) >= offset(wmark.value));
      end
      if (wmark.valid && count_q == CountW'(2)) begin
        assert (offset(u_channel.entry_q[1].sample_time) >= offset(wmark.value));
      end
    end
  end

  // reachability of the checked cases
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (tag_out_q && count_q == CountW'(2));
      cover (u_channel.keep && !push);
      cover (push && pop && count_q == CountW'(1));
    end
  end
`endif

endmodule
