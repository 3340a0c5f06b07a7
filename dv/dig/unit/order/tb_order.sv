module tb_order
  import fc_pkg::*;
  import fc_dig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  logic [       TimeW-1:0] in_time_i,
    input  logic [      LocalW-1:0] in_local_i,
    input  logic [     EnergyW-1:0] in_energy_i,
    input  logic                    in_wmark_valid_i,
    input  logic [       TimeW-1:0] in_wmark_i,
    output logic                    sort_drop_o,
    output logic                    sort_full_o,

    input  logic                    enable_i,
    input  logic                    cascade_enable_i,
    input  logic [CascadeSkewW-1:0] skew_i,
    input  logic [DigTimeOffsetW-1:0] time_offset_i,
    input  logic [       TimeW-1:0] time_i,
    input  logic                    floor_hold_i,
    input  logic [HeartbeatIntervalW-1:0] interval_i,

    input  logic             casc_tvalid_i,
    output logic             casc_tready_o,
    input  logic [BeatW-1:0] casc_tdata_i,
    output logic [      6:0] casc_count_o,

    output logic             link_tvalid_o,
    input  logic             link_tready_i,
    output logic [BeatW-1:0] link_tdata_o,
    output logic             heartbeat_sent_o
);

  dig_single_t single;
  wmark_t      wmark;
  logic        local_valid;
  logic        local_ready;
  dig_single_t local_single;
  wmark_t      local_wmark;
  logic        merged_valid;
  logic        merged_ready;
  dig_single_t merged_single;
  wmark_t      merged_floor;
  wmark_t      link_floor;
  wmark_t      heartbeat_time;
  logic        link_single_held;
  casc_count_t casc_count;

  always_comb begin
    single.single_time = in_time_i;
    single.local_index = in_local_i;
    single.energy = in_energy_i;
    single.pileup = 1'b0;
    single.reserved = 1'b0;
    wmark.valid = in_wmark_valid_i;
    wmark.value = in_wmark_i;
  end

  fc_dig_sort u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_i       (single),
      .in_wmark_i (wmark),
      .hold_i     (floor_hold_i),
      .out_valid_o(local_valid),
      .out_ready_i(local_ready),
      .out_o      (local_single),
      .out_wmark_o(local_wmark),
      .drop_o     (sort_drop_o)
  );

  fc_dig_cascade u_cascade (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .cascade_enable_i(cascade_enable_i),
      .skew_i          (skew_i),
      .time_offset_i   (time_offset_i),
      .time_i          (time_i),
      .floor_hold_i    (floor_hold_i),
      .heartbeat_time_i(heartbeat_time),
      .link_held_i     (link_single_held),
      .casc_tvalid_i   (casc_tvalid_i),
      .casc_tready_o   (casc_tready_o),
      .casc_tdata_i    (casc_tdata_i),
      .local_valid_i   (local_valid),
      .local_ready_o   (local_ready),
      .local_i         (local_single),
      .local_wmark_i   (local_wmark),
      .out_valid_o     (merged_valid),
      .out_ready_i     (merged_ready),
      .out_o           (merged_single),
      .out_floor_o     (merged_floor),
      .count_o         (casc_count)
  );

  fc_dig_link u_link (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .enable_rising_i (1'b0),
      .interval_i      (interval_i),
      .in_valid_i      (merged_valid),
      .in_ready_o      (merged_ready),
      .in_i            (merged_single),
      .in_floor_i      (link_floor),
      .link_tvalid_o   (link_tvalid_o),
      .link_tready_i   (link_tready_i),
      .link_tdata_o    (link_tdata_o),
      .heartbeat_time_o(heartbeat_time),
      .heartbeat_sent_o(heartbeat_sent_o),
      .single_held_o   (link_single_held)
  );

  // the top holds the link's floor unknown for the same cycles
  always_comb begin
    link_floor = merged_floor;
    if (floor_hold_i) begin
      link_floor.valid = 1'b0;
    end
  end

  assign casc_count_o = casc_count;
  assign sort_full_o  = u_sort.full;

endmodule
