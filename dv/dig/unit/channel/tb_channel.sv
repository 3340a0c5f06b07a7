module tb_channel
  import fc_pkg::*;
  import fc_dig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // samples and settings
    input logic [              11:0] sample_i,
    input logic [              47:0] time_i,
    input logic                      enable_i,
    input logic [     CfdDelayW-1:0] cfd_delay_i,
    input logic [  CfdFractionW-1:0] cfd_fraction_i,
    input logic [  PileupDelayW-1:0] pileup_delay_i,
    input logic [       SampleW-1:0] hysteresis_i,
    input logic [       SampleW-1:0] pileup_threshold_i,
    input logic                      pileup_reject_i,
    input logic [         GateW-1:0] gate_i,
    input logic [          PreW-1:0] pre_i,
    input logic [      InspectW-1:0] inspect_i,
    input logic [  EnergyShiftW-1:0] energy_shift_i,
    input logic [BaselineShiftW-1:0] baseline_shift_i,
    input logic [    RearmHoldW-1:0] rearm_hold_i,
    input logic [   ShapeRatioW-1:0] shape_ratio_i,
    input logic [  ShapeMarginW-1:0] shape_margin_i,
    input logic [       CfdArmW-1:0] cfd_arm_i,
    input logic                      chan_enable_i,
    input logic [       SampleW-1:0] threshold_i,
    input logic [       SampleW-1:0] baseline_i,

    output logic [SampleW-1:0] baseline_o,

    // record queue
    output logic                    record_valid_o,
    input  logic                    record_ready_i,
    output logic [            47:0] record_time_o,
    output logic [        CfdW-1:0] record_before_o,
    output logic [        CfdW-1:0] record_after_o,
    output logic [  EnergySumW-1:0] record_energy_o,
    output logic [EnergyShiftW-1:0] record_shift_o,
    output logic                    record_pileup_o,
    output logic                    wmark_valid_o,
    output logic [            47:0] wmark_value_o,

    output logic [ChanCounters-1:0] count_o
);

  pulse_cfg_t   pulse_cfg;
  chan_cfg_t    chan_cfg;
  queue_entry_t record;
  wmark_t       wmark;
  chan_count_t  count;
  cycle_t       sample_cycle_q;
  cycle_t       stage_cycle_q;
  shape_cfg_t   shape_cfg;

  always_comb begin
    pulse_cfg.cfd_delay = cfd_delay_i;
    pulse_cfg.cfd_fraction = cfd_fraction_i;
    pulse_cfg.pileup_delay = pileup_delay_i;
    pulse_cfg.hysteresis = hysteresis_i;
    pulse_cfg.pileup_threshold = pileup_threshold_i;
    pulse_cfg.pileup_reject = pileup_reject_i;
    pulse_cfg.gate = gate_i;
    pulse_cfg.pre = pre_i;
    pulse_cfg.inspect = inspect_i;
    pulse_cfg.energy_shift = energy_shift_i;
    pulse_cfg.baseline_shift = baseline_shift_i;
    pulse_cfg.rearm_hold = rearm_hold_i;
    pulse_cfg.cfd_arm = cfd_arm_i;
    shape_cfg.ratio = shape_ratio_i;
    shape_cfg.margin = shape_margin_i;
    chan_cfg.enable = chan_enable_i;
    chan_cfg.threshold = threshold_i;
    chan_cfg.baseline = baseline_i;
  end

  // module time of the sample in the record stage, as fc_dig supplies it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_cycle_q <= '0;
      stage_cycle_q  <= '0;
    end else begin
      sample_cycle_q <= time_i[TimeW-1:CycleShift];
      stage_cycle_q  <= sample_cycle_q;
    end
  end

  fc_dig_channel u_channel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_i      (sample_i),
      .cycle_i       (stage_cycle_q),
      .enable_i      (enable_i),
      .pulse_cfg_i   (pulse_cfg),
      .shape_cfg_i   (shape_cfg),
      .chan_cfg_i    (chan_cfg),
      .baseline_o    (baseline_o),
      .record_valid_o(record_valid_o),
      .record_ready_i(record_ready_i),
      .record_o      (record),
      .wmark_o       (wmark),
      .count_o       (count)
  );

  assign record_time_o = record.sample_time;
  assign record_before_o = record.cfd_before;
  assign record_after_o = record.cfd_after;
  assign record_energy_o = record.energy_sum;
  assign record_shift_o = record.energy_shift;
  assign record_pileup_o = record.pileup;
  assign wmark_valid_o = wmark.valid;
  assign wmark_value_o = wmark.value;
  assign count_o = count;

endmodule
