module fc_coinc_former
  import fc_pkg::*;
  import fc_coinc_pkg::*;
#(
    parameter int unsigned GroupMax = GroupMaxDefault,
    parameter type group_t = fc_coinc_pkg::group_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    input  cal_item_t              in_i,
    output logic                   in_ready_o,
    input  wmark_t                 in_wmark_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the delay is read by the history ring
    input  coinc_bank_t [     1:0] bank_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   out_valid_o,
    output group_t                 out_o,
    input  logic                   out_ready_i,
    input  logic                   backlog_i,
    input  logic        [SeqW-1:0] hist_seq_i,
    output logic                   hist_write_o,
    output hist_entry_t            hist_entry_o,
    output logic                   count_over_o
);

  `include "fc_assert.svh"

  localparam int unsigned GroupIndexW = $clog2(GroupMax);
  localparam int unsigned SizeW = $clog2(GroupMax + 2);
  localparam logic [SizeW-1:0] SizeOver = SizeW'(GroupMax + 1);

  // open window
  logic                                                open_q;
  logic                                                epoch_q;
  policy_e                                             policy_q;
  time_t                                               start_q;
  time_t                                               end_q;
  crystal_t                                            opener_q;
  logic          [         SeqW-1:0]                   last_seq_q;
  logic          [        SizeW-1:0]                   size_q;
  member_t       [     GroupMax-1:0]                   member_q;

  // running top two for highest energy
  member_t                                             best_q;
  member_t                                             second_q;
  energy_t                                             best_energy_q;
  energy_t                                             second_energy_q;
  logic                                                best_first_q;

  // pending epoch close
  logic                                                pending_q;
  logic                                                due_q;
  logic                                                old_epoch_q;
  time_t                                               cut_q;
  time_t                                               close_time_q;
  switch_flags_t                                       flags_q;
  logic                                                late_q;
  logic          [              1:0][CloseOffsetW-1:0] close_offset_q;

  logic                                                accept;
  logic                                                is_single;
  logic                                                is_token;
  logic                                                joins;
  logic                                                close_now;
  logic                                                emit_group;
  logic                                                emit_switch;
  logic                                                emit_close;
  logic                                                old_open;
  logic                                                close_ready;
  logic                                                past_close;
  logic          [MemberOffsetW-1:0]                   offset;
  member_t                                             incoming;
  group_t                                              group;

  // the close item takes the slot from the input, so a busy stream cannot starve it
  // the input also waits while a closed group lags the history writer, so that its window is
  // still in the ring when the cursor reaches it
  assign close_ready = due_q && !old_open;
  assign in_ready_o = out_ready_i && !close_ready && !backlog_i;
  assign accept = in_valid_i && in_ready_o;
  assign is_single = accept && (in_i.kind == ItemSingle);
  assign is_token = accept && (in_i.kind == ItemToken);

  assign joins = open_q && time_before(in_i.cal_time, end_q);
  assign offset = MemberOffsetW'(in_i.cal_time - start_q);
  assign incoming = '{crystal: in_i.crystal, offset: offset};

  // output slot priority: the close item, the accepted item, then the watermark
  always_comb begin
    emit_group  = 1'b0;
    emit_switch = 1'b0;
    emit_close  = 1'b0;
    close_now   = 1'b0;
    if (close_ready) begin
      emit_close = out_ready_i;
    end else if (is_single) begin
      emit_group = open_q && !joins;
    end else if (is_token) begin
      emit_switch = 1'b1;
    end else if (open_q && in_wmark_i.valid && !time_before(in_wmark_i.value, end_q)) begin
      emit_group = out_ready_i;
      close_now  = out_ready_i;
    end
  end

  assign old_open = open_q && pending_q && (epoch_q == old_epoch_q);

  // closed group
  always_comb begin
    group = '0;
    group.kind = GroupPairs;
    group.epoch = epoch_q;
    group.policy = policy_q;
    group.open_time = start_q;
    group.opener = opener_q;
    group.last_seq = last_seq_q;
    group.size = size_q;
    group.member = member_q;
    unique case (policy_q)
      PolicyKillAll: begin
        group.prompt_count = (size_q == SizeW'(2)) ? SizeW'(2) : '0;
      end
      PolicyHighestEnergy: begin
        group.prompt_count = (size_q >= SizeW'(2)) ? SizeW'(2) : '0;
        if (size_q > SizeW'(2)) begin
          group.member[0] = best_first_q ? best_q : second_q;
          group.member[1] = best_first_q ? second_q : best_q;
        end
      end
      default: begin
        group.prompt_count = (size_q == SizeOver) ? '0 : size_q;
      end
    endcase
    if (emit_switch) begin
      group = '0;
      group.kind = GroupSwitch;
      group.epoch = in_i.epoch;
      group.open_time = in_i.cal_time;
    end else if (emit_close) begin
      group = '0;
      group.kind = GroupClose;
      group.epoch = old_epoch_q;
      group.open_time = cut_q;
      group.flags = flags_q;
      group.late = late_q;
    end
  end

  assign out_valid_o = emit_group || emit_switch || emit_close;
  assign out_o = group;
  assign count_over_o = emit_group && (size_q == SizeOver) &&
      (policy_q != PolicyKillAll) && (policy_q != PolicyHighestEnergy);

  // window state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      epoch_q <= 1'b0;
      policy_q <= PolicyTakeAll;
      start_q <= '0;
      end_q <= '0;
      opener_q <= '0;
      last_seq_q <= '0;
      size_q <= '0;
      best_q <= '0;
      second_q <= '0;
      best_energy_q <= '0;
      second_energy_q <= '0;
      best_first_q <= 1'b1;
    end else if (is_single && joins) begin
      size_q <= (size_q == SizeOver) ? size_q : size_q + 1'b1;
      last_seq_q <= hist_seq_i;
      if (size_q == SizeW'(1) || in_i.energy > best_energy_q) begin
        if (in_i.energy > best_energy_q) begin
          best_q <= incoming;
          best_energy_q <= in_i.energy;
          second_q <= best_q;
          second_energy_q <= best_energy_q;
          best_first_q <= 1'b0;
        end else begin
          second_q <= incoming;
          second_energy_q <= in_i.energy;
          best_first_q <= 1'b1;
        end
      end else if (in_i.energy > second_energy_q) begin
        second_q <= incoming;
        second_energy_q <= in_i.energy;
        best_first_q <= 1'b1;
      end
    end else if (is_single) begin
      open_q <= 1'b1;
      epoch_q <= in_i.epoch;
      policy_q <= bank_i[in_i.epoch].policy;
      start_q <= in_i.cal_time;
      end_q <= in_i.cal_time + time_t'(bank_i[in_i.epoch].window);
      opener_q <= in_i.crystal;
      last_seq_q <= hist_seq_i;
      size_q <= SizeW'(1);
      best_q <= '{crystal: in_i.crystal, offset: '0};
      best_energy_q <= in_i.energy;
      best_first_q <= 1'b1;
    end else if (close_now) begin
      open_q <= 1'b0;
    end
  end

  // members are stored for every policy, the first sixteen only
  always_ff @(posedge clk_i) begin
    if (is_single && joins) begin
      if (size_q < SizeW'(GroupMax)) begin
        member_q[GroupIndexW'(size_q)] <= incoming;
      end
    end else if (is_single) begin
      member_q[0] <= '{crystal: in_i.crystal, offset: '0};
    end
  end

  // epoch close
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      due_q <= 1'b0;
      old_epoch_q <= 1'b0;
      cut_q <= '0;
      close_time_q <= '0;
      flags_q <= '0;
      late_q <= 1'b0;
      close_offset_q <= '0;
    end else begin
      close_offset_q[0] <= CloseOffsetW'(CalSlack) + CloseOffsetW'(bank_i[0].window);
      close_offset_q[1] <= CloseOffsetW'(CalSlack) + CloseOffsetW'(bank_i[1].window);
      if (is_token) begin
        pending_q <= 1'b1;
        due_q <= 1'b0;
        old_epoch_q <= in_i.epoch;
        cut_q <= in_i.cal_time;
        close_time_q <= in_i.cal_time + time_t'(close_offset_q[in_i.epoch]);
        flags_q <= in_i.flags;
        late_q <= in_i.late;
      end else if (emit_close) begin
        pending_q <= 1'b0;
        due_q <= 1'b0;
      end else if (pending_q && past_close) begin
        due_q <= 1'b1;
      end
    end
  end

  assign past_close = (in_wmark_i.valid && !time_before(
      in_wmark_i.value, close_time_q
  )) || (is_single && !time_before(
      in_i.cal_time, close_time_q
  ));

  // history write
  assign hist_write_o = is_single;
  assign hist_entry_o = '{cal_time: in_i.cal_time, crystal: in_i.crystal, energy: in_i.energy};

  `FC_COVER(cov_window_edge, is_single && open_q && in_i.cal_time == end_q)
  `FC_COVER(cov_triple_take_all, emit_group && size_q == SizeW'(3) && policy_q == PolicyTakeAll)
  `FC_COVER(cov_triple_kill_all, emit_group && size_q == SizeW'(3) && policy_q == PolicyKillAll)
  `FC_COVER(cov_triple_highest,
            emit_group && size_q == SizeW'(3) && policy_q == PolicyHighestEnergy)
  `FC_COVER(cov_prompt_over, count_over_o)
  `FC_COVER(cov_group_two_epochs, is_single && joins && in_i.epoch != epoch_q)
  `FC_COVER(cov_close_table_swap, emit_close && flags_q.table_swap)
  `FC_COVER(cov_close_frame, emit_close && flags_q.new_frame)
  `FC_COVER(cov_close_gate, emit_close && flags_q.gate)
  `FC_ASSERT(former_push_ready, out_valid_o |-> out_ready_i)
  `FC_ASSERT(former_one_token, is_token |-> !pending_q)
  `FC_ASSERT(former_single_order, is_single && open_q |-> !time_before(in_i.cal_time, start_q))

endmodule
