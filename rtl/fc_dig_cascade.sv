module fc_dig_cascade
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned FifoDepth = CascadeFifoDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // settings and module time
    input logic                             enable_i,
    input logic                             cascade_enable_i,
    input logic        [  CascadeSkewW-1:0] skew_i,
    input logic signed [DigTimeOffsetW-1:0] time_offset_i,
    input time_t                            time_i,
    input logic                             floor_hold_i,
    input wmark_t                           heartbeat_time_i,
    input logic                             link_held_i,

    // upstream digitizer
    input  logic             casc_tvalid_i,
    output logic             casc_tready_o,
    input  logic [BeatW-1:0] casc_tdata_i,

    // local stream from the sort
    input  logic        local_valid_i,
    output logic        local_ready_o,
    input  dig_single_t local_i,
    input  wmark_t      local_wmark_i,

    // merged stream toward the link
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dig_single_t out_o,
    output wmark_t      out_floor_o,

    output casc_count_t count_o
);

  `include "fc_assert.svh"

  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  function automatic wmark_t wmark_later(input wmark_t a, input wmark_t b);
    if (!a.valid) begin
      return b;
    end else if (!b.valid || time_before(b.value, a.value)) begin
      return a;
    end
    return b;
  endfunction

  function automatic wmark_t wmark_earlier(input wmark_t a, input wmark_t b);
    wmark_t lower;
    lower.valid = a.valid && b.valid;
    lower.value = time_before(b.value, a.value) ? b.value : a.value;
    return lower;
  endfunction

  logic                          active;
  time_t                         single_now;
  logic                          active_q;
  logic                          accept;
  logic                          beat_valid_q;
  logic         [     BeatW-1:0] beat_q;
  beat_single_t                  beat_single;
  time_t                         beat_time;
  wmark_t                        upstream_q;
  wmark_t                        upstream_d;
  time_t                         start_q;
  time_t                         lag_q;
  wmark_t                        lag;
  wmark_t                        term_q;
  wmark_t                        term_d;
  wmark_t                        late_q;
  wmark_t                        late_d;
  wmark_t                        released_q;
  logic         [    LocalW-1:0] released_index_q;
  wmark_t                        pushed_q;
  logic         [    LocalW-1:0] pushed_index_q;
  logic         [  LowTimeW-1:0] low_diff;
  logic                          wrapped;
  time_t                         extended;
  logic                          below_floor;
  logic                          below_pushed;
  logic                          tie_pushed;
  logic                          tie_released;
  logic                          push;
  logic                          fifo_ready;
  logic                          fifo_valid;
  logic                          fifo_pop;
  dig_single_t                   fifo_head;
  logic         [FifoCountW-1:0] fifo_count;
  dig_single_t                   push_single;
  casc_count_t                   count_d;
  casc_count_t                   count_q;

  assign active = enable_i && cascade_enable_i;
  assign single_now = time_i + time_t'(time_offset_i);

  // input beat register
  // the beat being checked may still take a FIFO entry, so it counts against the room
  assign casc_tready_o = rst_ni && (!active || 32'(fifo_count) + 32'(beat_valid_q) < FifoDepth);
  assign accept = casc_tvalid_i && casc_tready_o && active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      active_q <= active;
      beat_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      beat_q <= casc_tdata_i;
    end
  end

  // time extension from P
  assign beat_single = beat_single_t'(beat_q);
  assign beat_time = beat_q[TimeW-1:0];
  assign low_diff = beat_single.time_low - upstream_q.value[LowTimeW-1:0];
  assign wrapped = beat_single.time_low < upstream_q.value[LowTimeW-1:0];
  assign extended = {
    upstream_q.value[TimeW-1:LowTimeW] + (TimeW - LowTimeW)'(wrapped), beat_single.time_low
  };

  // A single below one already written to the FIFO is late as well, because P starts again from a
  // lower heartbeat when the input is re-enabled with singles still queued. On equal times the
  // crystal index decides, as on the link.
  assign below_floor = late_q.valid && time_before(extended, late_q.value);
  assign below_pushed = pushed_q.valid && time_before(extended, pushed_q.value);
  assign tie_pushed = pushed_q.valid && extended == pushed_q.value &&
      beat_single.local_index < pushed_index_q;
  assign tie_released = released_q.valid && extended == released_q.value &&
      beat_single.local_index < released_index_q;

  // arrival rules, the first that applies decides
  always_comb begin
    count_d = '0;
    upstream_d = upstream_q;
    push = 1'b0;
    if (beat_valid_q) begin
      unique case (beat_single.kind)
        BeatHeartbeat: begin
          count_d.heartbeat = 1'b1;
          if (upstream_q.valid && time_before(beat_time, upstream_q.value)) begin
            count_d.drop_backward = 1'b1;
          end else begin
            upstream_d.valid = 1'b1;
            upstream_d.value = beat_time;
          end
        end
        BeatSingle: begin
          count_d.single = 1'b1;
          if (!upstream_q.valid) begin
            count_d.drop_no_reference = 1'b1;
          end else if (low_diff[LowTimeW-1]) begin
            count_d.drop_backward = 1'b1;
          end else begin
            upstream_d.value = extended;
            if (below_floor || below_pushed || tie_pushed || tie_released) begin
              count_d.drop_late = 1'b1;
            end else begin
              push = 1'b1;
            end
          end
        end
        default: begin
          count_d.reserved = 1'b1;
          count_d.drop_reserved = 1'b1;
        end
      endcase
    end
    if (!active) begin
      upstream_d.valid = 1'b0;
    end
  end

  assign push_single.single_time = extended;
  assign push_single.local_index = beat_single.local_index;
  assign push_single.energy = beat_single.energy;
  assign push_single.pileup = beat_single.pileup;
  assign push_single.reserved = beat_single.reserved;

  fc_fifo #(
      .T    (dig_single_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_single),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_head),
      .count_o    (fifo_count)
  );

  // A is single time less the skew, counted once it has reached the time of activation
  always_comb begin
    lag.valid = active_q && !time_before(lag_q, start_q);
    lag.value = lag_q;
  end

  assign term_d = wmark_later(upstream_d, lag);
  assign late_d = wmark_later(wmark_later(lag, released_q), heartbeat_time_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upstream_q <= '0;
      start_q <= '0;
      lag_q <= '0;
      term_q <= '0;
      late_q <= '0;
      count_q <= '0;
    end else begin
      upstream_q <= upstream_d;
      if (active && !active_q) begin
        start_q <= single_now;
      end
      lag_q   <= single_now - time_t'(skew_i);
      term_q  <= active ? term_d : '0;
      late_q  <= late_d;
      count_q <= count_d;
    end
  end

  // merge
  logic        enable_q;
  logic        restart;
  logic        waiting;
  logic        forget;
  logic        upstream_present;
  logic        local_first;
  logic        take_local;
  logic        take_upstream;
  logic        out_take;
  logic        out_valid_q;
  dig_single_t out_q;
  wmark_t      upstream_offer;
  wmark_t      floor_d;
  wmark_t      floor_q;

  assign upstream_present = active || active_q || fifo_valid;
  assign local_first = time_before(
      local_i.single_time, fifo_head.single_time
  ) ||
      (local_i.single_time == fifo_head.single_time && local_i.local_index < fifo_head.local_index);

  always_comb begin
    take_local = 1'b0;
    take_upstream = 1'b0;
    if (local_valid_i && fifo_valid) begin
      take_local = local_first;
      take_upstream = !local_first;
    end else if (local_valid_i) begin
      take_local = !upstream_present ||
          (term_q.valid && time_before(local_i.single_time, term_q.value));
    end else if (fifo_valid) begin
      take_upstream = local_wmark_i.valid &&
          time_before(fifo_head.single_time, local_wmark_i.value);
    end
    // the local watermark may still be of the old time base
    if (floor_hold_i) begin
      take_upstream = 1'b0;
    end
  end

  assign out_take = !out_valid_q || out_ready_i;
  assign local_ready_o = out_take && take_local;
  assign fifo_pop = out_take && take_upstream;

  // A rise of ENABLE starts a new reference on the link, so it clears the released and written terms
  // of L. A rise that finds a single released or written before it still waiting keeps them, because
  // that single is sent in the new run and an upstream single below it must not follow it.
  assign restart = enable_i && !enable_q;
  assign waiting = fifo_valid || out_valid_q || link_held_i;
  assign forget = restart && !waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      out_valid_q <= 1'b0;
      released_q <= '0;
      released_index_q <= '0;
      pushed_q <= '0;
      pushed_index_q <= '0;
    end else begin
      enable_q <= enable_i;
      if (out_take) begin
        out_valid_q <= take_local || take_upstream;
      end
      if (out_take && (take_local || take_upstream)) begin
        released_q.valid <= 1'b1;
        released_q.value <= take_local ? local_i.single_time : fifo_head.single_time;
        released_index_q <= take_local ? local_i.local_index : fifo_head.local_index;
      end else if (forget) begin
        released_q.valid <= 1'b0;
      end
      if (push) begin
        pushed_q.valid <= 1'b1;
        pushed_q.value <= extended;
        pushed_index_q <= beat_single.local_index;
      end else if (forget) begin
        pushed_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_take) begin
      out_q <= take_local ? local_i : fifo_head;
    end
  end

  // lowest time the merge can still release, or unknown
  always_comb begin
    upstream_offer = term_q;
    if (fifo_valid) begin
      upstream_offer.valid = 1'b1;
      upstream_offer.value = fifo_head.single_time;
    end
    floor_d = local_wmark_i;
    if (upstream_present) begin
      floor_d = wmark_earlier(floor_d, upstream_offer);
    end
    if (out_valid_q && time_before(out_q.single_time, floor_d.value)) begin
      floor_d.value = out_q.single_time;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
    end else begin
      floor_q <= floor_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  // the floor registered before activation knows nothing of the upstream side
  always_comb begin
    out_floor_o = floor_q;
    if (active && !active_q) begin
      out_floor_o.valid = 1'b0;
    end
  end
  assign count_o = count_q;

  // checks
  `FC_ASSERT_HANDSHAKE(casc_in, casc_tvalid_i, casc_tready_o, casc_tdata_i)
  `FC_ASSERT_HANDSHAKE(merge_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(casc_fifo_room, push |-> fifo_ready)
  `FC_ASSERT(casc_no_ready_in_reset, !rst_ni |-> !casc_tready_o)
  `FC_ASSERT(merge_one_side, !(take_local && take_upstream))
  `FC_ASSERT(merge_order, out_valid_q && (local_ready_o || fifo_pop) |-> !time_before(
                          take_local ? local_i.single_time : fifo_head.single_time,
                          out_q.single_time))
  `FC_ASSERT(merge_floor_bound, out_valid_o && out_floor_o.valid |-> !time_before(
                                out_o.single_time, out_floor_o.value))
  `FC_ASSERT(casc_push_above_late, push && late_q.valid |-> !time_before(extended, late_q.value))
  `FC_ASSERT(casc_push_not_below_release, push && released_q.valid |-> !time_before(
                                          extended, released_q.value))
  `FC_ASSERT(casc_push_not_below_pushed, push && pushed_q.valid |-> !time_before(extended,
                                                                                 pushed_q.value))
  `FC_ASSERT(merge_no_upstream_in_hold, floor_hold_i |-> !fifo_pop)
  `FC_ASSERT(merge_above_heartbeat, out_valid_o && heartbeat_time_i.valid |-> !time_before(
                                    out_o.single_time, heartbeat_time_i.value))
  `FC_COVER(merge_hold_with_upstream, floor_hold_i && fifo_valid)
  `FC_COVER(casc_timeout, active_q && !upstream_q.valid && lag.valid && local_ready_o)
  `FC_COVER(casc_late_drop, count_q.drop_late)
  `FC_COVER(casc_fifo_full, fifo_count == FifoCountW'(FifoDepth))
  `FC_COVER(casc_restart_waiting, restart && waiting)
  `FC_COVER(merge_tie, local_valid_i && fifo_valid && local_i.single_time == fifo_head.single_time)

endmodule
