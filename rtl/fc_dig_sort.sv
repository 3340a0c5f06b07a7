module fc_dig_sort
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Depth = SortDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // interpolated singles
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  dig_single_t in_i,
    input  wmark_t      in_wmark_i,
    input  logic        hold_i,

    // local stream in time order
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dig_single_t out_o,
    output wmark_t      out_wmark_o,

    output logic drop_o
);

  `include "fc_assert.svh"

  function automatic logic key_before(input time_t a_time, input logic [LocalW-1:0] a_index,
                                      input time_t b_time, input logic [LocalW-1:0] b_index);
    return time_before(a_time, b_time) || (a_time == b_time && a_index < b_index);
  endfunction

  dig_single_t [Depth-1:0] entry_q;
  dig_single_t [Depth-1:0] entry_d;
  logic        [Depth-1:0] valid_q;
  logic        [Depth-1:0] valid_d;
  logic        [  Depth:0] in_first;
  logic                    full;
  logic                    pop;
  logic                    overflow;
  logic                    insert;
  logic                    ahead_of_release;
  logic                    release_q;
  logic                    release_d;
  wmark_t                  wmark_q;
  wmark_t                  wmark_d;

  assign full = valid_q[Depth-1];
  assign pop = out_valid_o && out_ready_i;

  // A full buffer whose head is not released can only be waiting for the single at its input or
  // for one behind it, so it takes that single and drops the latest of the two instead of stalling.
  assign overflow = full && !release_q;

  // Only a time load or a new TIME_OFFSET can bring a single below a released head, and it then
  // waits until that head has left.
  assign ahead_of_release = release_q && in_first[0];
  assign in_ready_o = (!full || pop || overflow) && !ahead_of_release;
  assign insert = in_valid_i && in_ready_o;

  // one compare per entry, a thermometer of the entries the new single goes before
  for (genvar index = 0; index < Depth; index++) begin : g_compare
    assign in_first[index] = !valid_q[index] || key_before(
        in_i.single_time, in_i.local_index, entry_q[index].single_time, entry_q[index].local_index
    );
  end
  assign in_first[Depth] = 1'b1;

  always_comb begin
    entry_d = entry_q;
    valid_d = valid_q;
    for (int unsigned index = 0; index < Depth; index++) begin
      if (pop && insert) begin
        if (!in_first[index+1]) begin
          entry_d[index] = entry_q[index+1];
          valid_d[index] = valid_q[index+1];
        end else if (!in_first[index] || index == 0) begin
          entry_d[index] = in_i;
          valid_d[index] = 1'b1;
        end
      end else if (pop) begin
        if (index == Depth - 1) begin
          valid_d[index] = 1'b0;
        end else begin
          entry_d[index] = entry_q[index+1];
          valid_d[index] = valid_q[index+1];
        end
      end else if (insert && in_first[index]) begin
        if (index == 0 || !in_first[index-1]) begin
          entry_d[index] = in_i;
          valid_d[index] = 1'b1;
        end else begin
          entry_d[index] = entry_q[index-1];
          valid_d[index] = valid_q[index-1];
        end
      end
    end
  end

  // Release against the watermark of this cycle, which a later one can only raise. While the
  // watermark may still be of an old time base nothing new is released, and a released head stays
  // released until it is taken.
  assign release_d = (release_q && !pop) || (!hold_i && valid_d[0] && in_wmark_i.valid && time_before(
      entry_d[0].single_time, in_wmark_i.value
  ));

  always_comb begin
    wmark_d = in_wmark_i;
    if (valid_d[0] && time_before(entry_d[0].single_time, in_wmark_i.value)) begin
      wmark_d.value = entry_d[0].single_time;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      release_q <= 1'b0;
      wmark_q   <= '0;
    end else begin
      valid_q   <= valid_d;
      release_q <= release_d;
      wmark_q   <= wmark_d;
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign out_valid_o = release_q;
  assign out_o = entry_q[0];
  assign out_wmark_o = wmark_q;
  assign drop_o = insert && overflow;

  // checks
`ifndef SYNTHESIS
  // Highest watermark since the last hold, and a head released before the hold ended. A time step
  // can bring singles below both, so neither counts across a hold.
  wmark_t              floor_q;
  logic                stale_q;
  logic                last_valid_q;
  time_t               last_time_q;
  logic   [LocalW-1:0] last_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
      stale_q <= 1'b0;
      last_valid_q <= 1'b0;
      last_time_q <= '0;
      last_index_q <= '0;
    end else begin
      if (hold_i) begin
        floor_q <= '0;
      end else if (in_wmark_i.valid && (!floor_q.valid || time_before(
              floor_q.value, in_wmark_i.value
          ))) begin
        floor_q <= in_wmark_i;
      end
      stale_q <= (stale_q || hold_i) && out_valid_o && !out_ready_i;
      if (hold_i || (pop && stale_q)) begin
        last_valid_q <= 1'b0;
      end else if (pop) begin
        last_valid_q <= 1'b1;
        last_time_q  <= out_o.single_time;
        last_index_q <= out_o.local_index;
      end
    end
  end
`endif

  `FC_ASSERT(sort_release_below_upstream, out_valid_o && !stale_q && floor_q.valid |-> time_before(
                                          out_o.single_time, floor_q.value))
  `FC_ASSERT(sort_in_above_floor, in_valid_i && floor_q.valid |-> !time_before(in_i.single_time,
                                                                               floor_q.value))
  `FC_ASSERT(sort_out_order, pop && last_valid_q |-> !key_before(
                             out_o.single_time, out_o.local_index, last_time_q, last_index_q))
  `FC_ASSERT(sort_wmark_below_floor, out_wmark_o.valid && floor_q.valid |-> !time_before(
                                     floor_q.value, out_wmark_o.value))
  for (genvar index = 0; index + 1 < Depth; index++) begin : g_order
    `FC_ASSERT(sort_in_order,
               valid_q[index+1] |-> valid_q[index] && !key_before(
                   entry_q[index+1].single_time,
                   entry_q[index+1].local_index,
                   entry_q[index].single_time,
                   entry_q[index].local_index
               ))
  end
  `FC_ASSERT_HANDSHAKE(sort_in, in_valid_i, in_ready_o, in_i)
  `FC_ASSERT_HANDSHAKE(sort_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(sort_release_below_wmark, out_valid_o |-> valid_q[0])
  `FC_ASSERT(sort_in_above_wmark, in_valid_i && in_wmark_i.valid |-> !time_before(
                                  in_i.single_time, in_wmark_i.value))
  `FC_ASSERT(sort_never_pop_overflow, !(pop && overflow))
  `FC_ASSERT(sort_wmark_bounds_head, valid_q[0] && out_wmark_o.valid |-> !time_before(
                                     entry_q[0].single_time, out_wmark_o.value))
  `FC_COVER(sort_full, full)
  `FC_COVER(sort_full_stall, full && in_valid_i && !in_ready_o)
  `FC_COVER(sort_overflow, drop_o)
  `FC_COVER(sort_pop_insert, pop && insert)
  `FC_COVER(sort_hold_insert, hold_i && insert)
  `FC_COVER(sort_wait_behind_release, in_valid_i && ahead_of_release)

endmodule
