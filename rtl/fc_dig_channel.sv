module fc_dig_channel
  import fc_pkg::*;
  import fc_dig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // samples and settings
    input sample_t    sample_i,
    // cycle of the sample in the record stage, two cycles behind sample_i
    input cycle_t     cycle_i,
    input logic       enable_i,
    input pulse_cfg_t pulse_cfg_i,
    // shape check settings of the sample in the front stage
    input shape_cfg_t shape_cfg_i,
    input chan_cfg_t  chan_cfg_i,

    output sample_t baseline_o,

    // record queue
    output logic         record_valid_o,
    input  logic         record_ready_i,
    output queue_entry_t record_o,
    output wmark_t       wmark_o,

    output chan_count_t count_o
);

  `include "fc_assert.svh"

  localparam int unsigned SignalDepth = MaxCfdDelay + 1;
  localparam int unsigned MaxPre = 2 ** PreW - 1;
  localparam int unsigned SatDepth = MaxPre + 1;
  localparam int unsigned LookbackDepth = CfdLookback + 1;
  localparam int unsigned LevelW = SignalW + 1;
  localparam int unsigned RiseW = PileupW + 1;
  localparam int unsigned DiffW = BaselineAccW + 1;
  localparam int unsigned PulseAgeW = InspectW + 1;
  localparam int unsigned BelowW = $clog2(RearmRun + 1);
  localparam int unsigned ShapeW = EnergySumW + 5;
  localparam int unsigned BackW = 3;
  localparam int unsigned WmarkBack = 4;
  localparam int unsigned CountW = 2;
  localparam int unsigned TailFloorAge = PeakSamples - 1;

  typedef logic signed [LevelW-1:0] level_t;

  // input sample
  sample_t                             sample_q;

  // baseline
  logic                                track;
  logic         [    BaselineAccW-1:0] accum_q;
  logic         [    BaselineAccW-1:0] accum_d;
  logic         [    BaselineAccW-1:0] accum_step;
  logic signed  [           DiffW-1:0] accum_diff;
  sample_t                             track_base_q;
  sample_t                             track_base_d;
  sample_t                             track_step_base;
  sample_t                             base;
  sample_t                             base_q;
  logic                                base_update;

  // signal and comparisons
  signal_t                             signal;
  signal_t      [     SignalDepth-1:0] signal_q;
  level_t                              rearm_level;
  logic signed  [         PileupW-1:0] pileup_diff;
  logic signed  [         PileupW-1:0] pileup_q;
  logic signed  [         PileupW-1:0] level_q;
  logic signed  [           RiseW-1:0] climb;
  logic signed  [         PileupW-1:0] relaxed;
  logic signed  [           RiseW-1:0] pileup_limit;
  level_t                              threshold_level;
  logic                                rising_q;
  logic                                fire;
  logic                                edge_seen;
  logic                                on_tail;
  logic                                armed_q;
  logic                                below;
  logic         [       PulseAgeW-1:0] tail_start;
  signal_t                             low_q;
  logic signed  [            LevelW:0] tail_rise;
  logic                                tail_edge;
  logic         [          BelowW-1:0] below_count;
  logic         [          BelowW-1:0] below_q;
  logic                                active;
  logic         [        SatDepth-1:0] full_scale_q;

  // pulse state
  chan_state_e                         state_q;
  chan_state_e                         state_d;
  logic         [       PulseAgeW-1:0] age_q;
  logic         [       PulseAgeW-1:0] age;
  logic         [       PulseAgeW-1:0] gate_end;
  logic                                in_pulse;
  logic                                expire;
  logic                                ongoing;
  logic                                in_gate;
  logic                                second_start;
  logic                                first_start;
  logic                                start;
  logic                                finish;
  logic                                loss;
  logic                                flag_q;
  logic                                reject_q;
  logic         [    EnergyShiftW-1:0] shift_q;

  // events toward the record stage
  logic                                start_q;
  logic                                finish_q;
  logic                                gate_q;
  logic                                abandon_q;
  logic                                finish_flag_q;
  logic                                finish_flag;
  logic                                finish_reject_q;
  logic         [    EnergyShiftW-1:0] finish_shift_q;

  // shape check
  signal_t                             peak_base;
  signal_t                             peak_q;
  logic signed  [          ShapeW-1:0] shape_sum;
  logic signed  [          ShapeW-1:0] shape_product;
  logic signed  [          ShapeW-1:0] shape_bound;
  logic                                shape_hit;
  // A copy of the settings in every channel, because one shared register drove about 570 multiplier
  // inputs across 64 channels and missed the clock before placement.
  shape_cfg_t                          shape_q;

  // timing signal
  cfd_t                                cfd;
  cfd_t         [   LookbackDepth-1:0] cfd_q;
  logic                                rise;
  logic         [     CfdLookback-1:0] rise_q;
  logic         [   LookbackDepth-1:0] rise_window;
  cfd_t         [   LookbackDepth-1:0] window_before;
  cfd_t         [   LookbackDepth-1:0] window_after;
  logic         [           BackW-1:0] hit_offset;
  cfd_t                                arm_level;
  cycle_t                              since_found;
  logic         [   LookbackDepth-1:0] slot_open;
  logic         [   LookbackDepth-1:0] slot_armed;
  logic                                search_armed_q;
  time_t                               hit_time;
  time_t                               bound_time;

  // record being built
  logic                                search_q;
  logic                                found_q;
  cfd_t                                before_q;
  cfd_t                                after_q;
  time_t                               found_time_q;
  energy_sum_t                         energy_q;
  energy_sum_t                         pre_sum;
  logic                                saturated_q;
  logic                                pre_saturated;
  logic                                hit;
  logic         [           BackW-1:0] hit_back;
  logic         [           BackW-1:0] hit_slot;
  energy_sum_t  [        SatDepth-1:0] pre_term;
  energy_sum_t  [      SatDepth/2-1:0] pre_pair;
  energy_sum_t  [      SatDepth/4-1:0] pre_quad;
  queue_entry_t                        record;
  logic                                keep;
  logic                                push;
  logic                                pop;

  // queue and watermark
  queue_entry_t [RecordQueueDepth-1:0] entry_q;
  logic         [          CountW-1:0] count_q;
  wmark_t                              wmark_q;
  time_t                               wmark_d;
  time_t                               low_entries;
  time_t                               low_pending;
  chan_count_t                         events_q;

  assign active = enable_i && chan_cfg_i.enable;

  // baseline in use for this sample
  assign track = (pulse_cfg_i.baseline_shift != '0) && chan_cfg_i.enable;
  assign base = track ? track_base_q : chan_cfg_i.baseline;
  assign signal = $signed({1'b0, sample_q}) - $signed({1'b0, base});

  // trigger, re-arm and pile-up edge
  assign threshold_level = level_t'({1'b0, chan_cfg_i.threshold});
  assign rearm_level = threshold_level - level_t'({1'b0, pulse_cfg_i.hysteresis});
  assign fire = active && armed_q && (signal >= $signed({1'b0, chan_cfg_i.threshold}));
  assign below = level_t'(signal) < rearm_level;
  assign below_count = !below ? '0 :
      (below_q == BelowW'(RearmRun)) ? below_q : below_q + BelowW'(1);
  assign pileup_diff = (pulse_cfg_i.pileup_delay == PileupDelayW'(2)) ? signal - signal_q[1] :
      signal - signal_q[0];
  // A positive valley is not relaxed, because it sits on a pulse's own rise, where a relaxed
  // reference would turn a flat top into a second edge.
  assign relaxed = level_q[PileupW-1] ? level_q - (level_q >>> 3) : level_q;
  assign climb = RiseW'(pileup_diff) - RiseW'(relaxed);
  assign pileup_limit = RiseW'({1'b0, pulse_cfg_i.pileup_threshold});
  assign edge_seen = active && !rising_q && (climb >= pileup_limit);
  assign on_tail = level_t'(signal_q[TailLookback-1]) >= rearm_level;

  // tail edge, a rise above the lowest sample since the later of the gate end and the peak
  assign tail_start = (gate_end > PulseAgeW'(TailFloorAge)) ? gate_end : PulseAgeW'(TailFloorAge);
  assign tail_rise = (LevelW + 1)'(signal) - (LevelW + 1)'(low_q);
  assign tail_edge = ongoing && !armed_q && (age > tail_start) && (tail_rise >= $signed(
      {3'b0, chan_cfg_i.threshold}
  ));

  // pulse rules in order: expiry, start, gate edge, tail edge
  assign gate_end = PulseAgeW'(pulse_cfg_i.gate) - PulseAgeW'(pulse_cfg_i.pre) - PulseAgeW'(1);
  assign in_pulse = state_q != ChanIdle;
  assign age = age_q + PulseAgeW'(1);
  assign expire = in_pulse && (age == PulseAgeW'(pulse_cfg_i.inspect) + PulseAgeW'(InspectExtra));
  assign ongoing = active && in_pulse && !expire;
  assign in_gate = state_q == ChanGate;
  assign first_start = active && !ongoing && (fire || (edge_seen && !armed_q));
  assign second_start = ongoing && !in_gate && (age > PulseAgeW'(PileupBlank)) &&
      (fire || tail_edge || edge_seen);
  assign loss = ongoing && in_gate && (edge_seen || fire) && (age > PulseAgeW'(PileupBlank));
  assign start = first_start || second_start;
  assign finish = active && in_pulse && (expire || second_start);

  always_comb begin
    state_d = state_q;
    if (!active) begin
      state_d = ChanIdle;
    end else if (start) begin
      state_d = (gate_end >= PulseAgeW'(1)) ? ChanGate : ChanTail;
    end else if (expire) begin
      state_d = ChanIdle;
    end else if (in_pulse && (age >= gate_end)) begin
      state_d = ChanTail;
    end
  end

  // The peak starts from s[t] one sample after the trigger, so a pulse that starts at the sample
  // where the previous one completes leaves that pulse's peak for the record stage.
  assign peak_base = (age == PulseAgeW'(1)) ? signal_q[0] : peak_q;

  // tracked baseline, rounded candidates ahead of the select
  assign base_update = track && !in_pulse && armed_q && (signal < $signed(
      {1'b0, chan_cfg_i.threshold}
  ));
  assign accum_diff = $signed({1'b0, sample_q, BaselineFracW'(0)}) - $signed({1'b0, accum_q});
  assign accum_step = BaselineAccW'(accum_q + BaselineAccW'(accum_diff >>>
                                                            pulse_cfg_i.baseline_shift));
  assign track_step_base = SampleW'((accum_step + BaselineAccW'(128)) >> BaselineFracW);

  always_comb begin
    accum_d = accum_q;
    track_base_d = track_base_q;
    if (!track) begin
      accum_d = {chan_cfg_i.baseline, BaselineFracW'(0)};
      track_base_d = chan_cfg_i.baseline;
    end else if (base_update) begin
      accum_d = accum_step;
      track_base_d = track_step_base;
    end
  end

  // front stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
      accum_q <= '0;
      track_base_q <= '0;
      base_q <= '0;
      signal_q <= '0;
      full_scale_q <= '0;
      pileup_q <= '0;
      armed_q <= 1'b1;
      below_q <= '0;
      peak_q <= '0;
      low_q <= '0;
      state_q <= ChanIdle;
      age_q <= '0;
      flag_q <= 1'b0;
      reject_q <= 1'b0;
      shift_q <= '0;
    end else begin
      sample_q <= sample_i;
      accum_q <= accum_d;
      track_base_q <= track_base_d;
      base_q <= base;
      signal_q <= {signal_q[SignalDepth-2:0], signal};
      full_scale_q <= {full_scale_q[SatDepth-2:0], sample_q == FullScale};
      pileup_q <= pileup_diff;
      below_q <= below_count;
      if (in_pulse && age < PulseAgeW'(PeakSamples)) begin
        peak_q <= (signal > peak_base) ? signal : peak_base;
      end
      if (in_pulse && (age == tail_start || (age > tail_start && signal < low_q))) begin
        low_q <= signal;
      end
      if (!active) begin
        armed_q <= 1'b1;
      end else if (fire) begin
        armed_q <= 1'b0;
      end else if (below_count > BelowW'(pulse_cfg_i.rearm_hold)) begin
        armed_q <= 1'b1;
      end
      state_q <= state_d;
      age_q   <= start ? '0 : age;
      if (start) begin
        flag_q   <= second_start || on_tail;
        reject_q <= pulse_cfg_i.pileup_reject;
        shift_q  <= pulse_cfg_i.energy_shift;
      end else if (loss) begin
        flag_q <= 1'b1;
      end
    end
  end

  // pile-up detector, rising after an edge until p falls, then a valley relaxing toward zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q  <= '0;
      rising_q <= 1'b0;
    end else if (!active) begin
      level_q  <= pileup_diff;
      rising_q <= 1'b0;
    end else if (rising_q) begin
      level_q  <= pileup_diff;
      rising_q <= pileup_diff >= pileup_q;
    end else if (edge_seen) begin
      level_q  <= pileup_diff;
      rising_q <= 1'b1;
    end else begin
      level_q <= (pileup_diff < relaxed) ? pileup_diff : relaxed;
    end
  end

  // events toward the record stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      finish_q <= 1'b0;
      gate_q <= 1'b0;
      abandon_q <= 1'b0;
      finish_flag_q <= 1'b0;
      finish_reject_q <= 1'b0;
      finish_shift_q <= '0;
      shape_q <= '0;
    end else begin
      start_q <= start;
      finish_q <= finish;
      gate_q <= ongoing && in_gate;
      abandon_q <= in_pulse && !active;
      finish_flag_q <= flag_q || second_start;
      finish_reject_q <= reject_q;
      finish_shift_q <= shift_q;
      shape_q <= shape_cfg_i;
    end
  end

  // constant-fraction signal of the sample in the record stage
  assign cfd = (CfdW'(signal_q[pulse_cfg_i.cfd_delay]) <<< 4) - CfdW'($signed(
      {1'b0, pulse_cfg_i.cfd_fraction}
  )) * CfdW'(signal_q[0]);
  assign rise = (cfd_q[0] <= 0) && (cfd > 0);

  // candidate crossings of a new pulse, oldest first
  always_comb begin
    for (int back = 0; back < int'(CfdLookback); back++) begin
      rise_window[back]   = rise_q[CfdLookback-1-back];
      window_before[back] = cfd_q[CfdLookback-back];
      window_after[back]  = cfd_q[CfdLookback-1-back];
    end
    rise_window[CfdLookback]   = rise;
    window_before[CfdLookback] = cfd_q[0];
    window_after[CfdLookback]  = cfd;
  end

  // time of sample m - 1, and the earliest a crossing still to come can have
  assign hit_offset = (start_q ? hit_back : '0) + BackW'(1);
  assign hit_time   = {cycle_i - cycle_t'(hit_offset), CycleShift'(0)};
  assign bound_time = {cycle_i - cycle_t'(WmarkBack), CycleShift'(0)};

  // gate sum of a new pulse, the samples before the trigger masked by pre
  always_comb begin
    for (int back = 0; back < int'(SatDepth); back++) begin
      pre_term[back] = (back <= int'(pulse_cfg_i.pre)) ? EnergySumW'(signal_q[back]) : '0;
    end
    for (int index = 0; index < int'(SatDepth / 2); index++) begin
      pre_pair[index] = pre_term[2*index] + pre_term[2*index+1];
    end
    for (int index = 0; index < int'(SatDepth / 4); index++) begin
      pre_quad[index] = pre_pair[2*index] + pre_pair[2*index+1];
    end
    pre_sum = pre_quad[0] + pre_quad[1];
    pre_saturated = 1'b0;
    for (int back = 0; back < int'(SatDepth); back++) begin
      if (back <= int'(pulse_cfg_i.pre)) begin
        pre_saturated = pre_saturated || full_scale_q[back];
      end
    end
  end

  // A pulse started by a second edge opens its window after the crossing of the pulse it ends,
  // which is still in found_q in this cycle, and the search arms once c reaches -CFD_ARM.
  assign arm_level   = -CfdW'($signed({1'b0, pulse_cfg_i.cfd_arm}));
  assign since_found = cycle_i - found_time_q[TimeW-1:CycleShift];

  always_comb begin
    for (int slot = 0; slot <= int'(CfdLookback); slot++) begin
      slot_open[slot]  = !found_q || (since_found > cycle_t'(32'(CfdLookback + 1 - slot)));
      slot_armed[slot] = slot_open[slot] && (window_before[slot] <= arm_level);
      if (slot > 0) begin
        slot_armed[slot] = slot_armed[slot] || slot_armed[slot-1];
      end
    end
  end

  // first crossing of a new pulse or of the one in its gate
  always_comb begin
    hit = 1'b0;
    hit_slot = '0;
    if (start_q) begin
      for (int slot = int'(CfdLookback); slot >= 0; slot--) begin
        if (rise_window[slot] && slot_open[slot] && slot_armed[slot]) begin
          hit = 1'b1;
          hit_slot = BackW'(slot);
        end
      end
    end else begin
      hit = search_q && gate_q && rise && (search_armed_q || (cfd_q[0] <= arm_level));
    end
  end

  // shape check of a pulse completed by expiry, against the settings of its last sample
  assign shape_sum = ShapeW'(energy_q) <<< 4;
  assign shape_product = $signed({1'b0, shape_q.ratio}) * ShapeW'(peak_q);
  assign shape_bound = shape_product + ShapeW'($signed({1'b0, shape_q.margin, 4'b0}));
  assign shape_hit = (shape_q.ratio != '0) && !saturated_q && (shape_sum > shape_bound);
  assign finish_flag = finish_flag_q || shape_hit;

  // record of a finished pulse
  always_comb begin
    record.sample_time = found_time_q;
    record.cfd_before = before_q;
    record.cfd_after = after_q;
    record.energy_sum = energy_q;
    record.energy_shift = finish_shift_q;
    record.pileup = finish_flag;
  end

  assign hit_back = BackW'(CfdLookback) - hit_slot;
  assign keep = finish_q && found_q && !(finish_flag && finish_reject_q);
  assign push = keep && (count_q != CountW'(RecordQueueDepth));
  assign pop = record_valid_o && record_ready_i;

  // record stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfd_q <= '0;
      rise_q <= '0;
      search_q <= 1'b0;
      search_armed_q <= 1'b0;
      found_q <= 1'b0;
      before_q <= '0;
      after_q <= '0;
      found_time_q <= '0;
      energy_q <= '0;
      saturated_q <= 1'b0;
    end else begin
      cfd_q  <= {cfd_q[LookbackDepth-2:0], cfd};
      rise_q <= {rise_q[CfdLookback-2:0], rise};
      if (abandon_q) begin
        search_q <= 1'b0;
        found_q  <= 1'b0;
      end else if (start_q) begin
        search_q <= !hit;
        search_armed_q <= slot_armed[CfdLookback];
        found_q <= hit;
        energy_q <= pre_sum;
        saturated_q <= pre_saturated;
      end else if (gate_q) begin
        energy_q <= energy_q + EnergySumW'(signal_q[0]);
        search_armed_q <= search_armed_q || (cfd_q[0] <= arm_level);
        saturated_q <= saturated_q || full_scale_q[0];
        if (hit) begin
          search_q <= 1'b0;
          found_q  <= 1'b1;
        end
      end else if (finish_q) begin
        search_q <= 1'b0;
        found_q  <= 1'b0;
      end
      if (hit && !abandon_q) begin
        if (start_q) begin
          before_q <= window_before[hit_slot];
          after_q  <= window_after[hit_slot];
        end else begin
          before_q <= cfd_q[0];
          after_q  <= cfd;
        end
        found_time_q <= hit_time;
      end
    end
  end

  // two-entry record queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + CountW'(1);
    end else if (pop && !push) begin
      count_q <= count_q - CountW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      entry_q[0] <= (push && (count_q == CountW'(1))) ? record : entry_q[1];
    end
    if (push && !pop) begin
      entry_q[count_q[0]] <= record;
    end
  end

  assign record_valid_o = count_q != '0;
  assign record_o = entry_q[0];

  // watermark over the queue, the pending crossing and the next triggers
  always_comb begin
    low_entries = bound_time;
    if (count_q != '0 && time_before(entry_q[0].sample_time, low_entries)) begin
      low_entries = entry_q[0].sample_time;
    end
    if (count_q == CountW'(2) && time_before(entry_q[1].sample_time, low_entries)) begin
      low_entries = entry_q[1].sample_time;
    end
    low_pending = low_entries;
    if (found_q && time_before(found_time_q, low_pending)) begin
      low_pending = found_time_q;
    end
    wmark_d = low_pending;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wmark_q <= '0;
    end else begin
      wmark_q.valid <= 1'b1;
      wmark_q.value <= wmark_d;
    end
  end

  assign wmark_o = wmark_q;

  // counter events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.trigger <= start;
      events_q.sent <= pop;
      events_q.flagged <= finish_q && found_q && finish_flag;
      events_q.pileup_loss <= loss || (finish_q && !found_q && finish_flag);
      events_q.queue_loss <= keep && !push;
      events_q.no_crossing <= finish_q && !found_q && !finish_flag;
      events_q.saturated <= finish_q && saturated_q;
    end
  end

  assign count_o = events_q;
  assign baseline_o = base_q;

  `FC_ASSERT_HANDSHAKE(record, record_valid_o, record_ready_i, record_o)
  `FC_ASSERT(queue_count_range, count_q <= CountW'(RecordQueueDepth))
  `FC_ASSERT(queue_no_overflow, push |-> count_q < CountW'(RecordQueueDepth))
  `FC_ASSERT(queue_head_bound, wmark_o.valid && count_q != '0 |-> !time_before(
                               entry_q[0].sample_time, wmark_o.value))
  `FC_ASSERT(queue_tail_bound, wmark_o.valid && count_q == CountW'(2) |-> !time_before(
                               entry_q[1].sample_time, wmark_o.value))
  `FC_ASSERT(record_found, push |-> found_q)
  `FC_ASSERT(search_exclusive, !(search_q && found_q))
  `FC_ASSERT(pulse_idle_inactive, !active |=> state_q == ChanIdle)
  `FC_ASSERT(events_exclusive, !(finish_q && gate_q))
  `FC_ASSERT(losses_exclusive, !(loss && finish_q && !found_q && finish_flag))

  // pulse states
  `FC_COVER(cov_state_idle, state_q == ChanIdle)
  `FC_COVER(cov_state_gate, state_q == ChanGate)
  `FC_COVER(cov_state_tail, state_q == ChanTail)

  // pile-up table rows
  `FC_COVER(cov_pileup_blanked, ongoing && edge_seen && age <= PulseAgeW'(PileupBlank))
  `FC_COVER(cov_pileup_in_gate, loss && edge_seen)
  `FC_COVER(cov_trigger_in_gate, loss && fire)
  `FC_COVER(cov_pileup_after_gate, second_start && edge_seen)
  `FC_COVER(cov_trigger_after_gate, second_start && fire)
  `FC_COVER(cov_pileup_after_inspect, first_start && !armed_q && edge_seen)
  `FC_COVER(cov_start_on_tail, first_start && on_tail)
  `FC_COVER(cov_tail_edge, second_start && tail_edge && !fire && !edge_seen)
  `FC_COVER(cov_window_after_crossing, start_q && found_q && !slot_open[0])
  `FC_COVER(cov_crossing_unarmed, start_q && |(rise_window & slot_open & ~slot_armed))
  `FC_COVER(cov_shape_flag, finish_q && !finish_flag_q && shape_hit)
  `FC_COVER(cov_rearm_held,
            active && !armed_q && below && !fire && below_count <= BelowW'(pulse_cfg_i.rearm_hold))

  // errors
  `FC_COVER(cov_no_crossing, finish_q && !found_q && !finish_flag)
  `FC_COVER(cov_queue_full, keep && !push)
  `FC_COVER(cov_pileup_loss, loss)
  `FC_COVER(cov_flagged_no_crossing, finish_q && !found_q && finish_flag)
  `FC_COVER(cov_reject, finish_q && found_q && finish_flag && finish_reject_q)

  `FC_COVER(cov_crossing_before_trigger, start_q && hit && hit_back > BackW'(1))

endmodule
