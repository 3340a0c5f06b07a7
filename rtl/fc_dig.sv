module fc_dig
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Channels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // samples and time distribution
    input logic [Channels-1:0][SampleW-1:0] adc_data_i,
    input logic                             sync_i,

    // cascade subordinate
    input  logic             casc_tvalid_i,
    output logic             casc_tready_o,
    input  logic [BeatW-1:0] casc_tdata_i,

    // link manager
    output logic             link_tvalid_o,
    input  logic             link_tready_i,
    output logic [BeatW-1:0] link_tdata_o,

    // configuration
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic                  apb_pready_o,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    output logic irq_o
);

  `include "fc_assert.svh"

  `FC_ASSERT_INIT(channels_supported,
                  Channels == 8 || Channels == 16 || Channels == 32 || Channels == 64)

  logic rst_n;

  fc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // settings and time
  dig_cfg_t                       cfg;
  logic                           enable_rising;
  logic                           cascade_rising;
  chan_cfg_t      [ Channels-1:0] chan_cfg;
  local_crystal_t [ Channels-1:0] crystal_map;
  time_load_t                     time_load;
  time_status_t                   time_status;
  time_t                          module_time;
  fine_write_t                    fine_write;
  logic           [FractionW-1:0] fine_read_index;
  fine_t                          fine_read_value;

  // channels
  cycle_t                         sample_cycle_q;
  cycle_t                         stage_cycle_q;
  sample_t        [ Channels-1:0] baseline;
  logic           [ Channels-1:0] record_valid;
  logic           [ Channels-1:0] record_ready;
  queue_entry_t   [ Channels-1:0] record;
  wmark_t         [ Channels-1:0] record_wmark;
  chan_count_t    [ Channels-1:0] chan_count;

  // collected records
  logic                           collect_valid;
  logic                           collect_ready;
  chan_record_t                   collect_record;
  wmark_t                         collect_wmark;

  // interpolated singles
  logic                           interp_valid;
  logic                           interp_ready;
  dig_single_t                    interp_single;
  wmark_t                         interp_wmark;

  // local stream in time order
  logic                           local_valid;
  logic                           local_ready;
  dig_single_t                    local_single;
  wmark_t                         local_wmark;
  logic                           sort_drop;

  // merged stream
  logic                           merged_valid;
  logic                           merged_ready;
  dig_single_t                    merged_single;
  wmark_t                         merged_floor;
  wmark_t                         link_floor;
  logic                           floor_hold;
  wmark_t                         heartbeat_time;
  logic                           link_single_held;
  casc_count_t                    casc_count;
  logic                           heartbeat_sent;

  // port handshakes before the reset gate
  logic                           casc_ready;
  logic                           link_valid;

  fc_dig_time u_time (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .sync_i  (sync_i),
      .enable_i(cfg.enable),
      .load_i  (time_load),
      .time_o  (module_time),
      .status_o(time_status)
  );

  // stage registers shared by the channels
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sample_cycle_q <= '0;
      stage_cycle_q  <= '0;
    end else begin
      sample_cycle_q <= module_time[TimeW-1:CycleShift];
      stage_cycle_q  <= sample_cycle_q;
    end
  end

  for (genvar channel = 0; channel < Channels; channel++) begin : g_channel
    fc_dig_channel u_channel (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .sample_i      (adc_data_i[channel]),
        .cycle_i       (stage_cycle_q),
        .enable_i      (cfg.enable),
        .pulse_cfg_i   (cfg.pulse),
        .shape_cfg_i   (cfg.shape),
        .chan_cfg_i    (chan_cfg[channel]),
        .baseline_o    (baseline[channel]),
        .record_valid_o(record_valid[channel]),
        .record_ready_i(record_ready[channel]),
        .record_o      (record[channel]),
        .wmark_o       (record_wmark[channel]),
        .count_o       (chan_count[channel])
    );
  end

  fc_dig_collect #(
      .Channels(Channels)
  ) u_collect (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (record_valid),
      .in_ready_o (record_ready),
      .in_i       (record),
      .in_wmark_i (record_wmark),
      .out_valid_o(collect_valid),
      .out_ready_i(collect_ready),
      .out_o      (collect_record),
      .out_wmark_o(collect_wmark)
  );

  fc_dig_interp #(
      .Channels(Channels)
  ) u_interp (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .in_valid_i       (collect_valid),
      .in_ready_o       (collect_ready),
      .in_i             (collect_record),
      .in_wmark_i       (collect_wmark),
      .time_offset_i    (cfg.time_offset),
      .crystal_map_i    (crystal_map),
      .fine_write_i     (fine_write),
      .fine_read_index_i(fine_read_index),
      .fine_read_value_o(fine_read_value),
      .out_valid_o      (interp_valid),
      .out_ready_i      (interp_ready),
      .out_o            (interp_single),
      .out_wmark_o      (interp_wmark)
  );

  fc_dig_sort u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (interp_valid),
      .in_ready_o (interp_ready),
      .in_i       (interp_single),
      .in_wmark_i (interp_wmark),
      .out_valid_o(local_valid),
      .out_ready_i(local_ready),
      .out_o      (local_single),
      .out_wmark_o(local_wmark),
      .hold_i     (floor_hold),
      .drop_o     (sort_drop)
  );

  fc_dig_cascade u_cascade (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .enable_i        (cfg.enable),
      .cascade_enable_i(cfg.cascade_enable),
      .skew_i          (cfg.cascade_skew),
      .time_offset_i   (cfg.time_offset),
      .time_i          (module_time),
      .floor_hold_i    (floor_hold),
      .heartbeat_time_i(heartbeat_time),
      .link_held_i     (link_single_held),
      .casc_tvalid_i   (casc_tvalid_i),
      .casc_tready_o   (casc_ready),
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

  // The watermarks need about 20 cycles to carry a new time base through the pipeline, so the link's
  // floor is held unknown for 32 cycles after the reset release, an applied time load or an offset
  // change, and a link enabled meanwhile sends neither a heartbeat nor a single of the old base.
  localparam int unsigned SettleCycles = 32;

  logic signed [DigTimeOffsetW-1:0] offset_q;
  logic                             offset_changed;
  logic        [               5:0] settle_q;

  assign offset_changed = cfg.time_offset != offset_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
      settle_q <= 6'(SettleCycles);
    end else begin
      offset_q <= cfg.time_offset;
      if (time_status.applied) begin
        settle_q <= 6'(SettleCycles);
      end else if (offset_changed) begin
        settle_q <= 6'(SettleCycles - 1);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign floor_hold = offset_changed || settle_q != '0;

  // A heartbeat loaded in the cycle of a write that activates the cascade input would be presented
  // in the input's first cycle with a floor that leaves out the upstream side, so none is loaded.
  always_comb begin
    link_floor = merged_floor;
    if (floor_hold || cascade_rising) begin
      link_floor.valid = 1'b0;
    end
  end

  fc_dig_link u_link (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .enable_i        (cfg.enable),
      .enable_rising_i (enable_rising),
      .interval_i      (cfg.heartbeat_interval),
      .in_valid_i      (merged_valid),
      .in_ready_o      (merged_ready),
      .in_i            (merged_single),
      .in_floor_i      (link_floor),
      .link_tvalid_o   (link_valid),
      .link_tready_i   (link_tready_i),
      .link_tdata_o    (link_tdata_o),
      .heartbeat_time_o(heartbeat_time),
      .heartbeat_sent_o(heartbeat_sent),
      .single_held_o   (link_single_held)
  );

  fc_dig_csr #(
      .Channels(Channels)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_pready_o     (apb_pready_o),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .cfg_o            (cfg),
      .enable_rising_o  (enable_rising),
      .cascade_rising_o (cascade_rising),
      .chan_cfg_o       (chan_cfg),
      .crystal_map_o    (crystal_map),
      .time_load_o      (time_load),
      .time_status_i    (time_status),
      .time_i           (module_time),
      .fine_write_o     (fine_write),
      .fine_read_index_o(fine_read_index),
      .fine_read_value_i(fine_read_value),
      .baseline_i       (baseline),
      .chan_count_i     (chan_count),
      .casc_count_i     (casc_count),
      .heartbeat_sent_i (heartbeat_sent),
      .sort_drop_i      (sort_drop),
      .irq_o            (irq_o)
  );

  // the cascade input may accept and discard while it is idle, so both ports are held off until the
  // reset release
  assign casc_tready_o = casc_ready && rst_n;
  assign link_tvalid_o = link_valid && rst_n;

  // checks
  logic floor_unknown;
  logic heartbeat_presented;
  logic beat_held;

  assign floor_unknown = floor_hold || !merged_floor.valid;
  assign heartbeat_presented = link_valid && link_tdata_o[BeatW-1-:2] == BeatHeartbeat;
  assign beat_held = link_valid && !link_tready_i;

  `FC_ASSERT_HANDSHAKE(link, link_tvalid_o, link_tready_i, link_tdata_o)
  `FC_ASSERT(no_heartbeat_in_floor_hold, floor_unknown && heartbeat_presented |-> $past(beat_held))
  `FC_COVER(cov_time_step_hold, settle_q != '0 && cfg.enable)

`ifndef SYNTHESIS
  ports_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !casc_tready_o && !link_tvalid_o && !apb_pready_o)
  else $error("%m: a port accepts a transfer in reset");
`endif

endmodule
