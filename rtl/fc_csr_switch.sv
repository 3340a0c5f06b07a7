module fc_csr_switch
  import fc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register side
    input  logic                           arm_i,
    input  switch_flags_t                  flags_i,
    input  time_t                          switch_time_i,
    input  logic          [SwitchNumW-1:0] number_i,
    input  logic                           cancel_access_i,
    output logic                           cancel_answer_o,
    output logic                           cancel_refused_o,

    // request to the calibration stage
    output switch_req_t                  switch_req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // the table bank is taken from the active table of the calibration stage
    input  switch_ack_t                  switch_ack_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [SwitchNumW-1:0] switch_number_o,

    // epoch close
    input logic list_released_i,
    input logic hist_released_i,

    // status
    output logic  armed_o,
    output logic  busy_o,
    output logic  late_o,
    output time_t cut_time_o,
    output logic  new_epoch_o,
    output logic  done_o,
    output logic  late_fire_o
);

  `include "fc_assert.svh"

  logic                         armed_q;
  logic                         busy_q;
  logic                         fired_q;
  logic                         late_q;
  logic                         list_seen_q;
  logic                         hist_seen_q;
  logic                         new_epoch_q;
  time_t                        cut_time_q;
  switch_req_t                  switch_req_q;
  logic        [SwitchNumW-1:0] marker_number_q;
  logic                         cancel_sent_q;
  logic                         cancel_answer_q;

  logic                         fire;
  logic                         cancel;
  logic                         cancel_issue;
  logic                         list_seen;
  logic                         hist_seen;
  logic                         switch_done;

  assign fire = armed_q && switch_ack_i.fired;
  assign cancel = switch_ack_i.cancelled;
  assign list_seen = list_seen_q || list_released_i;
  assign hist_seen = hist_seen_q || hist_released_i;
  assign switch_done = fired_q && list_seen && hist_seen;

  // The calibration stage decides a cancel against the firing, so the access waits for its answer,
  // which comes back exactly two cycles after the access phase starts.
  assign cancel_issue = cancel_access_i && !cancel_sent_q && !cancel_answer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_sent_q   <= 1'b0;
      cancel_answer_q <= 1'b0;
    end else begin
      cancel_sent_q   <= cancel_issue;
      cancel_answer_q <= cancel_sent_q;
    end
  end

  assign cancel_answer_o  = cancel_answer_q;
  assign cancel_refused_o = cancel_answer_q && !cancel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      busy_q <= 1'b0;
      fired_q <= 1'b0;
      late_q <= 1'b0;
      list_seen_q <= 1'b0;
      hist_seen_q <= 1'b0;
      new_epoch_q <= 1'b0;
      cut_time_q <= '0;
      switch_req_q <= '0;
      marker_number_q <= '0;
    end else begin
      switch_req_q.cancel <= cancel_issue;

      if (arm_i) begin
        armed_q <= 1'b1;
        busy_q <= 1'b1;
        switch_req_q.arm <= 1'b1;
        switch_req_q.switch_time <= switch_time_i;
        switch_req_q.flags <= flags_i;
        marker_number_q <= number_i;
      end

      if (cancel) begin
        armed_q <= 1'b0;
        busy_q <= 1'b0;
        switch_req_q.arm <= 1'b0;
      end

      // release pulses of the fire cycle itself count
      if (fire) begin
        armed_q <= 1'b0;
        fired_q <= 1'b1;
        switch_req_q.arm <= 1'b0;
        late_q <= switch_ack_i.late;
        cut_time_q <= switch_ack_i.cut_time;
        new_epoch_q <= switch_ack_i.new_epoch;
        list_seen_q <= list_released_i;
        hist_seen_q <= hist_released_i;
      end else if (fired_q) begin
        list_seen_q <= list_seen;
        hist_seen_q <= hist_seen;
      end

      if (switch_done) begin
        busy_q <= 1'b0;
        fired_q <= 1'b0;
        list_seen_q <= 1'b0;
        hist_seen_q <= 1'b0;
      end
    end
  end

  assign switch_req_o = switch_req_q;
  assign switch_number_o = marker_number_q;
  assign armed_o = armed_q;
  assign busy_o = busy_q;
  assign late_o = late_q;
  assign cut_time_o = cut_time_q;
  assign new_epoch_o = new_epoch_q;
  assign done_o = switch_done;
  assign late_fire_o = fire && switch_ack_i.late;

  // request and acknowledge
  `FC_ASSERT(switch_fire_armed, switch_ack_i.fired |-> switch_req_o.arm)
  `FC_ASSERT(switch_arm_held,
             switch_req_o.arm && !switch_ack_i.fired && !cancel |=> switch_req_o.arm)
  `FC_ASSERT(switch_request_stable, switch_req_o.arm && !switch_ack_i.fired && !cancel |=> $stable
                                    (switch_req_o.switch_time) && $stable(switch_req_o.flags))
  `FC_ASSERT(switch_arm_drops, switch_ack_i.fired || cancel |=> !switch_req_o.arm)
  `FC_ASSERT(switch_release_fired, list_released_i |-> fired_q || fire)
  `FC_ASSERT(switch_busy, armed_q || fired_q |-> busy_q)
  `FC_ASSERT(switch_arm_idle, arm_i |-> !busy_q)

  // cancel
  `FC_ASSERT(switch_cancel_answered, cancel |-> cancel_answer_q && armed_q)
  `FC_ASSERT(switch_cancel_or_fire, !(cancel && switch_ack_i.fired))
  `FC_ASSERT(switch_cancel_pulse, switch_req_o.cancel |=> !switch_req_o.cancel)
  `FC_ASSERT(switch_cancel_clears, cancel |=> !armed_q && !busy_q && !fired_q && !switch_req_o.arm)

  `FC_COVER(cov_switch_cancel, cancel)
  `FC_COVER(cov_switch_cancel_refused, cancel_refused_o)
  `FC_COVER(cov_switch_cancel_refused_busy, cancel_refused_o && busy_q)
  `FC_COVER(cov_late_arm, late_fire_o)

endmodule
