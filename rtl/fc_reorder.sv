module fc_reorder
  import fc_pkg::*;
#(
    parameter int unsigned Entries = 16
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      in_valid_i,
    input  cal_item_t in_i,
    output logic      in_ready_o,
    input  wmark_t    raw_wmark_i,
    output logic      out_valid_o,
    output cal_item_t out_o,
    input  logic      out_ready_i,
    output wmark_t    out_wmark_o,
    output logic      drop_o
);

  `include "fc_assert.svh"

  localparam int unsigned RankW = CrystalW + 1;

  // tokens rank ahead of singles of the same time
  function automatic logic [RankW-1:0] rank_of(input item_kind_e kind, input crystal_t crystal);
    return {kind == ItemSingle, crystal};
  endfunction

  function automatic logic key_before(input time_t time_a, input logic [RankW-1:0] rank_a,
                                      input time_t time_b, input logic [RankW-1:0] rank_b);
    if (time_a != time_b) begin
      return time_before(time_a, time_b);
    end
    return rank_a < rank_b;
  endfunction

  cal_item_t [Entries-1:0]            entry_q;
  cal_item_t [Entries-1:0]            entry_d;
  logic      [Entries-1:0]            valid_q;
  logic      [Entries-1:0]            valid_d;
  logic      [  RankW-1:0]            in_rank;
  logic      [Entries-1:0][RankW-1:0] entry_rank;
  logic      [Entries-1:0]            at_or_before;
  logic      [Entries-1:0]            before_or_first;
  logic      [  Entries:0]            before_below;
  logic      [  Entries:0]            before_above;
  cal_item_t [  Entries:0]            entry_below;
  cal_item_t [  Entries:0]            entry_above;
  logic      [  Entries:0]            valid_below;
  logic      [  Entries:0]            valid_above;
  logic                               full;

  logic                               early_q;
  logic                               early_d;
  logic                               hold_q;
  logic                               release_head;
  logic                               insert;
  logic                               drop;
  logic                               token_wait;
  logic                               in_before_last;
  logic                               in_is_single;

  time_t                              threshold_q;
  logic                               threshold_valid_q;
  logic                               head_early;
  logic                               second_early;
  logic                               in_early;

  time_t                              last_time_q;
  logic      [  RankW-1:0]            last_rank_q;
  logic                               last_valid_q;

  wmark_t                             bound_q;
  wmark_t                             out_wmark_q;
  logic                               wmark_rises;

  // ranks and insertion point
  assign in_rank = rank_of(in_i.kind, in_i.crystal);

  for (genvar i = 0; i < Entries; i++) begin : g_compare
    assign entry_rank[i] = rank_of(entry_q[i].kind, entry_q[i].crystal);
    assign at_or_before[i] = valid_q[i] && !key_before(
        in_i.cal_time, in_rank, entry_q[i].cal_time, entry_rank[i]
    );
  end

  assign full = valid_q[Entries-1];
  assign in_is_single = in_i.kind == ItemSingle;
  assign in_before_last = last_valid_q && key_before(
      in_i.cal_time, in_rank, last_time_q, last_rank_q
  );

  // release
  assign head_early = threshold_valid_q && time_before(entry_q[0].cal_time, threshold_q);
  assign second_early = threshold_valid_q && time_before(entry_q[1].cal_time, threshold_q);
  assign in_early = threshold_valid_q && time_before(in_i.cal_time, threshold_q);

  assign out_valid_o = valid_q[0] && (early_q || hold_q || (full && in_valid_i));
  assign out_o = entry_q[0];
  assign release_head = out_valid_o && out_ready_i;

  // A single that would go ahead of the offered head is dropped, so the offer stays stable. A
  // token is never dropped and waits for the head to leave instead.
  assign drop = in_valid_i && in_is_single && (in_before_last || (out_valid_o && !at_or_before[0]));
  assign token_wait = in_valid_i && !in_is_single && out_valid_o && !out_ready_i &&
      !at_or_before[0];
  assign insert = in_valid_i && !drop && !token_wait && (!full || release_head);
  assign in_ready_o = drop || insert;
  assign drop_o = drop;

  // neighbours of each entry, padded at both ends
  assign before_or_first = at_or_before | Entries'(1);
  assign before_below = {at_or_before, 1'b1};
  assign before_above = {1'b0, at_or_before};
  assign entry_below = {entry_q, in_i};
  assign entry_above = {in_i, entry_q};
  assign valid_below = {valid_q, 1'b1};
  assign valid_above = {1'b0, valid_q};

  // shift and insert
  always_comb begin
    entry_d = entry_q;
    valid_d = valid_q;
    for (int j = 0; j < Entries; j++) begin
      if (release_head) begin
        if (insert && !before_above[j+1] && before_or_first[j]) begin
          entry_d[j] = in_i;
          valid_d[j] = 1'b1;
        end else if (insert && !before_above[j+1]) begin
          entry_d[j] = entry_q[j];
          valid_d[j] = valid_q[j];
        end else begin
          entry_d[j] = entry_above[j+1];
          valid_d[j] = valid_above[j+1];
        end
      end else if (insert && !at_or_before[j]) begin
        if (before_below[j]) begin
          entry_d[j] = in_i;
          valid_d[j] = 1'b1;
        end else begin
          entry_d[j] = entry_below[j];
          valid_d[j] = valid_below[j];
        end
      end
    end
  end

  // early flag of the next head, against the threshold of this cycle
  always_comb begin
    if (release_head) begin
      early_d = (insert && !at_or_before[1]) ? in_early : second_early;
    end else begin
      early_d = (insert && !at_or_before[0]) ? in_early : head_early;
    end
  end

  assign wmark_rises = !out_wmark_q.valid || time_before(out_wmark_q.value, bound_q.value);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      early_q <= 1'b0;
      hold_q <= 1'b0;
      threshold_valid_q <= 1'b0;
      threshold_q <= '0;
      last_valid_q <= 1'b0;
      last_time_q <= '0;
      last_rank_q <= '0;
      bound_q <= '0;
      out_wmark_q <= '0;
    end else begin
      valid_q <= valid_d;
      early_q <= early_d;
      hold_q <= out_valid_o && !out_ready_i;
      threshold_valid_q <= raw_wmark_i.valid;
      threshold_q <= raw_wmark_i.value - time_t'(CalSlack);
      if (release_head && out_o.kind == ItemSingle) begin
        last_valid_q <= 1'b1;
        last_time_q  <= out_o.cal_time;
        last_rank_q  <= entry_rank[0];
      end

      // watermark as min of head and threshold, held rising
      bound_q.valid <= threshold_valid_q;
      bound_q.value <= (valid_q[0] && head_early) ? entry_q[0].cal_time : threshold_q;
      if (bound_q.valid && wmark_rises) begin
        out_wmark_q <= bound_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign out_wmark_o = out_wmark_q;

  `FC_ASSERT_HANDSHAKE(reorder_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(reorder_single_order,
             release_head && out_o.kind == ItemSingle && last_valid_q |-> !key_before(
             out_o.cal_time, entry_rank[0], last_time_q, last_rank_q))
  `FC_ASSERT(reorder_no_overflow, insert |-> !full || release_head)
  `FC_ASSERT(reorder_count, $past(rst_ni) |-> $countones(valid_q) == $countones($past(valid_q))
                            + int'($past(insert)) - int'($past(release_head)))
  `FC_COVER(reorder_forced_release, release_head && !early_q && !hold_q)
  `FC_COVER(reorder_token_behind, insert && !in_is_single && in_before_last)
  `FC_COVER(reorder_token_wait, token_wait)

  for (genvar i = 0; i + 1 < Entries; i++) begin : g_sorted
    `FC_ASSERT(reorder_sorted,
               valid_q[i+1] |-> valid_q[i] && !key_before(
                   entry_q[i+1].cal_time, entry_rank[i+1], entry_q[i].cal_time, entry_rank[i]
               ))
  end

endmodule
