module fc_dig_cascade_check
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned FifoDepth = 2,
    parameter int unsigned OffsetW   = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               enable_i,
    input logic               cascade_enable_i,
    input logic [OffsetW-1:0] now_offset_i,
    input logic               floor_hold_i,
    input logic               heartbeat_valid_i,
    input logic [OffsetW-1:0] heartbeat_offset_i,
    input logic               link_held_i,
    input logic               casc_tvalid_i,
    input logic [        1:0] casc_kind_i,
    input logic [OffsetW-1:0] casc_offset_i,
    input logic [        1:0] casc_index_i,
    input logic               local_valid_i,
    input logic [OffsetW-1:0] local_offset_i,
    input logic [        1:0] local_index_i,
    input logic               local_wmark_valid_i,
    input logic [OffsetW-1:0] local_wmark_offset_i,
    input logic               out_ready_i
);

  // Times are Base plus a small offset, in the middle of one 2^37 block, so the 37-bit extension
  // and the modulo compare are exact. Upstream beats may come in any order.
  localparam time_t Base = {1'b1, (TimeW - 1)'(0)} | time_t'(1) << (LowTimeW - 1);

  function automatic time_t at(input logic [OffsetW-1:0] offset);
    return Base + time_t'(offset);
  endfunction

  logic                        casc_tready;
  logic            [BeatW-1:0] casc_tdata;
  beat_single_t                casc_single;
  beat_heartbeat_t             casc_heartbeat;
  dig_single_t                 local_single;
  wmark_t                      local_wmark;
  wmark_t                      heartbeat_time;
  logic                        local_ready;
  logic                        out_valid;
  dig_single_t                 out_single;
  wmark_t                      out_floor;
  casc_count_t                 count;

  // upstream singles carry the pile-up bit, which only marks their side
  always_comb begin
    casc_single = '{
        kind: beat_kind_e'(casc_kind_i),
        pileup: 1'b1,
        reserved: 1'b0,
        energy: '0,
        local_index: LocalW'(casc_index_i),
        time_low: at(casc_offset_i)
    };
    casc_heartbeat = '{kind: BeatHeartbeat, reserved: '0, module_time: at(casc_offset_i)};
    casc_tdata = (casc_kind_i == BeatHeartbeat) ? casc_heartbeat : casc_single;
  end

  assign local_single = '{
          single_time: at(local_offset_i),
          local_index: LocalW'(local_index_i),
          energy: '0,
          pileup: 1'b0,
          reserved: 1'b0
      };
  assign local_wmark.valid = local_wmark_valid_i;
  assign local_wmark.value = at(local_wmark_offset_i);
  assign heartbeat_time.valid = heartbeat_valid_i;
  assign heartbeat_time.value = at(heartbeat_offset_i);

  fc_dig_cascade #(
      .FifoDepth(FifoDepth)
  ) u_cascade (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .cascade_enable_i(cascade_enable_i),
      .skew_i          ('0),
      .time_offset_i   ('0),
      .time_i          (at(now_offset_i)),
      .floor_hold_i    (floor_hold_i),
      .heartbeat_time_i(heartbeat_time),
      .link_held_i     (link_held_i),
      .casc_tvalid_i   (casc_tvalid_i),
      .casc_tready_o   (casc_tready),
      .casc_tdata_i    (casc_tdata),
      .local_valid_i   (local_valid_i),
      .local_ready_o   (local_ready),
      .local_i         (local_single),
      .local_wmark_i   (local_wmark),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready_i),
      .out_o           (out_single),
      .out_floor_o     (out_floor),
      .count_o         (count)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Module time never falls, and with no skew A is module time itself. The local side keeps the
  // sort's contract, held until taken, in key order and never below a watermark already given.
  typedef struct packed {
    logic [1:0]         index;
    logic [OffsetW-1:0] offset;
  } item_bits_t;

  typedef struct packed {
    logic               valid;
    logic [OffsetW-1:0] offset;
  } bound_t;

  item_bits_t               local_bits;
  logic                     local_held_q;
  item_bits_t               local_held_bits_q;
  logic                     local_taken_q;
  item_bits_t               local_taken_bits_q;
  bound_t                   local_floor_q;
  logic       [OffsetW-1:0] now_q;
  logic                     casc_held_q;
  logic       [  BeatW-1:0] casc_held_data_q;

  assign local_bits = '{index: local_index_i, offset: local_offset_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_held_q <= 1'b0;
      local_held_bits_q <= '0;
      local_taken_q <= 1'b0;
      local_taken_bits_q <= '0;
      local_floor_q <= '0;
      now_q <= '0;
      casc_held_q <= 1'b0;
      casc_held_data_q <= '0;
    end else begin
      local_held_q <= local_valid_i && !local_ready;
      local_held_bits_q <= local_bits;
      if (local_valid_i && local_ready) begin
        local_taken_q <= 1'b1;
        local_taken_bits_q <= local_bits;
      end
      if (local_wmark_valid_i && (!local_floor_q.valid ||
                                  local_floor_q.offset < local_wmark_offset_i)) begin
        local_floor_q <= '{valid: 1'b1, offset: local_wmark_offset_i};
      end
      now_q <= now_offset_i;
      casc_held_q <= casc_tvalid_i && !casc_tready;
      casc_held_data_q <= casc_tdata;
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      assume (now_offset_i >= now_q);
    end
    if (local_held_q) assume (local_valid_i && local_bits == local_held_bits_q);
    if (local_valid_i && local_taken_q) begin
      assume (local_offset_i > local_taken_bits_q.offset ||
              (local_offset_i == local_taken_bits_q.offset &&
               local_index_i >= local_taken_bits_q.index));
    end
    if (local_valid_i && local_floor_q.valid) assume (local_offset_i >= local_floor_q.offset);
    if (local_valid_i && local_wmark_valid_i) assume (local_offset_i >= local_wmark_offset_i);
    if (casc_held_q) assume (casc_tvalid_i && casc_tdata == casc_held_data_q);
  end

  // Merged stream of one link run. A rise of ENABLE starts a new run only if no single waits in the
  // FIFO, the merge register or the link, because a waiting single is sent in the new run. The link
  // is left free to report a held single or none.
  logic        enable_q;
  logic        restart;
  logic        waiting;
  logic        last_valid_q;
  dig_single_t last_q;

  assign restart = enable_i && !enable_q;
  assign waiting = out_valid || u_cascade.fifo_valid || link_held_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      last_valid_q <= 1'b0;
      last_q <= '0;
    end else begin
      enable_q <= enable_i;
      if (out_valid && out_ready_i) begin
        last_valid_q <= 1'b1;
        last_q <= out_single;
      end else if (restart && !waiting) begin
        last_valid_q <= 1'b0;
      end
    end
  end

  // The link's heartbeat never falls while ENABLE stays set, and a new one is at most the floor of
  // the cycle before, the last single taken or the heartbeat before it.
  logic   restart_q;
  wmark_t heartbeat_q;
  wmark_t out_floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q   <= 1'b0;
      heartbeat_q <= '0;
      out_floor_q <= '0;
    end else begin
      restart_q   <= restart;
      heartbeat_q <= heartbeat_time;
      out_floor_q <= out_floor;
    end
  end

  always_comb begin
    if (rst_ni && started_q && !restart_q) begin
      if (heartbeat_q.valid) begin
        assume (heartbeat_valid_i && !time_before(heartbeat_time.value, heartbeat_q.value));
      end
      if (heartbeat_valid_i && heartbeat_time != heartbeat_q) begin
        assume ((out_floor_q.valid && !time_before(out_floor_q.value, heartbeat_time.value)) ||
                (last_valid_q && !time_before(last_q.single_time, heartbeat_time.value)));
      end
    end
    if (rst_ni && started_q && restart_q && heartbeat_valid_i) begin
      assume (out_floor_q.valid && !time_before(out_floor_q.value, heartbeat_time.value));
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      if (out_valid && out_ready_i && last_valid_q) begin
        assert (!time_before(out_single.single_time, last_q.single_time));
      end
      if (out_valid && out_ready_i && last_valid_q &&
          out_single.single_time == last_q.single_time) begin
        assert (out_single.local_index >= last_q.local_index);
      end
      if (out_valid && heartbeat_valid_i) begin
        assert (!time_before(out_single.single_time, heartbeat_time.value));
      end
      if (out_valid && out_floor.valid) begin
        assert (!time_before(out_single.single_time, out_floor.value));
      end
    end
  end

  // reachability of the checked cases
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (out_valid && out_single.pileup && last_valid_q && !last_q.pileup);
      cover (out_valid && !out_single.pileup && last_valid_q && last_q.pileup);
      cover (count.drop_late);
      cover (count.drop_backward);
      cover (restart && u_cascade.fifo_valid);
      cover (restart && out_valid && out_single.pileup);
    end
  end
`endif

endmodule
