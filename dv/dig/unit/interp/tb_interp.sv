module tb_interp
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Channels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  logic [      ChannelW-1:0] in_channel_i,
    input  logic [         TimeW-1:0] in_time_i,
    input  logic [          CfdW-1:0] in_before_i,
    input  logic [          CfdW-1:0] in_after_i,
    input  logic [    EnergySumW-1:0] in_energy_sum_i,
    input  logic [  EnergyShiftW-1:0] in_energy_shift_i,
    input  logic                      in_pileup_i,
    input  logic                      in_wmark_valid_i,
    input  logic [         TimeW-1:0] in_wmark_i,
    input  logic [DigTimeOffsetW-1:0] time_offset_i,
    input  logic [      ChannelW-1:0] map_channel_i,
    input  logic [ LocalCrystalW-1:0] map_crystal_i,
    input  logic                      fine_write_i,
    input  logic [     FractionW-1:0] fine_index_i,
    input  logic [         FineW-1:0] fine_value_i,
    output logic [         FineW-1:0] fine_read_o,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output logic [         TimeW-1:0] out_time_o,
    output logic [        LocalW-1:0] out_local_o,
    output logic [       EnergyW-1:0] out_energy_o,
    output logic                      out_pileup_o,
    output logic                      out_reserved_o,
    output logic                      out_wmark_valid_o,
    output logic [         TimeW-1:0] out_wmark_o
);

  chan_record_t                  record;
  wmark_t                        wmark;
  local_crystal_t [Channels-1:0] crystal_map_q;
  fine_write_t                   fine_write;
  dig_single_t                   single;
  wmark_t                        out_wmark;

  // the bench writes one map entry per cycle, as the register block does
  always_ff @(posedge clk_i) begin
    crystal_map_q[map_channel_i[$clog2(Channels)-1:0]] <= map_crystal_i;
  end

  always_comb begin
    record.channel = in_channel_i;
    record.sample_time = in_time_i;
    record.cfd_before = in_before_i;
    record.cfd_after = in_after_i;
    record.energy_sum = in_energy_sum_i;
    record.energy_shift = in_energy_shift_i;
    record.pileup = in_pileup_i;
    wmark.valid = in_wmark_valid_i;
    wmark.value = in_wmark_i;
    fine_write.valid = fine_write_i;
    fine_write.index = fine_index_i;
    fine_write.value = fine_value_i;
  end

  fc_dig_interp #(
      .Channels(Channels)
  ) u_interp (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid_i),
      .in_ready_o       (in_ready_o),
      .in_i             (record),
      .in_wmark_i       (wmark),
      .time_offset_i    (time_offset_i),
      .crystal_map_i    (crystal_map_q),
      .fine_write_i     (fine_write),
      .fine_read_index_i(fine_index_i),
      .fine_read_value_o(fine_read_o),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_o            (single),
      .out_wmark_o      (out_wmark)
  );

  assign out_time_o = single.single_time;
  assign out_local_o = single.local_index;
  assign out_energy_o = single.energy;
  assign out_pileup_o = single.pileup;
  assign out_reserved_o = single.reserved;
  assign out_wmark_valid_o = out_wmark.valid;
  assign out_wmark_o = out_wmark.value;

endmodule
