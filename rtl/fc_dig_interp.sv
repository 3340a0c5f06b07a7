module fc_dig_interp
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Channels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // records from the collect tree
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  chan_record_t in_i,
    input  wmark_t       in_wmark_i,

    // settings and tables
    input  logic signed    [DigTimeOffsetW-1:0] time_offset_i,
    input  local_crystal_t [      Channels-1:0] crystal_map_i,
    input  fine_write_t                         fine_write_i,
    input  logic           [     FractionW-1:0] fine_read_index_i,
    output fine_t                               fine_read_value_o,

    // singles toward the sort
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dig_single_t out_o,
    output wmark_t      out_wmark_o
);

  `include "fc_assert.svh"

  localparam int unsigned ClampW = EnergySumW - 1;

  typedef struct packed {
    logic [LocalW-1:0] local_index;
    energy_t           energy;
    logic              pileup;
  } payload_t;

  // offset into the record frame
  time_t offset;

  assign offset = time_t'(time_offset_i);

  // energy clamp, shift and saturation
  logic    [ClampW-1:0] clamped;
  logic    [ClampW-1:0] shifted;
  energy_t              energy;

  assign clamped = in_i.energy_sum[EnergySumW-1] ? '0 : in_i.energy_sum[ClampW-1:0];
  assign shifted = clamped >> in_i.energy_shift;
  assign energy  = (shifted[ClampW-1:EnergyW] != '0) ? '1 : shifted[EnergyW-1:0];

  // crystal map
  payload_t              payload;
  logic     [LocalW-1:0] local_index;

  if (Channels == MaxChannels) begin : g_full_map
    assign local_index = LocalW'(crystal_map_i[in_i.channel]);
  end else begin : g_part_map
    localparam int unsigned IndexW = $clog2(Channels);

    // a record never carries a channel at or above Channels
    /* verilator lint_off UNUSEDSIGNAL */
    channel_t channel;
    /* verilator lint_on UNUSEDSIGNAL */

    assign channel = in_i.channel;
    assign local_index = LocalW'(crystal_map_i[channel[IndexW-1:0]]);
  end

  assign payload.local_index = local_index;
  assign payload.energy = energy;
  assign payload.pileup = in_i.pileup;

  // watermark in the offset frame, one register ahead of the divider
  wmark_t offset_wmark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_wmark_q <= '0;
    end else begin
      offset_wmark_q.valid <= in_wmark_i.valid;
      offset_wmark_q.value <= in_wmark_i.value + offset;
    end
  end

  // divider
  logic                     div_valid;
  logic                     div_ready;
  logic     [FractionW-1:0] fraction;
  time_t                    base_time;
  payload_t                 div_payload;
  wmark_t                   div_wmark;

  fc_dig_interp_div #(
      .CfdW    (CfdW),
      .FracW   (FractionW),
      .PayloadW($bits(payload_t))
  ) u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (in_valid_i),
      .ready_o   (in_ready_o),
      .before_i  (in_i.cfd_before),
      .after_i   (in_i.cfd_after),
      .time_i    (in_i.sample_time + offset),
      .payload_i (payload),
      .wmark_i   (offset_wmark_q),
      .valid_o   (div_valid),
      .ready_i   (div_ready),
      .fraction_o(fraction),
      .time_o    (base_time),
      .payload_o (div_payload),
      .wmark_o   (div_wmark)
  );

  // fine-time table, identity at reset
  fine_t [FineEntries-1:0] fine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < FineEntries; entry++) begin
        fine_q[entry] <= FineW'(entry);
      end
    end else if (fine_write_i.valid) begin
      fine_q[fine_write_i.index] <= fine_write_i.value;
    end
  end

  assign fine_read_value_o = fine_q[fine_read_index_i];

  // table stage
  logic        out_valid_q;
  dig_single_t out_q;
  wmark_t      out_wmark_q;
  logic        load;
  time_t       single_time;
  wmark_t      lowest_wmark;

  assign div_ready = !out_valid_q || out_ready_i;
  assign load = div_valid && div_ready;
  assign single_time = base_time + time_t'(fine_q[fraction]);

  // no entry moves a single below the raw bound less 512
  assign lowest_wmark.valid = div_wmark.valid;
  assign lowest_wmark.value = div_wmark.value + time_t'(FineMin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (div_ready) begin
      out_valid_q <= div_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q.single_time <= single_time;
      out_q.local_index <= div_payload.local_index;
      out_q.energy <= div_payload.energy;
      out_q.pileup <= div_payload.pileup;
      out_q.reserved <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wmark_q <= '0;
    end else begin
      out_wmark_q <= lowest_wmark;
      if (out_valid_q && time_before(out_q.single_time, lowest_wmark.value)) begin
        out_wmark_q.value <= out_q.single_time;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign out_wmark_o = out_wmark_q;

  `FC_ASSERT_HANDSHAKE(in, in_valid_i, in_ready_o, in_i)
  `FC_ASSERT_HANDSHAKE(out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(channel_in_range, in_valid_i |-> 32'(in_i.channel) < Channels)
  `FC_ASSERT(local_bit_clear, out_valid_o |-> !out_o.local_index[LocalW-1])
  `FC_ASSERT(wmark_bounds_single, out_valid_o && out_wmark_o.valid |-> !time_before(
                                  out_o.single_time, out_wmark_o.value))
  `FC_COVER(cov_energy_negative, in_valid_i && in_i.energy_sum[EnergySumW-1])
  `FC_COVER(cov_energy_saturated, in_valid_i && in_ready_o && energy == '1)
  `FC_COVER(cov_fine_write, fine_write_i.valid)
  `FC_COVER(cov_out_stall, out_valid_o && !out_ready_i)

endmodule
