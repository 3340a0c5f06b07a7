module fc_ingress
  import fc_pkg::*;
#(
    parameter int unsigned LinkIndex = 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    tvalid_i,
    output logic                    tready_o,
    input  logic        [BeatW-1:0] tdata_i,
    input  logic                    enable_i,
    input  logic        [SkewW-1:0] skew_i,
    input  wmark_t                  latest_i,
    output wmark_t                  last_arrival_o,
    output logic                    joined_o,
    output logic                    blocked_o,
    output logic                    arrival_o,
    output logic                    head_valid_o,
    output raw_single_t             head_o,
    input  logic                    head_ready_i,
    output wmark_t                  wmark_o,
    output link_stat_t              stat_o
);

  `include "fc_assert.svh"

  localparam int unsigned Depth = 128;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SettleCycles = 32;
  localparam int unsigned SettleW = $clog2(SettleCycles);
  localparam int unsigned QuietCycles = 128;
  localparam int unsigned QuietW = $clog2(QuietCycles) + 1;
  localparam int unsigned UpperW = TimeW - LowTimeW;
  localparam int unsigned RestoreW = TimeW - FifoTimeW;
  localparam int unsigned StepW = 14;
  localparam int unsigned RecoverStepW = 40;
  localparam int unsigned JumpLimit = 16;
  localparam int unsigned JumpW = $clog2(JumpLimit);
  localparam int unsigned LagLimitW = 36;
  localparam int unsigned IdleCycles = 16;
  localparam int unsigned IdleW = $clog2(IdleCycles) + 1;

  typedef enum logic [2:0] {
    LinkOff,
    LinkSettle,
    LinkJoin,
    LinkRun
  } link_state_e;

  // link state
  link_state_e                         state_q;
  link_state_e                         state_d;
  logic            [      SettleW-1:0] settle_q;
  logic            [       QuietW-1:0] quiet_q;
  logic                                quiet;
  logic                                leaf_empty;
  logic                                running;
  logic                                run_next;

  // beat capture
  logic                                accept;
  logic                                beat_valid_q;
  logic            [        BeatW-1:0] beat_q;
  logic                                tready_q;
  logic                                arrival_q;
  logic                                blocked_q;

  // backlog
  logic                                tvalid_q;
  logic            [        IdleW-1:0] idle_count_q;
  logic                                idle_end;
  wmark_t                              catch_up_q;
  logic                                caught_up;
  logic                                backlog_end;
  logic                                backlogged;
  logic                                backlogged_q;

  // time extension
  // the reserved bits of both beat kinds are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  beat_single_t                        single_in;
  beat_heartbeat_t                     heartbeat_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                reference_q;
  logic                                reference_d;
  logic                                reference_kept;
  logic                                previous_kept;
  logic                                previous_valid_q;
  logic                                previous_valid_d;
  time_t                               previous_q;
  time_t                               previous_d;
  logic            [       LowTimeW:0] low_diff;
  logic            [       UpperW-1:0] upper_next;
  time_t                               extended_time;
  time_t                               heartbeat_step;
  logic                                heartbeat_early;
  logic                                heartbeat_jump;
  logic                                heartbeat_far;
  logic                                single_jump;
  logic                                forward_jump;
  logic            [          JumpW:0] jump_count_q;
  logic            [          JumpW:0] jump_count_d;
  logic                                previous_update;
  logic                                previous_update_q;
  link_stat_t                          early_stat;

  // floor check
  logic                                check_valid_q;
  time_t                               check_time_q;
  logic                                check_pileup_q;
  energy_t                             check_energy_q;
  logic            [LocalCrystalW-1:0] check_crystal_q;
  link_stat_t                          check_stat_q;
  logic                                check_late;
  logic                                write_request;

  // fifo write
  logic                                write_valid_q;
  fifo_word_t                          write_word_q;
  logic            [         PtrW-1:0] write_ptr_q;

  // fifo read
  logic            [       CountW-1:0] ram_count_q;
  logic            [         PtrW-1:0] read_ptr_q;
  logic                                read_request;
  logic                                read_pending_q;
  logic            [        BeatW-1:0] read_data;
  fifo_word_t                          read_word;
  raw_single_t                         restored;
  logic            [     RestoreW-1:0] restore_upper;

  // show-ahead head and its spare entries
  logic                                head_valid_q;
  raw_single_t                         head_q;
  logic                                head_pop;
  logic                                head_load;
  logic                                spare_push;
  logic                                spare_pop;
  logic                                spare_valid;
  logic                                spare_ready;
  raw_single_t                         spare_head;
  logic            [              1:0] spare_count;
  logic            [              2:0] queue_used;

  // floor and offered watermark
  wmark_t                              latest_q;
  wmark_t                              latest_back_q;
  wmark_t                              lag_limit_q;
  wmark_t                              floor_q;
  wmark_t                              floor_d;
  logic                                floor_raise;
  wmark_t                              candidate_q;
  wmark_t                              offer_q;
  wmark_t                              offer_d;
  logic                                lag_lost;

  // outcome pulses
  link_stat_t                          stat_q;
  link_stat_t                          stat_d;
  logic            [         CountW:0] reserved;
  logic                                tready_d;

  assign running = (state_q == LinkRun);
  assign accept  = tvalid_i && tready_q;

  // link state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LinkOff: begin
        if (enable_i && quiet) begin
          state_d = LinkSettle;
        end
      end
      LinkSettle: begin
        if (!enable_i) begin
          state_d = LinkOff;
        end else if (settle_q == SettleW'(SettleCycles - 1)) begin
          state_d = LinkJoin;
        end
      end
      LinkJoin: begin
        if (!enable_i) begin
          state_d = LinkOff;
        end else if (settle_q == SettleW'(SettleCycles - 1)) begin
          state_d = LinkRun;
        end
      end
      LinkRun: begin
        if (!enable_i) begin
          state_d = LinkOff;
        end
      end
      default: state_d = LinkOff;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= LinkOff;
      settle_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_d != state_q) begin
        settle_q <= '0;
      end else begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  // a link stopped while running discards its fifo before it can settle again
  assign quiet = quiet_q[QuietW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= QuietW'(QuietCycles);
    end else if (running && !enable_i) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign joined_o = (state_q == LinkJoin) || running;

  // the link runs in the cycle of a beat accepted now
  assign run_next = (state_d == LinkRun);

  // beat capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      arrival_q <= 1'b0;
      blocked_q <= 1'b0;
    end else begin
      beat_valid_q <= accept;
      arrival_q <= accept && run_next;
      blocked_q <= tvalid_i && !tready_q && run_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      beat_q <= tdata_i;
    end
  end

  assign arrival_o = arrival_q;
  assign blocked_o = blocked_q;

  // backlog, kept until the link catches up with M - S or its tvalid stays low
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      idle_count_q <= '0;
    end else begin
      tvalid_q <= tvalid_i;
      if (tvalid_q) begin
        idle_count_q <= '0;
      end else if (!idle_end) begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  assign idle_end = idle_count_q[IdleW-1];

  // the P written two cycles ago against the M - S that its floor used
  assign caught_up = previous_update_q && (!catch_up_q.valid || !time_before(
      previous_q, catch_up_q.value
  ));
  assign backlog_end = caught_up || idle_end;
  assign backlogged = running && (blocked_q || (backlogged_q && !backlog_end));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlogged_q <= 1'b0;
    end else begin
      backlogged_q <= backlogged;
    end
  end

  // time extension from the previous beat
  assign single_in = beat_single_t'(beat_q);
  assign heartbeat_in = beat_heartbeat_t'(beat_q);
  assign low_diff = {1'b0, single_in.time_low} - {1'b0, previous_q[LowTimeW-1:0]};
  assign upper_next = previous_q[TimeW-1:LowTimeW] + 1'b1;
  assign extended_time = {
    low_diff[LowTimeW] ? upper_next : previous_q[TimeW-1:LowTimeW], single_in.time_low
  };
  assign single_jump = low_diff[LowTimeW-2:StepW] != '0;
  assign heartbeat_step = heartbeat_in.module_time - previous_q;
  assign heartbeat_early = previous_kept && heartbeat_step[TimeW-1];
  assign heartbeat_jump = !heartbeat_step[TimeW-1] && heartbeat_step[TimeW-2:StepW] != '0;
  assign heartbeat_far = !heartbeat_step[TimeW-1] && heartbeat_step[TimeW-2:RecoverStepW] != '0;

  // P is checked against M in every cycle, before the beat is handled
  assign lag_lost = previous_valid_q && lag_limit_q.valid && time_before(
      previous_q, lag_limit_q.value
  );
  assign previous_kept = previous_valid_q && !lag_lost;
  assign reference_kept = reference_q && !lag_lost;

  always_comb begin
    early_stat = '0;
    previous_d = previous_q;
    previous_valid_d = previous_valid_q;
    reference_d = reference_q;
    jump_count_d = jump_count_q;
    previous_update = 1'b0;
    forward_jump = 1'b0;
    write_request = 1'b0;
    if (running) begin
      previous_valid_d = previous_kept;
      reference_d = reference_kept;
    end
    if (beat_valid_q) begin
      if (!running) begin
        early_stat.disabled = 1'b1;
      end else begin
        if (single_in.kind == BeatReserved2 || single_in.kind == BeatReserved3) begin
          early_stat.format = 1'b1;
        end else if (single_in.kind == BeatHeartbeat) begin
          if (heartbeat_early) begin
            early_stat.out_of_order = 1'b1;
          end else if (reference_kept ? heartbeat_jump : previous_kept && heartbeat_far) begin
            forward_jump = 1'b1;
          end else begin
            previous_update = 1'b1;
            previous_d = heartbeat_in.module_time;
          end
        end else if (!reference_kept) begin
          early_stat.no_reference = 1'b1;
        end else if (low_diff[LowTimeW-1]) begin
          early_stat.out_of_order = 1'b1;
        end else if (single_jump) begin
          forward_jump = 1'b1;
        end else begin
          previous_update = 1'b1;
          previous_d = extended_time;
          if (single_in.local_index[LocalW-1]) begin
            early_stat.bad_crystal = 1'b1;
          end else begin
            write_request = 1'b1;
          end
        end
      end
    end

    // a run of forward jumps means the module time really moved, so the next heartbeat is taken
    // unless it is so far ahead that stored singles would take the wrong upper time bits
    if (forward_jump) begin
      early_stat.out_of_order = 1'b1;
      if (jump_count_q != (JumpW + 1)'(JumpLimit)) begin
        jump_count_d = jump_count_q + 1'b1;
      end
      if (jump_count_q == (JumpW + 1)'(JumpLimit - 1)) begin
        reference_d = 1'b0;
      end
    end
    if (previous_update) begin
      previous_valid_d = 1'b1;
      reference_d = 1'b1;
      jump_count_d = '0;
    end

    if (!running) begin
      previous_valid_d = 1'b0;
      reference_d = 1'b0;
      jump_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= 1'b0;
      previous_valid_q <= 1'b0;
      previous_q <= '0;
      jump_count_q <= '0;
      previous_update_q <= 1'b0;
    end else begin
      reference_q <= reference_d;
      previous_valid_q <= previous_valid_d;
      previous_q <= previous_d;
      jump_count_q <= jump_count_d;
      previous_update_q <= previous_update;
    end
  end

  // every new P goes to M once
  assign last_arrival_o = '{valid: previous_update_q, value: previous_q};

  // floor check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_stat_q  <= '0;
    end else begin
      check_valid_q <= write_request;
      check_stat_q  <= early_stat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_request) begin
      check_time_q <= extended_time;
      check_pileup_q <= single_in.pileup;
      check_energy_q <= single_in.energy;
      check_crystal_q <= single_in.local_index[LocalCrystalW-1:0];
    end
  end

  assign check_late = floor_q.valid && time_before(check_time_q, floor_q.value);

  always_comb begin
    stat_d = check_stat_q;
    if (check_valid_q) begin
      if (check_late) begin
        stat_d.late = 1'b1;
      end else begin
        stat_d.accepted = 1'b1;
      end
    end
    stat_d.flushed = head_pop && !running;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= stat_d;
    end
  end

  assign stat_o = stat_q;

  // fifo write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_ptr_q   <= '0;
    end else begin
      write_valid_q <= stat_d.accepted;
      if (write_valid_q) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stat_d.accepted) begin
      write_word_q.pileup <= check_pileup_q;
      write_word_q.energy <= check_energy_q;
      write_word_q.local_crystal <= check_crystal_q;
      write_word_q.time_low <= check_time_q[FifoTimeW-1:0];
    end
  end

  fc_ram_1r1w #(
      .Depth(Depth),
      .Width(BeatW)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (write_valid_q),
      .write_addr_i(write_ptr_q),
      .write_data_i(write_word_q),
      .read_i      (read_request),
      .read_addr_i (read_ptr_q),
      .read_data_o (read_data)
  );

  // fifo read, at most three entries past the ram
  assign queue_used   = 3'(head_valid_q) + 3'(spare_count) + 3'(read_pending_q);
  assign read_request = (ram_count_q != '0) && (queue_used <= 3'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_count_q <= '0;
      read_ptr_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      ram_count_q <= ram_count_q + CountW'(write_valid_q) - CountW'(read_request);
      if (read_request) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      read_pending_q <= read_request;
    end
  end

  // upper time bits come back from P, since the fifo never spans 2^40
  assign read_word = fifo_word_t'(read_data);
  assign restore_upper = (read_word.time_low > previous_q[FifoTimeW-1:0]) ?
      previous_q[TimeW-1:FifoTimeW] - 1'b1 : previous_q[TimeW-1:FifoTimeW];

  always_comb begin
    restored.raw_time = {restore_upper, read_word.time_low};
    restored.crystal  = {LinkW'(LinkIndex), read_word.local_crystal};
    restored.energy   = read_word.energy;
    restored.pileup   = read_word.pileup;
  end

  // show-ahead head, refilled from the spare entries first
  assign head_valid_o = head_valid_q && running;
  assign head_o = head_q;
  assign head_pop = head_valid_q && (running ? head_ready_i : 1'b1);
  assign head_load = !head_valid_q || head_pop;
  assign spare_pop = head_load && spare_valid;
  assign spare_push = read_pending_q && !(head_load && !spare_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else if (head_load) begin
      head_valid_q <= spare_valid || read_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= spare_valid ? spare_head : restored;
    end
  end

  fc_fifo #(
      .T    (raw_single_t),
      .Depth(2)
  ) u_spare (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (spare_push),
      .in_ready_o (spare_ready),
      .in_data_i  (restored),
      .out_valid_o(spare_valid),
      .out_ready_i(spare_pop),
      .out_data_o (spare_head),
      .count_o    (spare_count)
  );

  assign leaf_empty = !check_valid_q && !write_valid_q && ram_count_q == '0 && !read_pending_q &&
      !spare_valid && !head_valid_q;

  // M less S and less 2^36, one cycle after the local copy of M
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
      latest_back_q <= '0;
      lag_limit_q <= '0;
      catch_up_q <= '0;
    end else begin
      latest_q <= latest_i;
      catch_up_q <= latest_back_q;
      latest_back_q.valid <= latest_q.valid;
      latest_back_q.value <= latest_q.value - TimeW'(skew_i);
      lag_limit_q.valid <= latest_q.valid;
      lag_limit_q.value <= {
        latest_q.value[TimeW-1:LagLimitW] - 1'b1, latest_q.value[LagLimitW-1:0]
      };
    end
  end

  // floor, raised every cycle unless backlogged
  assign floor_raise = !backlogged && latest_back_q.valid && (!floor_q.valid || time_before(
      floor_q.value, latest_back_q.value
  ));

  always_comb begin
    floor_d = floor_q;
    unique case (state_q)
      // follow M while joining, because singles of other links can still pass a node that has not
      // yet seen this link join
      LinkJoin: floor_d = latest_q;
      LinkRun: begin
        if (floor_raise) begin
          floor_d = latest_back_q;
        end
      end
      default:  floor_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
    end else begin
      floor_q <= floor_d;
    end
  end

  // the offer moves only while nothing is stored, because stored singles can be below the floor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
    end else if (!previous_valid_q || (floor_q.valid && time_before(
            previous_q, floor_q.value
        ))) begin
      candidate_q <= floor_q;
    end else begin
      candidate_q <= '{valid: 1'b1, value: previous_q};
    end
  end

  always_comb begin
    offer_d = offer_q;
    unique case (state_q)
      LinkJoin: offer_d = latest_q;
      LinkRun: begin
        if (leaf_empty && candidate_q.valid && (!offer_q.valid || time_before(
                offer_q.value, candidate_q.value
            ))) begin
          offer_d = candidate_q;
        end
      end
      default:  offer_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
    end else begin
      offer_q <= offer_d;
    end
  end

  always_comb begin
    if (!joined_o) begin
      wmark_o = '0;
    end else if (head_valid_q) begin
      wmark_o = '{valid: 1'b1, value: head_q.raw_time};
    end else begin
      wmark_o = offer_q;
    end
  end

  // cover points
  `FC_COVER(
      cov_ingress_silent_floor,
      running && leaf_empty && !beat_valid_q && floor_raise && previous_valid_q && time_before(
      previous_q, latest_back_q.value))
  `FC_COVER(cov_ingress_format, stat_q.format)
  `FC_COVER(cov_ingress_no_reference, stat_q.no_reference)
  `FC_COVER(cov_ingress_bad_crystal, stat_q.bad_crystal)
  `FC_COVER(cov_ingress_late, stat_q.late)
  `FC_COVER(cov_ingress_backward, early_stat.out_of_order && !forward_jump)
  `FC_COVER(cov_ingress_single_jump, forward_jump && single_in.kind == BeatSingle)
  `FC_COVER(cov_ingress_heartbeat_jump, forward_jump && single_in.kind == BeatHeartbeat)
  `FC_COVER(cov_ingress_jump_limit, forward_jump && !reference_d)
  `FC_COVER(cov_ingress_far_jump, forward_jump && !reference_kept)
  `FC_COVER(cov_ingress_lag_lost, beat_valid_q && running && lag_lost)
  `FC_COVER(cov_ingress_lag_lost_silent, !beat_valid_q && running && lag_lost)
  `FC_COVER(cov_ingress_backlog_caught_up, backlogged_q && caught_up && !blocked_q)
  `FC_COVER(cov_ingress_backlog_idle, backlogged_q && idle_end && !blocked_q)
  `FC_COVER(cov_ingress_join, state_q == LinkJoin && state_d == LinkRun)
  `FC_COVER(cov_ingress_join_held, state_q == LinkOff && enable_i && !quiet)

  // join and offer checks
  `FC_ASSERT(ingress_join_empty, state_q == LinkSettle && state_d == LinkJoin |-> leaf_empty)
  `FC_ASSERT(ingress_offer_monotone, running && $past(running) && $past(offer_q.valid)
                                     |-> !time_before(offer_q.value, $past(offer_q.value)))
  `FC_ASSERT(ingress_accept_above_offer, stat_d.accepted && offer_q.valid |-> !time_before(
                                         check_time_q, offer_q.value))

  // tready counts every beat in flight as a possible fifo entry
  assign reserved = (CountW + 1)'(ram_count_q) + (CountW + 1)'(beat_valid_q) +
      (CountW + 1)'(check_valid_q) + (CountW + 1)'(write_valid_q) + (CountW + 1)'(accept);
  assign tready_d = (state_d != LinkRun) || (reserved <= (CountW + 1)'(Depth - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= tready_d;
    end
  end

  assign tready_o = tready_q;

  // checks
`ifndef SYNTHESIS
  ingress_tready_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !tready_o)
  else $error("%m: tready high in reset");
`endif

  `FC_ASSERT(ingress_fifo_no_overflow, write_valid_q |-> ram_count_q < CountW'(Depth))
  `FC_ASSERT(ingress_fifo_no_underflow, read_request |-> ram_count_q != '0)
  `FC_ASSERT(ingress_spare_room, spare_push |-> spare_ready)
  `FC_ASSERT(ingress_head_held, head_valid_o && !head_ready_i |=> head_valid_o || !running)
  `FC_ASSERT(ingress_head_stable, head_valid_o && !head_ready_i |=> $stable(head_o) || !running)
  `FC_ASSERT(ingress_wmark_at_head,
             head_valid_o |-> wmark_o.valid && wmark_o.value == head_o.raw_time)
  `FC_ASSERT(ingress_floor_monotone, running && $past(running) && $past(floor_q.valid)
                                     |-> !time_before(floor_q.value, $past(floor_q.value)))
  `FC_ASSERT(ingress_accept_above_floor, stat_d.accepted && floor_q.valid |-> !time_before(
                                         check_time_q, floor_q.value))

  // counterparts of the merge proofs
  `FC_ASSERT(ingress_floor_joined_monotone, joined_o && $past(joined_o) && $past(floor_q.valid)
                                            |-> floor_q.valid && !time_before(
                                            floor_q.value, $past(floor_q.value)))
  `FC_ASSERT(ingress_join_first_offer, state_q == LinkJoin && !$past(state_q == LinkJoin)
                                       |-> !wmark_o.valid)
  `FC_ASSERT(ingress_join_offers_latest, state_q == LinkJoin && $past(state_q == LinkJoin)
                                         |-> wmark_o == $past(latest_i, 2))

endmodule
