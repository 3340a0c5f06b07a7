module fc_coinc_history
  import fc_pkg::*;
  import fc_coinc_pkg::*;
#(
    parameter int unsigned GroupMax = GroupMaxDefault,
    parameter int unsigned HistDepth = HistDepthDefault,
    parameter type group_t = fc_coinc_pkg::group_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   hist_write_i,
    input  hist_entry_t            hist_entry_i,
    input  logic                   in_valid_i,
    input  group_t                 in_i,
    output logic                   in_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // the policy is read by the group former
    input  coinc_bank_t [     1:0] bank_i,
    input  switch_req_t            switch_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   active_epoch_i,
    output logic                   out_valid_o,
    output group_t                 out_o,
    input  logic                   out_ready_i,
    output logic                   count_over_o,
    output logic                   count_lost_o,
    output logic        [SeqW-1:0] head_o,
    output logic                   backlog_o
);

  `include "fc_assert.svh"

  localparam int unsigned GroupIndexW = $clog2(GroupMax);
  localparam int unsigned SizeW = $clog2(GroupMax + 2);
  localparam logic [SizeW-1:0] SizeOver = SizeW'(GroupMax + 1);
  localparam int unsigned HistAddrW = $clog2(HistDepth);
  localparam int unsigned BankDepth = HistDepth / 2;
  localparam int unsigned BankAddrW = HistAddrW - 1;
  // 448 at 512 entries, so a kept window plus the backlog stays clear of the forced push
  localparam int unsigned LossLimit = HistDepth - 64;
  localparam logic [SeqW-1:0] LagLimit = SeqW'(HistDepth - 4);
  localparam logic [SeqW-1:0] Restart = SeqW'(HistDepth - 16);

  // history ring, two copies of even and odd banks
  logic        [SeqW-1:0]                            head_q;
  logic                                              filled_q;
  hist_entry_t [     1:0][       1:0]                bank_data;
  logic        [     1:0][       1:0][BankAddrW-1:0] bank_addr;
  hist_entry_t [     1:0]                            first;
  hist_entry_t [     1:0]                            second;

  // cursors, one per epoch tag
  logic        [     1:0][  SeqW-1:0]                cursor_q;
  logic        [     1:0][  SeqW-1:0]                cursor_d;
  logic        [     1:0][  SeqW-1:0]                cursor_next;
  logic        [     1:0][       3:0][     SeqW-1:0] cursor_step;
  logic        [SeqW-1:0]                            rewind_to;
  logic        [     1:0]                            first_valid_q;
  logic        [     1:0]                            second_valid_q;
  logic        [     1:0][  SeqW-1:0]                lag;
  logic        [     1:0]                            owns;
  logic        [     1:0][       1:0]                advance;
  logic        [     1:0]                            rewind;
  logic        [     1:0]                            forced;
  logic        [     1:0]                            first_below_target;
  logic        [     1:0]                            second_below_target;

  // background targets
  time_t                                             base_q;
  logic                                              base_valid_q;
  time_t       [     1:0]                            target_q;
  logic        [     1:0][DelayW-1:0]                span_q;
  logic                                              arm_q;

  // group being collected
  logic                                              work_valid_q;
  group_t                                            work_q;
  group_t                                            work_d;
  time_t                                             start_q;
  time_t                                             end_q;
  energy_t                                           best_energy_q;
  energy_t                                           best_energy_d;
  logic                                              work_pairs;
  logic                                              work_epoch;
  hist_entry_t                                       work_first;
  hist_entry_t                                       work_second;
  logic                                              work_first_valid;
  logic                                              work_second_valid;
  logic        [     1:0][       1:0]                bank_below_start;
  logic        [     1:0][       1:0]                bank_below_end;
  logic        [     1:0][       1:0]                bank_below_target;
  logic                                              first_below_start;
  logic                                              first_below_end;
  logic                                              second_below_start;
  logic                                              second_below_end;
  logic        [     1:0]                            work_advance;
  logic                                              collect;
  logic                                              boundary;
  logic                                              started_q;
  logic                                              start_found;
  logic        [SeqW-1:0]                            start_lag;
  logic                                              far_first;
  logic                                              far_second;
  logic                                              lost_now;
  logic                                              finish;
  logic                                              load;
  logic                                              take_all;
  logic                                              highest;
  logic                                              prompt_over;
  hist_entry_t                                       taken;
  member_t                                           incoming;

  // input back-pressure
  logic                                              oldest_valid;
  logic        [SeqW-1:0]                            oldest_seq;
  logic                                              backlog_q;

  // output register
  logic                                              out_valid_q;
  group_t                                            out_q;

  // entries p and p + 1 always sit in different banks
  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      for (int parity = 0; parity < 2; parity++) begin
        bank_addr[copy][parity] = (cursor_d[copy][0] == 1'(parity)) ?
            cursor_d[copy][HistAddrW-1:1] : cursor_next[copy][HistAddrW-1:1];
      end
    end
  end

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    for (genvar parity = 0; parity < 2; parity++) begin : g_bank
      fc_ram_1r1w #(
          .Depth(BankDepth),
          .Width($bits(hist_entry_t))
      ) u_ring (
          .clk_i       (clk_i),
          .write_i     (hist_write_i && (head_q[0] == 1'(parity))),
          .write_addr_i(head_q[HistAddrW-1:1]),
          .write_data_i(hist_entry_i),
          .read_i      (1'b1),
          .read_addr_i (bank_addr[copy][parity]),
          .read_data_o (bank_data[copy][parity])
      );
    end
    assign first[copy]  = bank_data[copy][cursor_q[copy][0]];
    assign second[copy] = bank_data[copy][!cursor_q[copy][0]];
  end

  assign work_pairs = work_valid_q && (work_q.kind == GroupPairs);
  assign work_epoch = work_q.epoch;
  assign work_first = first[work_epoch];
  assign work_second = second[work_epoch];
  assign work_first_valid = first_valid_q[work_epoch];
  assign work_second_valid = second_valid_q[work_epoch];
  assign take_all = (work_q.policy != PolicyKillAll) && (work_q.policy != PolicyHighestEnergy);
  assign highest = (work_q.policy == PolicyHighestEnergy);

  // compares sit on the bank outputs, and only their results are steered by parity and epoch
  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      for (int parity = 0; parity < 2; parity++) begin
        bank_below_start[copy][parity] = time_before(bank_data[copy][parity].cal_time, start_q);
        bank_below_end[copy][parity] = time_before(bank_data[copy][parity].cal_time, end_q);
        bank_below_target[copy][parity] =
            time_before(bank_data[copy][parity].cal_time, target_q[copy]);
      end
    end
  end

  assign first_below_start = bank_below_start[work_epoch][cursor_q[work_epoch][0]];
  assign first_below_end = bank_below_end[work_epoch][cursor_q[work_epoch][0]];
  assign second_below_start = bank_below_start[work_epoch][!cursor_q[work_epoch][0]];
  assign second_below_end = bank_below_end[work_epoch][!cursor_q[work_epoch][0]];

  // skip up to two entries or take one member, and see the window end in the same cycle
  always_comb begin
    work_advance = 2'd0;
    collect = 1'b0;
    boundary = 1'b0;
    taken = work_first;
    if (work_pairs && work_first_valid) begin
      if (first_below_start) begin
        work_advance = 2'd1;
        taken = work_second;
        if (work_second_valid) begin
          if (second_below_start) begin
            work_advance = 2'd2;
          end else if (second_below_end) begin
            work_advance = 2'd2;
            collect = 1'b1;
          end else begin
            boundary = 1'b1;
          end
        end
      end else if (first_below_end) begin
        work_advance = 2'd1;
        collect = 1'b1;
        boundary = work_second_valid && !second_below_end;
      end else begin
        boundary = 1'b1;
      end
    end
  end

  // the loss is decided by stream position when the start is found, and the distance for a start
  // under the second entry is one less, so both are ready before the entries are compared
  assign start_found = work_pairs && work_first_valid && !started_q &&
      (!first_below_start || (work_second_valid && !second_below_start));
  assign start_lag = work_q.last_seq - cursor_q[work_epoch];
  assign far_first = start_lag > SeqW'(LossLimit);
  assign far_second = start_lag > SeqW'(LossLimit + 1);
  assign lost_now = start_found && (first_below_start ? far_second : far_first);

  assign finish = work_valid_q && (!out_valid_q || out_ready_i) && (!work_pairs || boundary);
  assign load = in_valid_i && in_ready_o;
  assign in_ready_o = !work_valid_q || finish;

  assign incoming = '{crystal: taken.crystal, offset: MemberOffsetW'(taken.cal_time - start_q)};

  always_comb begin
    work_d = work_q;
    best_energy_d = best_energy_q;
    if (lost_now) begin
      work_d.delayed_lost = 1'b1;
    end
    if (collect) begin
      work_d.delayed_size = (work_q.delayed_size == SizeOver) ? work_q.delayed_size :
          work_q.delayed_size + 1'b1;
      if (take_all) begin
        if (work_q.delayed_size < SizeW'(GroupMax)) begin
          work_d.delayed_member[GroupIndexW'(work_q.delayed_size)] = incoming;
        end
      end else if (work_q.delayed_size == '0 || (highest && taken.energy > best_energy_q)) begin
        work_d.delayed_member[0] = incoming;
        best_energy_d = taken.energy;
      end
    end
  end

  // the steps are summed from registers, so only a mux follows the compares
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      for (int step = 0; step < 4; step++) begin
        cursor_step[e][step] = cursor_q[e] + SeqW'(step);
      end
    end
  end

  // the oldest entry a rewound cursor may use, clamped to entry 0 only while the writer is still
  // short of the restart distance, so that a rewind around the first wrap keeps within the lag limit
  assign rewind_to = (filled_q || (head_q >= Restart)) ? head_q - Restart : '0;

  // cursor moves
  always_comb begin
    for (int e = 0; e < 2; e++) begin
      lag[e] = head_q - cursor_q[e];
      owns[e] = work_pairs && (work_epoch == 1'(e));
      first_below_target[e] = bank_below_target[e][cursor_q[e][0]];
      second_below_target[e] = bank_below_target[e][!cursor_q[e][0]];
      advance[e] = 2'd0;
      if (owns[e]) begin
        advance[e] = work_advance;
      end else if (base_valid_q && first_valid_q[e] && first_below_target[e]) begin
        advance[e] = (second_valid_q[e] && second_below_target[e]) ? 2'd2 : 2'd1;
      end
      forced[e] = (lag[e] >= LagLimit) && (advance[e] == 2'd0);
      if (forced[e]) begin
        advance[e] = 2'd1;
      end
      rewind[e] = switch_req_i.arm && !arm_q && (active_epoch_i != 1'(e)) && !owns[e];
      if (rewind[e]) begin
        cursor_d[e] = rewind_to;
        cursor_next[e] = rewind_to + 1'b1;
      end else begin
        cursor_d[e] = cursor_step[e][advance[e]];
        cursor_next[e] = cursor_step[e][advance[e]+2'd1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      filled_q <= 1'b0;
      cursor_q <= '0;
      first_valid_q <= '0;
      second_valid_q <= '0;
      arm_q <= 1'b0;
    end else begin
      if (hist_write_i) begin
        head_q <= head_q + 1'b1;
        if (head_q[HistAddrW-1:0] == '1) begin
          filled_q <= 1'b1;
        end
      end
      for (int e = 0; e < 2; e++) begin
        first_valid_q[e]  <= (cursor_d[e] != head_q);
        second_valid_q[e] <= (cursor_d[e] != head_q) && (cursor_next[e] != head_q);
      end
      cursor_q <= cursor_d;
      arm_q <= switch_req_i.arm;
    end
  end

  // background targets trail the latest opener by each epoch's delay
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      base_valid_q <= 1'b0;
      target_q <= '0;
      span_q <= '0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        target_q[e] <= base_q - time_t'(bank_i[e].delay);
        span_q[e]   <= bank_i[e].delay - DelayW'(bank_i[e].window);
      end
      if (load && (in_i.kind == GroupPairs)) begin
        base_q <= in_i.open_time;
        base_valid_q <= 1'b1;
      end
    end
  end

  // group being collected
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_valid_q <= 1'b0;
      started_q <= 1'b0;
      start_q <= '0;
      end_q <= '0;
    end else if (load) begin
      work_valid_q <= 1'b1;
      started_q <= 1'b0;
      start_q <= in_i.open_time - time_t'(bank_i[in_i.epoch].delay);
      end_q <= in_i.open_time - time_t'(span_q[in_i.epoch]);
    end else if (finish) begin
      work_valid_q <= 1'b0;
    end else if (start_found) begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      work_q <= in_i;
      work_q.delayed_size <= '0;
      work_q.delayed_lost <= 1'b0;
      best_energy_q <= '0;
    end else if (work_pairs) begin
      work_q <= work_d;
      best_energy_q <= best_energy_d;
    end
  end

  // output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (finish) begin
      out_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish) begin
      out_q <= work_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // hold the input while the oldest closed group lags the writer by the stall distance
  assign oldest_valid = work_pairs || (in_valid_i && (in_i.kind == GroupPairs));
  assign oldest_seq = work_pairs ? work_q.last_seq : in_i.last_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= 1'b0;
    end else begin
      backlog_q <= oldest_valid && ((head_q - oldest_seq) >= SeqW'(BacklogStall));
    end
  end

  assign backlog_o = backlog_q;
  assign head_o = head_q;

  // a take-all group over the limit is counted by the former alone
  assign prompt_over = take_all && (work_q.size == SizeOver);
  assign count_lost_o = finish && work_pairs && work_d.delayed_lost && !prompt_over;
  assign count_over_o = finish && work_pairs && take_all && !work_d.delayed_lost &&
      (work_d.delayed_size == SizeOver) && !prompt_over;

  `FC_ASSERT_INIT(
      history_depth,
      HistDepth >= 128 && HistDepth <= (1 << (SeqW - 1)) && (HistDepth & (HistDepth - 1)) == 0)
  `FC_COVER(cov_history_forced, forced[0] || forced[1])
  `FC_COVER(cov_history_rewind, rewind[0] || rewind[1])
  `FC_COVER(cov_history_rewind_wrap, (rewind[0] || rewind[1]) && !filled_q && (head_q >= Restart))
  `FC_COVER(cov_history_lost, count_lost_o)
  `FC_COVER(cov_history_backlog, backlog_q)
  `FC_COVER(cov_history_two_skips, work_advance == 2'd2)
  `FC_COVER(cov_delayed_over, count_over_o)
  `FC_COVER(
      cov_delayed_three_take_all,
      finish && work_pairs && work_d.delayed_size >= SizeW'(3) && work_q.policy == PolicyTakeAll)
  `FC_COVER(
      cov_delayed_three_kill_all,
      finish && work_pairs && work_d.delayed_size >= SizeW'(3) && work_q.policy == PolicyKillAll)
  `FC_COVER(
      cov_delayed_three_highest,
      finish && work_pairs && work_d.delayed_size >= SizeW'(3) && work_q.policy == PolicyHighestEnergy)
  `FC_ASSERT_HANDSHAKE(history_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(cursor_forward0, !rewind[0] |-> (cursor_d[0] - cursor_q[0]) <= SeqW'(2))
  `FC_ASSERT(cursor_forward1, !rewind[1] |-> (cursor_d[1] - cursor_q[1]) <= SeqW'(2))
  `FC_ASSERT(cursor_lag0, lag[0] <= LagLimit)
  `FC_ASSERT(cursor_lag1, lag[1] <= LagLimit)
  `FC_ASSERT(forced_valid0, forced[0] |-> first_valid_q[0])
  `FC_ASSERT(forced_valid1, forced[1] |-> first_valid_q[1])
  `FC_ASSERT(backlog_work, work_pairs |-> (head_q - work_q.last_seq) <= SeqW'(BacklogMax))
  `FC_ASSERT(
      backlog_next,
      in_valid_i && (in_i.kind == GroupPairs) |-> (head_q - in_i.last_seq) <= SeqW'(BacklogMax))
  `FC_ASSERT(start_behind_last, start_found |-> start_lag <= SeqW'(LagLimit))
  `FC_ASSERT(kept_window_not_forced,
             work_pairs && started_q && !work_q.delayed_lost |-> !forced[work_epoch])
  `FC_ASSERT(rewind_lag0, rewind[0] |=> lag[0] <= SeqW'(Restart + 1))
  `FC_ASSERT(rewind_lag1, rewind[1] |=> lag[1] <= SeqW'(Restart + 1))
  `FC_ASSERT(cursor_behind_head0, first_valid_q[0] |-> cursor_q[0] != head_q)
  `FC_ASSERT(cursor_behind_head1, first_valid_q[1] |-> cursor_q[1] != head_q)
  `FC_ASSERT(cursor_not_past_head0, (head_q - cursor_q[0]) <= SeqW'(HistDepth))
  `FC_ASSERT(cursor_not_past_head1, (head_q - cursor_q[1]) <= SeqW'(HistDepth))

endmodule
