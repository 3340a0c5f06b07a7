module fc_dig_link
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Depth = OutputDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // settings
    input logic                          enable_i,
    input logic                          enable_rising_i,
    input logic [HeartbeatIntervalW-1:0] interval_i,

    // merged stream
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  dig_single_t in_i,
    input  wmark_t      in_floor_i,

    // link manager
    output logic             link_tvalid_o,
    input  logic             link_tready_i,
    output logic [BeatW-1:0] link_tdata_o,

    output wmark_t heartbeat_time_o,
    output logic   heartbeat_sent_o,
    output logic   single_held_o
);

  `include "fc_assert.svh"

  // largest step between two beats that the Fuchu-CDU accepts, less one
  localparam time_t MaxStep = time_t'((1 << 14) - 1);

  // output buffer
  logic                              buffer_valid;
  logic                              buffer_pop;
  dig_single_t                       buffer_head;
  logic        [$clog2(Depth+1)-1:0] buffer_count;

  fc_fifo #(
      .T    (dig_single_t),
      .Depth(Depth)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_i),
      .out_valid_o(buffer_valid),
      .out_ready_i(buffer_pop),
      .out_data_o (buffer_head),
      .count_o    (buffer_count)
  );

  // heartbeat schedule
  logic                          enable_q;
  logic [HeartbeatIntervalW-1:0] countdown_q;
  logic                          due;
  logic                          waiting_q;

  assign due = enable_i && (!enable_q || countdown_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      countdown_q <= '0;
    end else begin
      enable_q <= enable_i;
      if (due) begin
        countdown_q <= interval_i - 1'b1;
      end else if (countdown_q != '0) begin
        countdown_q <= countdown_q - 1'b1;
      end
    end
  end

  // Enabling restarts the link, so beats sent before it no longer bound the first heartbeat, and no
  // single leaves before that heartbeat. This lets a link restarted after a time load take the new
  // time at once.
  logic restart;
  logic last_known;
  logic last_valid_q;

  assign restart = enable_i && !enable_q;
  assign last_known = last_valid_q && !restart;

  // heartbeat time, held to the last beat and one legal step above it
  time_t last_q;
  time_t lowest;
  time_t above_last;
  time_t heartbeat_time;
  logic  far_ahead;

  always_comb begin
    lowest = in_floor_i.value;
    if (buffer_valid && time_before(buffer_head.single_time, lowest)) begin
      lowest = buffer_head.single_time;
    end
  end

  assign above_last = lowest - last_q;

  always_comb begin
    heartbeat_time = lowest;
    if (last_known) begin
      if (above_last[TimeW-1]) begin
        heartbeat_time = last_q;
      end else if (above_last > MaxStep) begin
        heartbeat_time = last_q + MaxStep;
      end
    end
  end

  // a single this far ahead would be a forward jump, so heartbeats bridge the gap
  time_t head_ahead;
  assign head_ahead = buffer_head.single_time - last_q;
  assign far_ahead  = last_known && !head_ahead[TimeW-1] && head_ahead > MaxStep;

  // output register
  logic                        load;
  logic                        load_open;
  logic                        send_heartbeat;
  logic                        send_single;
  logic                        tvalid_q;
  logic                        heartbeat_q;
  logic            [BeatW-1:0] tdata_q;
  beat_single_t                single_beat;
  beat_heartbeat_t             heartbeat_beat;
  wmark_t                      presented_q;

  // A beat loaded while a write that sets ENABLE completes would be first presented after the
  // rise, so nothing is loaded then and the heartbeat of the new reference goes first.
  assign load = !tvalid_q || link_tready_i;
  assign load_open = load && !enable_rising_i;
  assign send_heartbeat = load_open && in_floor_i.valid &&
      (((due || waiting_q) && enable_i) || (buffer_valid && far_ahead));
  assign send_single = load_open && !send_heartbeat && buffer_valid && last_known && !far_ahead;
  assign buffer_pop = send_single;

  always_comb begin
    single_beat.kind = BeatSingle;
    single_beat.pileup = buffer_head.pileup;
    single_beat.reserved = buffer_head.reserved;
    single_beat.energy = buffer_head.energy;
    single_beat.local_index = buffer_head.local_index;
    single_beat.time_low = buffer_head.single_time[LowTimeW-1:0];
    heartbeat_beat.kind = BeatHeartbeat;
    heartbeat_beat.reserved = '0;
    heartbeat_beat.module_time = heartbeat_time;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      heartbeat_q <= 1'b0;
      waiting_q <= 1'b0;
      last_valid_q <= 1'b0;
      presented_q <= '0;
    end else begin
      if (load) begin
        tvalid_q <= send_heartbeat || send_single;
        heartbeat_q <= send_heartbeat;
      end
      waiting_q <= enable_i && (due || waiting_q) && !send_heartbeat;
      if (send_heartbeat || send_single) begin
        last_valid_q <= 1'b1;
      end else if (restart) begin
        last_valid_q <= 1'b0;
      end
      if (send_heartbeat) begin
        presented_q.valid <= 1'b1;
        presented_q.value <= heartbeat_time;
      end else if (restart) begin
        presented_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_heartbeat) begin
      tdata_q <= heartbeat_beat;
      last_q  <= heartbeat_time;
    end else if (send_single) begin
      tdata_q <= single_beat;
      last_q  <= buffer_head.single_time;
    end
  end

  assign link_tvalid_o = tvalid_q;
  assign link_tdata_o = tdata_q;
  assign heartbeat_time_o = presented_q;
  assign heartbeat_sent_o = tvalid_q && link_tready_i && heartbeat_q;
  assign single_held_o = buffer_valid || (tvalid_q && !heartbeat_q);

  // checks
  logic  sent_valid_q;
  time_t sent_time_q;
  time_t beat_time;
  time_t beat_step;

  assign beat_time = last_q;
  assign beat_step = beat_time - sent_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q <= 1'b0;
      sent_time_q  <= '0;
    end else if (tvalid_q && link_tready_i) begin
      sent_valid_q <= 1'b1;
      sent_time_q  <= beat_time;
    end else if (restart) begin
      sent_valid_q <= 1'b0;
    end
  end

  `FC_ASSERT_HANDSHAKE(link_beat, link_tvalid_o, link_tready_i, link_tdata_o)
  `FC_ASSERT(link_no_valid_in_reset, !rst_ni |-> !link_tvalid_o)
  `FC_ASSERT(link_one_source, !(send_heartbeat && send_single))
  `FC_ASSERT(link_heartbeat_first, send_single |-> last_valid_q)
  `FC_ASSERT(link_in_order, link_tvalid_o && sent_valid_q |-> !beat_step[TimeW-1])
  `FC_ASSERT(link_legal_step, link_tvalid_o && sent_valid_q |-> beat_step <= MaxStep)
  `FC_ASSERT(link_above_heartbeat, link_tvalid_o && presented_q.valid |-> !time_before(
                                   beat_time, presented_q.value))
  `FC_ASSERT(link_buffer_above_heartbeat, buffer_valid && presented_q.valid |-> !time_before(
                                          buffer_head.single_time, presented_q.value))
  `FC_ASSERT(link_nothing_new_at_rise, enable_rising_i |=> !link_tvalid_o || $past
                                       (link_tvalid_o && !link_tready_i))
  `FC_ASSERT(link_rise_from_disabled, enable_rising_i |-> !enable_i)
  `FC_ASSERT(
      link_interval,
      enable_i |-> 32'(interval_i) >= MinHeartbeatInterval && 32'(interval_i) <= MaxHeartbeatInterval)
  `FC_ASSERT(link_buffer_count, buffer_valid == (buffer_count != '0))
  `FC_COVER(link_heartbeat_at_stall, tvalid_q && !link_tready_i && heartbeat_q && buffer_valid)
  `FC_COVER(link_heartbeat_merged, due && waiting_q)
  `FC_COVER(link_bridge, send_heartbeat && far_ahead)
  `FC_COVER(link_full_at_stall, 32'(buffer_count) == Depth && tvalid_q && !link_tready_i)

endmodule
