module fc_dig_csr
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Channels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // configuration port
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // address bits 1:0 are ignored
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes are ignored
    input  logic [           2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  apb_pready_o,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    // settings
    output dig_cfg_t                      cfg_o,
    output logic                          enable_rising_o,
    output logic                          cascade_rising_o,
    output chan_cfg_t      [Channels-1:0] chan_cfg_o,
    output local_crystal_t [Channels-1:0] crystal_map_o,

    // time base
    output time_load_t   time_load_o,
    input  time_status_t time_status_i,
    input  time_t        time_i,

    // fine-time table
    output fine_write_t                 fine_write_o,
    output logic        [FractionW-1:0] fine_read_index_o,
    input  fine_t                       fine_read_value_i,

    // status and counter events
    input sample_t     [Channels-1:0] baseline_i,
    input chan_count_t [Channels-1:0] chan_count_i,
    input casc_count_t                casc_count_i,
    input logic                       heartbeat_sent_i,
    input logic                       sort_drop_i,

    output logic irq_o
);

  `include "fc_assert.svh"

  typedef logic [ApbDataW-1:0] word_t;

  localparam int unsigned StrbW = ApbDataW / 8;
  localparam int unsigned IndexW = 8;
  localparam int unsigned CountIndexW = 3;
  localparam int unsigned ChanIndexW = $clog2(Channels);
  localparam word_t IdValue = 32'h4644_0100;
  localparam logic [CfdDelayW-1:0] CfdDelayReset = 4'd2;
  localparam logic [CfdFractionW-1:0] CfdFractionReset = 4'd8;
  localparam logic [PileupDelayW-1:0] PileupDelayReset = 2'd1;
  localparam logic [GateW-1:0] GateReset = 6'd32;
  localparam logic [PreW-1:0] PreReset = 3'd2;
  localparam logic [InspectW-1:0] InspectReset = 7'd64;
  localparam sample_t HysteresisReset = 12'd16;
  localparam sample_t PileupThresholdReset = 12'd64;
  localparam logic [EnergyShiftW-1:0] EnergyShiftReset = 4'd4;
  localparam sample_t ThresholdReset = 12'd64;
  localparam logic [HeartbeatIntervalW-1:0] HeartbeatReset = HeartbeatIntervalW'(MaxHeartbeatInterval);
  localparam int unsigned CountEvents = ChanCounters;

  typedef enum logic [4:0] {
    RegUnmapped,
    RegId,
    RegBuild,
    RegControl,
    RegStatus,
    RegTimeLoadLo,
    RegTimeLoadHi,
    RegTimeArm,
    RegTimeOffset,
    RegTimeNowLo,
    RegTimeNowHi,
    RegCascadeSkew,
    RegHeartbeat,
    RegCfd,
    RegPulse,
    RegHysteresis,
    RegPileup,
    RegEnergy,
    RegShape,
    RegSnapshot,
    RegIrqStatus,
    RegIrqEnable,
    RegIrqRaw,
    RegCount,
    RegThreshold,
    RegBaseline,
    RegBaselineNow,
    RegChannel,
    RegFine,
    RegChanCount
  } reg_e;

  function automatic reg_e global_reg(input logic [9:0] offset);
    unique case (offset)
      10'h000: return RegId;
      10'h004: return RegBuild;
      10'h008: return RegControl;
      10'h00C: return RegStatus;
      10'h010: return RegTimeLoadLo;
      10'h014: return RegTimeLoadHi;
      10'h018: return RegTimeArm;
      10'h01C: return RegTimeOffset;
      10'h020: return RegTimeNowLo;
      10'h024: return RegTimeNowHi;
      10'h028: return RegCascadeSkew;
      10'h02C: return RegHeartbeat;
      10'h040: return RegCfd;
      10'h044: return RegPulse;
      10'h048: return RegHysteresis;
      10'h04C: return RegPileup;
      10'h050: return RegEnergy;
      10'h054: return RegShape;
      10'h060: return RegSnapshot;
      10'h070: return RegIrqStatus;
      10'h074: return RegIrqEnable;
      10'h078: return RegIrqRaw;
      10'h080, 10'h084, 10'h088, 10'h08C, 10'h090, 10'h094, 10'h098, 10'h09C, 10'h0A0:
      return RegCount;
      default: return RegUnmapped;
    endcase
  endfunction

  function automatic logic read_only(input reg_e register);
    unique case (register)
      RegId, RegBuild, RegStatus, RegTimeNowLo, RegTimeNowHi, RegIrqRaw, RegCount, RegBaselineNow,
          RegChanCount:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic word_t merge(input word_t old_word, input word_t data,
                                  input logic [StrbW-1:0] strb);
    word_t mask;
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return (data & mask) | (old_word & ~mask);
  endfunction

  function automatic logic cfd_in_range(input logic [CfdDelayW-1:0] delay,
                                        input logic [CfdFractionW-1:0] fraction,
                                        input logic [PileupDelayW-1:0] pileup_delay);
    return delay >= 1 && 32'(delay) <= MaxCfdDelay && fraction != '0 && pileup_delay >= 1 &&
        pileup_delay <= 2;
  endfunction

  function automatic logic pulse_in_range(input logic [GateW-1:0] gate, input logic [PreW-1:0] pre,
                                          input logic [InspectW-1:0] inspect);
    return GateW'(pre) < gate && InspectW'(gate) <= inspect;
  endfunction

  // global registers
  logic                                               enable_q;
  logic                                               cascade_enable_q;
  logic           [    TimeW-1:CycleShift]            time_load_q;
  logic                                               time_armed_q;
  logic signed    [    DigTimeOffsetW-1:0]            time_offset_q;
  logic           [            TimeW-1:32]            time_now_hi_q;
  logic           [      CascadeSkewW-1:0]            cascade_skew_q;
  logic           [HeartbeatIntervalW-1:0]            heartbeat_q;
  logic           [         CfdDelayW-1:0]            cfd_delay_q;
  logic           [      CfdFractionW-1:0]            cfd_fraction_q;
  logic           [      PileupDelayW-1:0]            pileup_delay_q;
  logic           [           CfdArmW-1:0]            cfd_arm_q;
  logic           [             GateW-1:0]            gate_q;
  logic           [              PreW-1:0]            pre_q;
  logic           [          InspectW-1:0]            inspect_q;
  sample_t                                            hysteresis_q;
  logic           [        RearmHoldW-1:0]            rearm_hold_q;
  logic           [       ShapeRatioW-1:0]            shape_ratio_q;
  logic           [      ShapeMarginW-1:0]            shape_margin_q;
  sample_t                                            pileup_threshold_q;
  logic                                               pileup_reject_q;
  logic           [      EnergyShiftW-1:0]            energy_shift_q;
  logic           [    BaselineShiftW-1:0]            baseline_shift_q;
  logic           [           DigIrqs-1:0]            irq_enable_q;
  logic           [           DigIrqs-1:0]            irq_raw;

  // channel registers
  sample_t        [          Channels-1:0]            threshold_q;
  sample_t        [          Channels-1:0]            baseline_q;
  logic           [          Channels-1:0]            chan_enable_q;
  local_crystal_t [          Channels-1:0]            crystal_q;

  // counters
  logic           [       DigCounters-1:0][StatW-1:0] global_snap_q;
  logic                                               snapshot_busy;
  logic           [             StatW-1:0]            chan_count_word;

  // address decode in every selected cycle, so the access phase reads registers
  reg_e                                               decode_reg;
  logic           [            IndexW-1:0]            decode_index;
  logic           [       CountIndexW-1:0]            decode_count;
  word_t                                              decode_data;
  logic                                               decode_refused;
  logic           [          ChannelW-1:0]            decode_channel;
  logic                                               channel_mapped;
  logic                                               count_mapped;

  assign decode_channel = apb_paddr_i[12] ? apb_paddr_i[10:5] : apb_paddr_i[9:4];
  assign channel_mapped = 32'(decode_channel) < Channels;
  assign count_mapped   = channel_mapped && !apb_paddr_i[11] && apb_paddr_i[4:2] != 3'd7;

  always_comb begin
    decode_reg   = RegUnmapped;
    decode_index = apb_paddr_i[9:2];
    decode_count = apb_paddr_i[4:2];
    unique case (apb_paddr_i[15:12])
      4'h0: begin
        unique case (apb_paddr_i[11:10])
          2'd0: decode_reg = global_reg(apb_paddr_i[9:0] & 10'h3FC);
          2'd1: begin
            decode_index = IndexW'(decode_channel);
            if (channel_mapped) begin
              unique case (apb_paddr_i[3:2])
                2'd0: decode_reg = RegThreshold;
                2'd1: decode_reg = RegBaseline;
                2'd2: decode_reg = RegBaselineNow;
                default: decode_reg = RegChannel;
              endcase
            end
          end
          2'd2: decode_reg = RegFine;
          default: decode_reg = RegUnmapped;
        endcase
      end
      4'h1: begin
        decode_index = IndexW'(decode_channel);
        if (count_mapped) begin
          decode_reg = RegChanCount;
        end
      end
      default: decode_reg = RegUnmapped;
    endcase
  end

  // read data
  logic [ChanIndexW-1:0] channel;

  assign channel = decode_index[ChanIndexW-1:0];
  assign fine_read_index_o = apb_paddr_i[9:2];

  always_comb begin
    decode_data = '0;
    unique case (decode_reg)
      RegId: decode_data = IdValue;
      RegBuild: decode_data = 32'(Channels);
      RegControl: decode_data = {30'b0, cascade_enable_q, enable_q};
      RegStatus: decode_data = {31'b0, time_status_i.armed};
      RegTimeLoadLo: decode_data = {time_load_q[31:CycleShift], CycleShift'(0)};
      RegTimeLoadHi: decode_data = 32'(time_load_q[TimeW-1:32]);
      RegTimeOffset: decode_data = 32'(time_offset_q);
      RegTimeNowHi: decode_data = 32'(time_now_hi_q);
      RegCascadeSkew: decode_data = 32'(cascade_skew_q);
      RegHeartbeat: decode_data = 32'(heartbeat_q);
      RegCfd: decode_data = {4'b0, cfd_arm_q, 6'b0, pileup_delay_q, cfd_fraction_q, cfd_delay_q};
      RegPulse: decode_data = {9'b0, inspect_q, 5'b0, pre_q, 2'b0, gate_q};
      RegHysteresis: decode_data = {14'b0, rearm_hold_q, 4'b0, hysteresis_q};
      RegPileup: decode_data = {15'b0, pileup_reject_q, 4'b0, pileup_threshold_q};
      RegEnergy: decode_data = {21'b0, baseline_shift_q, 4'b0, energy_shift_q};
      RegShape: decode_data = {shape_margin_q, 7'b0, shape_ratio_q};
      RegSnapshot: decode_data = {31'b0, snapshot_busy};
      RegIrqStatus: decode_data = 32'(irq_raw & irq_enable_q);
      RegIrqEnable: decode_data = 32'(irq_enable_q);
      RegIrqRaw: decode_data = 32'(irq_raw);
      RegCount: decode_data = global_snap_q[apb_paddr_i[5:2]];
      RegThreshold: decode_data = 32'(threshold_q[channel]);
      RegBaseline: decode_data = 32'(baseline_q[channel]);
      RegBaselineNow: decode_data = 32'(baseline_i[channel]);
      RegChannel: decode_data = {6'b0, crystal_q[channel], 15'b0, chan_enable_q[channel]};
      RegFine: decode_data = 32'(unsigned'(fine_read_value_i));
      default: decode_data = '0;
    endcase
  end

  // refusals, decided on the value a write would leave
  word_t setup_written;

  assign setup_written = merge(decode_data, apb_pwdata_i, apb_pstrb_i);

  always_comb begin
    unique case (decode_reg)
      RegUnmapped: decode_refused = 1'b1;
      RegChanCount: decode_refused = apb_pwrite_i || snapshot_busy;
      RegTimeOffset: decode_refused = apb_pwrite_i && enable_q;
      RegCfd:
      decode_refused = apb_pwrite_i &&
          (enable_q || !cfd_in_range(setup_written[3:0], setup_written[7:4], setup_written[9:8]));
      RegPulse:
      decode_refused = apb_pwrite_i &&
          (enable_q ||
           !pulse_in_range(setup_written[5:0], setup_written[10:8], setup_written[22:16]));
      RegHeartbeat: begin
        decode_refused = apb_pwrite_i && (32'(setup_written[3:0]) < MinHeartbeatInterval ||
                                          32'(setup_written[3:0]) > MaxHeartbeatInterval);
      end
      RegSnapshot:
      decode_refused = apb_pwrite_i && snapshot_busy && apb_pstrb_i[0] && apb_pwdata_i[0];
      default: decode_refused = apb_pwrite_i && read_only(decode_reg);
    endcase
  end

  logic               decode_valid_q;
  reg_e               reg_q;
  logic  [IndexW-1:0] index_q;
  logic               write_q;
  logic               refused_q;
  word_t              read_data_q;
  word_t              written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      reg_q <= RegUnmapped;
      index_q <= '0;
      write_q <= 1'b0;
      refused_q <= 1'b0;
      read_data_q <= '0;
      written_q <= '0;
    end else begin
      decode_valid_q <= apb_psel_i;
      if (apb_psel_i) begin
        reg_q <= decode_reg;
        index_q <= decode_index;
        write_q <= apb_pwrite_i;
        refused_q <= decode_refused;
        read_data_q <= decode_data;
        written_q <= setup_written;
      end
    end
  end

  // access phase
  logic access;
  logic commit;
  logic commit_write;
  logic commit_read;

  assign access = apb_psel_i && apb_penable_i;
  assign commit = access && apb_pready_o && !refused_q;
  assign commit_write = commit && write_q;
  assign commit_read = commit && !write_q;

  assign apb_pready_o = decode_valid_q;
  assign apb_pslverr_o = decode_valid_q && refused_q;

  always_comb begin
    if (refused_q) begin
      apb_prdata_o = '0;
    end else begin
      unique case (reg_q)
        RegTimeNowLo: apb_prdata_o = time_i[31:0];
        RegChanCount: apb_prdata_o = chan_count_word;
        default: apb_prdata_o = read_data_q;
      endcase
    end
  end

  function automatic logic writes(input reg_e register);
    return commit_write && reg_q == register;
  endfunction

  // time load and snapshot commands
  logic snapshot;

  assign snapshot = writes(RegSnapshot) && apb_pstrb_i[0] && apb_pwdata_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_armed_q <= 1'b0;
    end else if (writes(RegTimeArm)) begin
      time_armed_q <= apb_pwdata_i[0];
    end else if (time_status_i.applied || time_status_i.refused) begin
      time_armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_now_hi_q <= '0;
    end else if (commit_read && reg_q == RegTimeNowLo) begin
      time_now_hi_q <= time_i[TimeW-1:32];
    end
  end

  // global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      cascade_enable_q <= 1'b0;
      time_load_q <= '0;
      time_offset_q <= '0;
      cascade_skew_q <= CascadeSkewW'(DefaultCascadeSkew);
      heartbeat_q <= HeartbeatReset;
      cfd_delay_q <= CfdDelayReset;
      cfd_fraction_q <= CfdFractionReset;
      pileup_delay_q <= PileupDelayReset;
      cfd_arm_q <= '0;
      gate_q <= GateReset;
      pre_q <= PreReset;
      inspect_q <= InspectReset;
      hysteresis_q <= HysteresisReset;
      rearm_hold_q <= '0;
      shape_ratio_q <= '0;
      shape_margin_q <= '0;
      pileup_threshold_q <= PileupThresholdReset;
      pileup_reject_q <= 1'b0;
      energy_shift_q <= EnergyShiftReset;
      baseline_shift_q <= '0;
      irq_enable_q <= '0;
    end else if (commit_write) begin
      unique case (reg_q)
        RegControl: {cascade_enable_q, enable_q} <= written_q[1:0];
        RegTimeLoadLo: time_load_q[31:CycleShift] <= written_q[31:CycleShift];
        RegTimeLoadHi: time_load_q[TimeW-1:32] <= written_q[TimeW-33:0];
        RegTimeOffset: time_offset_q <= written_q;
        RegCascadeSkew: cascade_skew_q <= written_q[CascadeSkewW-1:0];
        RegHeartbeat: heartbeat_q <= written_q[HeartbeatIntervalW-1:0];
        RegCfd: begin
          {pileup_delay_q, cfd_fraction_q, cfd_delay_q} <= written_q[9:0];
          cfd_arm_q <= written_q[27:16];
        end
        RegPulse: begin
          gate_q <= written_q[5:0];
          pre_q <= written_q[10:8];
          inspect_q <= written_q[22:16];
        end
        RegHysteresis: begin
          hysteresis_q <= written_q[SampleW-1:0];
          rearm_hold_q <= written_q[17:16];
        end
        RegPileup: begin
          pileup_threshold_q <= written_q[SampleW-1:0];
          pileup_reject_q <= written_q[16];
        end
        RegEnergy: begin
          energy_shift_q   <= written_q[3:0];
          baseline_shift_q <= written_q[10:8];
        end
        RegShape: begin
          shape_ratio_q  <= written_q[8:0];
          shape_margin_q <= written_q[31:16];
        end
        RegIrqEnable: irq_enable_q <= written_q[DigIrqs-1:0];
        default: ;
      endcase
    end
  end

  // channel registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Channels; index++) begin
        threshold_q[index] <= ThresholdReset;
        baseline_q[index] <= '0;
        chan_enable_q[index] <= 1'b0;
        crystal_q[index] <= LocalCrystalW'(index);
      end
    end else if (commit_write) begin
      unique case (reg_q)
        RegThreshold: threshold_q[index_q[ChanIndexW-1:0]] <= written_q[SampleW-1:0];
        RegBaseline: baseline_q[index_q[ChanIndexW-1:0]] <= written_q[SampleW-1:0];
        RegChannel: begin
          chan_enable_q[index_q[ChanIndexW-1:0]] <= written_q[0];
          crystal_q[index_q[ChanIndexW-1:0]] <= written_q[16+:LocalCrystalW];
        end
        default: ;
      endcase
    end
  end

  // fine-time table
  assign fine_write_o.valid = writes(RegFine);
  assign fine_write_o.index = index_q;
  assign fine_write_o.value = written_q[FineW-1:0];

  // per-channel counters
  logic [Channels-1:0][CountEvents-1:0] chan_events;
  logic                                 count_read;

  always_comb begin
    for (int unsigned index = 0; index < Channels; index++) begin
      chan_events[index][0] = chan_count_i[index].trigger;
      chan_events[index][1] = chan_count_i[index].sent;
      chan_events[index][2] = chan_count_i[index].flagged;
      chan_events[index][3] = chan_count_i[index].pileup_loss;
      chan_events[index][4] = chan_count_i[index].queue_loss;
      chan_events[index][5] = chan_count_i[index].no_crossing;
      chan_events[index][6] = chan_count_i[index].saturated;
    end
  end

  assign count_read = apb_psel_i && decode_reg == RegChanCount;

  fc_dig_csr_counters #(
      .Channels(Channels),
      .Events  (CountEvents),
      .CountW  (StatW)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .count_i       (chan_events),
      .snapshot_i    (snapshot),
      .busy_o        (snapshot_busy),
      .read_i        (count_read),
      .read_channel_i(decode_index[ChanIndexW-1:0]),
      .read_event_i  (decode_count),
      .read_data_o   (chan_count_word)
  );

  // global counters, cut at the same input cycle as the channel counters
  logic [DigCounters-1:0]            global_event_q;
  logic [DigCounters-1:0][StatW-1:0] global_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_event_q <= '0;
      global_count_q <= '0;
      global_snap_q  <= '0;
    end else begin
      global_event_q[DigCntCascadeSingle] <= casc_count_i.single;
      global_event_q[DigCntCascadeHeartbeat] <= casc_count_i.heartbeat;
      global_event_q[DigCntCascadeReserved] <= casc_count_i.reserved;
      global_event_q[DigCntDropReserved] <= casc_count_i.drop_reserved;
      global_event_q[DigCntDropNoReference] <= casc_count_i.drop_no_reference;
      global_event_q[DigCntDropBackward] <= casc_count_i.drop_backward;
      global_event_q[DigCntDropLate] <= casc_count_i.drop_late;
      global_event_q[DigCntHeartbeatSent] <= heartbeat_sent_i;
      global_event_q[DigCntSortDrop] <= sort_drop_i;
      for (int unsigned index = 0; index < DigCounters; index++) begin
        global_count_q[index] <= global_count_q[index] + StatW'(global_event_q[index]);
      end
      if (snapshot) begin
        global_snap_q <= global_count_q;
      end
    end
  end


  // interrupts
  logic [DigIrqs-1:0] irq_set;
  logic [DigIrqs-1:0] irq_clear;
  logic               queue_loss_any;
  logic               queue_loss_q;
  logic               cascade_drop_q;

  always_comb begin
    queue_loss_any = 1'b0;
    for (int unsigned index = 0; index < Channels; index++) begin
      queue_loss_any |= chan_count_i[index].queue_loss;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_loss_q   <= 1'b0;
      cascade_drop_q <= 1'b0;
    end else begin
      queue_loss_q <= queue_loss_any;
      cascade_drop_q <= casc_count_i.drop_reserved || casc_count_i.drop_no_reference ||
          casc_count_i.drop_backward || casc_count_i.drop_late;
    end
  end

  always_comb begin
    irq_set = '0;
    irq_set[DigIrqLoadRefused] = time_status_i.refused;
    irq_set[DigIrqLoadApplied] = time_status_i.applied;
    irq_set[DigIrqQueueLoss] = queue_loss_q || global_event_q[DigCntSortDrop];
    irq_set[DigIrqCascadeDrop] = cascade_drop_q;
    irq_clear = '0;
    if (writes(RegIrqStatus) && apb_pstrb_i[0]) begin
      irq_clear = apb_pwdata_i[DigIrqs-1:0];
    end
  end

  fc_dig_csr_irq #(
      .Sources(DigIrqs)
  ) u_irq (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .set_i   (irq_set),
      .clear_i (irq_clear),
      .enable_i(irq_enable_q),
      .raw_o   (irq_raw),
      .irq_o   (irq_o)
  );

  // writes that restart the link or start the cascade input
  logic control_write;

  assign control_write = writes(RegControl);
  assign enable_rising_o = control_write && written_q[0] && !enable_q;
  assign cascade_rising_o = control_write && (&written_q[1:0]) && !(enable_q && cascade_enable_q);

  // settings out
  always_comb begin
    cfg_o.enable = enable_q;
    cfg_o.cascade_enable = cascade_enable_q;
    cfg_o.time_offset = time_offset_q;
    cfg_o.heartbeat_interval = heartbeat_q;
    cfg_o.cascade_skew = cascade_skew_q;
    cfg_o.pulse.cfd_delay = cfd_delay_q;
    cfg_o.pulse.cfd_fraction = cfd_fraction_q;
    cfg_o.pulse.pileup_delay = pileup_delay_q;
    cfg_o.pulse.hysteresis = hysteresis_q;
    cfg_o.pulse.pileup_threshold = pileup_threshold_q;
    cfg_o.pulse.pileup_reject = pileup_reject_q;
    cfg_o.pulse.gate = gate_q;
    cfg_o.pulse.pre = pre_q;
    cfg_o.pulse.inspect = inspect_q;
    cfg_o.pulse.energy_shift = energy_shift_q;
    cfg_o.pulse.baseline_shift = baseline_shift_q;
    cfg_o.pulse.rearm_hold = rearm_hold_q;
    cfg_o.pulse.cfd_arm = cfd_arm_q;
    cfg_o.shape.ratio = shape_ratio_q;
    cfg_o.shape.margin = shape_margin_q;
    for (int unsigned index = 0; index < Channels; index++) begin
      chan_cfg_o[index].enable = chan_enable_q[index];
      chan_cfg_o[index].threshold = threshold_q[index];
      chan_cfg_o[index].baseline = baseline_q[index];
    end
  end

  assign crystal_map_o = crystal_q;
  assign time_load_o.arm = time_armed_q;
  assign time_load_o.value = {time_load_q, CycleShift'(0)};

  // apb protocol
  `FC_ASSERT(apb_enable_selected, apb_penable_i |-> apb_psel_i)
  `FC_ASSERT(apb_setup_then_access, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  `FC_ASSERT(apb_setup_stable, apb_psel_i && !apb_penable_i |=> $stable(apb_paddr_i) && $stable
                               (apb_pwrite_i) && $stable(apb_pwdata_i) && $stable(apb_pstrb_i))
  `FC_ASSERT(apb_no_wait_state, $past(rst_ni) && $past(apb_psel_i && !apb_penable_i)
                                |-> apb_pready_o)
  `FC_ASSERT_KNOWN(apb_pready, apb_pready_o)
  `FC_ASSERT_KNOWN(apb_pslverr, apb_pslverr_o)

  // settings that move times hold while enabled
  `FC_ASSERT(offset_held_enabled, $past(enable_q) && enable_q |-> $stable(time_offset_q))
  `FC_ASSERT(pulse_held_enabled, $past(enable_q) && enable_q |-> $stable
                                 ({cfd_delay_q, cfd_fraction_q, pileup_delay_q, cfd_arm_q, gate_q,
                                   pre_q, inspect_q}))
  `FC_ASSERT(pulse_ordered, GateW'(pre_q) < gate_q && InspectW'(gate_q) <= inspect_q)
  `FC_ASSERT(heartbeat_in_range,
             32'(heartbeat_q) >= MinHeartbeatInterval && 32'(heartbeat_q) <= MaxHeartbeatInterval)
  `FC_ASSERT(snapshot_when_idle, snapshot |-> !snapshot_busy)

  `FC_COVER(
      cov_refused_enabled,
      commit == 1'b0 && access && apb_pready_o && write_q && enable_q && (reg_q == RegTimeOffset || reg_q == RegCfd || reg_q == RegPulse))
  `FC_COVER(cov_count_read_busy, access && apb_pready_o && reg_q == RegChanCount && refused_q)
  `FC_COVER(cov_time_now, commit_read && reg_q == RegTimeNowLo)

`ifndef SYNTHESIS
  pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_pready_o)
  else $error("%m: pready high in reset");
`endif

endmodule
