module fc_merge_node
  import fc_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        left_valid_i,
    input  raw_single_t left_i,
    output logic        left_ready_o,
    input  logic        left_active_i,
    input  wmark_t      left_wmark_i,
    input  logic        right_valid_i,
    input  raw_single_t right_i,
    output logic        right_ready_o,
    input  logic        right_active_i,
    input  wmark_t      right_wmark_i,
    output logic        out_valid_o,
    output raw_single_t out_o,
    input  logic        out_ready_i,
    output logic        out_active_o,
    output wmark_t      out_wmark_o
);

  `include "fc_assert.svh"

  logic        left_first;
  logic        left_below_right_wmark;
  logic        right_below_left_wmark;
  logic        take_left;
  logic        take_right;
  logic        push_valid;
  raw_single_t push_single;
  logic        push_ready;
  logic        left_wmark_first;
  wmark_t      child_wmark;
  logic        active_d;
  logic        active_q;
  wmark_t      wmark_d;
  wmark_t      wmark_q;

  // pick the earlier head
  assign left_first = !time_before(right_i.raw_time, left_i.raw_time);
  assign left_below_right_wmark = !right_active_i || (right_wmark_i.valid && !time_before(
      right_wmark_i.value, left_i.raw_time
  ));
  assign right_below_left_wmark = !left_active_i || (left_wmark_i.valid && !time_before(
      left_wmark_i.value, right_i.raw_time
  ));

  always_comb begin
    take_left  = 1'b0;
    take_right = 1'b0;
    if (left_valid_i && right_valid_i) begin
      take_left  = left_first;
      take_right = !left_first;
    end else if (left_valid_i) begin
      take_left = left_below_right_wmark;
    end else if (right_valid_i) begin
      take_right = right_below_left_wmark;
    end
  end

  assign push_valid = take_left || take_right;
  assign push_single = take_left ? left_i : right_i;
  assign left_ready_o = push_ready && take_left;
  assign right_ready_o = push_ready && take_right;

  // two-entry output buffer
  fc_skid #(
      .T(raw_single_t)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_valid),
      .in_ready_o (push_ready),
      .in_data_i  (push_single),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // subtree lower bound
  assign left_wmark_first = time_before(left_wmark_i.value, right_wmark_i.value);

  always_comb begin
    if (!left_active_i) begin
      child_wmark = right_wmark_i;
    end else if (!right_active_i) begin
      child_wmark = left_wmark_i;
    end else begin
      child_wmark.valid = left_wmark_i.valid && right_wmark_i.valid;
      child_wmark.value = left_wmark_first ? left_wmark_i.value : right_wmark_i.value;
    end
  end

  // the buffered head is never later than anything still below it
  always_comb begin
    if (out_valid_o) begin
      wmark_d.valid = 1'b1;
      wmark_d.value = out_o.raw_time;
    end else begin
      wmark_d = child_wmark;
    end
  end

  assign active_d = out_valid_o || left_active_i || right_active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      wmark_q  <= '0;
    end else begin
      active_q <= active_d;
      wmark_q  <= wmark_d;
    end
  end

  assign out_active_o = active_q;
  assign out_wmark_o  = wmark_q;

  `FC_ASSERT(node_one_side, !(take_left && take_right))
  `FC_ASSERT(node_left_order, left_valid_i && left_ready_o && right_valid_i |-> !time_before(
                              right_i.raw_time, left_i.raw_time))
  `FC_ASSERT(node_right_order, right_valid_i && right_ready_o && left_valid_i |-> time_before(
                               right_i.raw_time, left_i.raw_time))
  `FC_ASSERT(
      node_push_taken,
      push_valid && push_ready |-> (left_valid_i && left_ready_o) != (right_valid_i && right_ready_o))
  `FC_ASSERT_HANDSHAKE(node_out, out_valid_o, out_ready_i, out_o)

endmodule
