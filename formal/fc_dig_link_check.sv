module fc_dig_link_check
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Depth   = 2,
    parameter int unsigned OffsetW = 3,
    parameter int unsigned Shift   = 12
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          enable_i,
    input logic                          enable_rising_i,
    input logic [HeartbeatIntervalW-1:0] interval_i,
    input logic                          in_valid_i,
    input logic [           OffsetW-1:0] in_offset_i,
    input logic [                   1:0] in_index_i,
    input logic                          in_tag_i,
    input logic                          floor_valid_i,
    input logic [           OffsetW-1:0] floor_offset_i,
    input logic                          link_tready_i
);

  localparam int unsigned HighW = TimeW - LowTimeW;

  // Times are Base plus an offset in steps of 2^Shift, all inside one 2^37 block, so a single's
  // full time is its 37 low bits under the upper part of Base. The steps reach past 2^14, so the
  // link has to bridge.
  localparam time_t Base = {1'b1, (TimeW - 1)'(0)} | time_t'(5);
  localparam logic [HighW-1:0] High = Base[TimeW-1:LowTimeW];

  function automatic time_t at(input logic [OffsetW-1:0] offset);
    return Base + (time_t'(offset) << Shift);
  endfunction

  dig_single_t             in_single;
  wmark_t                  in_floor;
  logic                    in_ready;
  logic                    link_tvalid;
  logic        [BeatW-1:0] link_tdata;
  wmark_t                  heartbeat_time;
  logic                    heartbeat_sent;

  assign in_single = '{
          single_time: at(in_offset_i),
          local_index: LocalW'(in_index_i),
          energy: '0,
          pileup: in_tag_i,
          reserved: 1'b0
      };
  assign in_floor.valid = floor_valid_i;
  assign in_floor.value = at(floor_offset_i);

  fc_dig_link #(
      .Depth(Depth)
  ) u_link (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .enable_rising_i (enable_rising_i),
      .interval_i      (interval_i),
      .in_valid_i      (in_valid_i),
      .in_ready_o      (in_ready),
      .in_i            (in_single),
      .in_floor_i      (in_floor),
      .link_tvalid_o   (link_tvalid),
      .link_tready_i   (link_tready_i),
      .link_tdata_o    (link_tdata),
      .heartbeat_time_o(heartbeat_time),
      .heartbeat_sent_o(heartbeat_sent)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // merge contract: held until taken, in key order, at or above the floor and the heartbeat presented
  typedef struct packed {
    logic               tag;
    logic [1:0]         index;
    logic [OffsetW-1:0] offset;
  } item_bits_t;

  item_bits_t in_bits;
  logic       held_q;
  item_bits_t held_bits_q;
  logic       accepted_q;
  item_bits_t accepted_bits_q;

  assign in_bits = '{tag: in_tag_i, index: in_index_i, offset: in_offset_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_bits_q <= '0;
      accepted_q <= 1'b0;
      accepted_bits_q <= '0;
    end else begin
      held_q <= in_valid_i && !in_ready;
      held_bits_q <= in_bits;
      if (in_valid_i && in_ready) begin
        accepted_q <= 1'b1;
        accepted_bits_q <= in_bits;
      end
    end
  end

  always_comb begin
    if (held_q) assume (in_valid_i && in_bits == held_bits_q);
    if (in_valid_i && accepted_q) begin
      assume (in_offset_i > accepted_bits_q.offset ||
              (in_offset_i == accepted_bits_q.offset && in_index_i >= accepted_bits_q.index));
    end
    if (in_valid_i && floor_valid_i) assume (in_offset_i >= floor_offset_i);
    if (in_valid_i && heartbeat_time.valid) begin
      assume (!time_before(in_single.single_time, heartbeat_time.value));
    end
    if (enable_i) begin
      assume (32'(interval_i) >= MinHeartbeatInterval && 32'(interval_i) <= MaxHeartbeatInterval);
    end
    if (enable_rising_i) assume (!enable_i);
  end

  // one tagged single between resets
  logic tag_in_q;
  logic tag_out_q;
  logic [OffsetW-1:0] tag_offset_q;
  logic [1:0] tag_index_q;

  always_comb begin
    if (in_valid_i && in_tag_i) assume (!tag_in_q);
  end

  // beat as the receiver sees it
  beat_single_t    beat_single;
  beat_heartbeat_t beat_heartbeat;
  logic            beat_is_heartbeat;
  time_t           beat_time;
  logic            beat_new;
  logic            presented_q;
  logic            taken_q;

  assign beat_single = beat_single_t'(link_tdata);
  assign beat_heartbeat = beat_heartbeat_t'(link_tdata);
  assign beat_is_heartbeat = beat_single.kind == BeatHeartbeat;
  assign beat_time = beat_is_heartbeat ? beat_heartbeat.module_time : {High, beat_single.time_low};
  assign beat_new = link_tvalid && (!presented_q || taken_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_in_q <= 1'b0;
      tag_out_q <= 1'b0;
      tag_offset_q <= '0;
      tag_index_q <= '0;
      presented_q <= 1'b0;
      taken_q <= 1'b0;
    end else begin
      if (in_valid_i && in_ready && in_tag_i) begin
        tag_in_q <= 1'b1;
        tag_offset_q <= in_offset_i;
        tag_index_q <= in_index_i;
      end
      if (link_tvalid && link_tready_i && !beat_is_heartbeat && beat_single.pileup) begin
        tag_out_q <= 1'b1;
      end
      presented_q <= link_tvalid;
      taken_q <= link_tready_i;
    end
  end

  // previous beat and previous heartbeat since ENABLE last rose
  logic enable_q;
  logic restart;
  wmark_t last_beat_q;
  wmark_t last_heartbeat_q;
  logic last_single_q;
  logic [1:0] last_index_q;
  time_t step;

  assign restart = enable_i && !enable_q;
  assign step = beat_time - last_beat_q.value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      last_beat_q <= '0;
      last_heartbeat_q <= '0;
      last_single_q <= 1'b0;
      last_index_q <= '0;
    end else begin
      enable_q <= enable_i;
      if (restart) begin
        last_beat_q.valid <= 1'b0;
        last_heartbeat_q.valid <= 1'b0;
      end else if (beat_new) begin
        last_beat_q   <= '{valid: 1'b1, value: beat_time};
        last_single_q <= !beat_is_heartbeat;
        last_index_q  <= beat_single.local_index[1:0];
        if (beat_is_heartbeat) begin
          last_heartbeat_q <= '{valid: 1'b1, value: beat_time};
        end
      end
    end
  end

  // held beat
  logic             hold_q;
  logic [BeatW-1:0] hold_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_data_q <= '0;
    end else begin
      hold_q <= link_tvalid && !link_tready_i;
      hold_data_q <= link_tdata;
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      if (hold_q) begin
        assert (link_tvalid && link_tdata == hold_data_q);
      end
      if (link_tvalid) begin
        assert (beat_single.kind == BeatSingle || beat_is_heartbeat);
      end
      if (link_tvalid && beat_is_heartbeat) begin
        assert (beat_heartbeat.reserved == '0 && beat_time[TimeW-1:LowTimeW] == High);
      end
      if (beat_new && !last_beat_q.valid) begin
        assert (beat_is_heartbeat);
      end
      if (beat_new && last_beat_q.valid) begin
        assert (!step[TimeW-1] && step < time_t'(1 << 14));
      end
      if (beat_new && !beat_is_heartbeat && last_beat_q.valid && last_single_q && step == '0) begin
        assert (beat_single.local_index[1:0] >= last_index_q);
      end
      if (link_tvalid && last_heartbeat_q.valid) begin
        assert (!time_before(beat_time, last_heartbeat_q.value));
      end
      if (link_tvalid && !beat_is_heartbeat) begin
        assert (beat_single.local_index[LocalW-1:2] == '0 && beat_single.energy == '0 &&
                !beat_single.reserved);
      end
      if (link_tvalid && !beat_is_heartbeat && beat_single.pileup) begin
        assert (tag_in_q && !tag_out_q && beat_time == at(tag_offset_q) &&
                beat_single.local_index[1:0] == tag_index_q);
      end
    end
  end

  // reachability of the checked cases
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (tag_out_q && last_heartbeat_q.valid && beat_new && !beat_is_heartbeat);
      cover (beat_new && beat_is_heartbeat && last_beat_q.valid && step == time_t'((1 << 14) - 1));
      cover (beat_new && beat_is_heartbeat && last_beat_q.valid && step != '0 &&
             last_heartbeat_q.valid);
    end
  end
`endif

endmodule
