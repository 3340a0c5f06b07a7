module fc_listmode
  import fc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       in_valid_i,
    input  lor_event_t in_i,
    output logic       in_ready_o,

    // only the flush time and the ring registers are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input global_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [SwitchNumW-1:0] switch_number_i,

    output logic       aw_valid_o,
    output axi_addr_t  aw_o,
    input  logic       aw_ready_i,
    output logic       w_valid_o,
    output axi_wdata_t w_o,
    input  logic       w_ready_i,
    input  logic       b_valid_i,
    input  axi_bresp_t b_i,
    output logic       b_ready_o,

    output logic              write_lap_o,
    output logic       [31:0] write_offset_o,
    output logic              released_o,
    output axi_error_t        error_o,

    output count_step_t count_written_o,
    output count_step_t count_dropped_o,
    output count_step_t count_lost_o,
    output logic        irq_level_o,
    output logic        irq_full_o,
    output logic        irq_marker_lost_o
);

  `include "fc_assert.svh"

  localparam int unsigned RingOffsetW = 32;
  localparam int unsigned RecordBytes = RecordW / 8;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned SlotW = $clog2(RecordsPerBeat);
  localparam int unsigned SlotLsb = $clog2(RecordBytes);
  localparam int unsigned BeatLsb = $clog2(BeatBytes);
  localparam int unsigned EventCountW = $clog2(RecordsPerBeat + 1);
  localparam int unsigned InDepth = 2;
  localparam int unsigned IssueDepth = 2;
  localparam int unsigned OutstandingDepth = 64;
  localparam int unsigned OutstandingPtrW = $clog2(OutstandingDepth);
  localparam int unsigned OutstandingCountW = $clog2(OutstandingDepth + 1);
  localparam int unsigned MinRingBytes = 64;
  localparam int unsigned NsLsb = $clog2(LsbPerNs);
  localparam int unsigned TimeNsW = RecordW - 3 - TofW - 2 * CrystalW;

  typedef logic [RingOffsetW-1:0] offset_t;

  // one closed beat waiting for its address and data handshakes
  typedef struct packed {
    addr_t               addr;
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } beat_t;

  // what the response of one write must do
  typedef struct packed {
    logic                   end_lap;
    offset_t                end_offset;
    logic [EventCountW-1:0] events;
    logic                   marker;
    logic                   release_switch;
    addr_t                  addr;
  } outstanding_t;

  localparam int unsigned OutstandingW = $bits(outstanding_t);

  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // input queue
  logic       in_queue_ready;
  logic       head_valid;
  // the addressing fields are for the histogram only
  /* verilator lint_off UNUSEDSIGNAL */
  lor_event_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       head_pop;

  fc_fifo #(
      .T    (lor_event_t),
      .Depth(InDepth)
  ) u_in_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i && alive_q),
      .in_ready_o (in_queue_ready),
      .in_data_i  (in_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      // occupancy is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign in_ready_o = in_queue_ready && alive_q;

  // A change of base or size restarts the ring one cycle later, and nothing is
  // placed in that cycle, so every register already sees the new settings.
  addr_t                base_q;
  offset_t              size_q;
  logic                 ring_ok_q;
  logic                 restart_q;
  logic    [FlushW-1:0] flush_limit_q;
  addr_t                base_in;
  offset_t              size_in;
  offset_t              read_offset;

  assign base_in = {cfg_i.ring_base[AddrW-1:BeatLsb], BeatLsb'(0)};
  assign size_in = {cfg_i.ring_size[RingOffsetW-1:BeatLsb], BeatLsb'(0)};
  assign read_offset = {cfg_i.ring_read_offset[RingOffsetW-1:SlotLsb], SlotLsb'(0)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      size_q <= '0;
      ring_ok_q <= 1'b0;
      restart_q <= 1'b0;
      flush_limit_q <= '0;
    end else begin
      base_q <= base_in;
      size_q <= size_in;
      ring_ok_q <= (size_q >= RingOffsetW'(MinRingBytes));
      restart_q <= (base_in != base_q) || (size_in != size_q);
      flush_limit_q <= (cfg_i.flush_cycles == '0) ? '0 : cfg_i.flush_cycles - 1'b1;
    end
  end

  // write position
  logic    write_lap_q;
  offset_t write_offset_q;
  offset_t write_next_q;
  addr_t   beat_addr_q;
  logic    at_end;
  logic    ring_full;
  logic [SlotW-1:0] slot;

  assign at_end = (write_next_q == size_q);
  assign ring_full = (write_lap_q != cfg_i.ring_read_lap) && (write_offset_q == read_offset);
  assign slot = write_offset_q[SlotLsb+:SlotW];

  // record in the head
  event_record_t  event_record;
  marker_record_t marker_record;
  logic           head_is_event;
  logic           frame_pending;
  logic           gate_pending;
  logic           frame_done_q;
  logic           gate_done_q;

  always_comb begin
    head_is_event = (head.kind == ItemSingle);
    frame_pending = head.flags.new_frame && !frame_done_q;
    gate_pending = head.flags.gate && !gate_done_q;

    event_record.kind = head.delayed ? RecordDelayed : RecordPrompt;
    event_record.lap = write_lap_q;
    event_record.tof = head.tof;
    event_record.crystal_a = head.crystal_a;
    event_record.crystal_b = head.crystal_b;
    event_record.time_ns = head.open_time[NsLsb+:TimeNsW];

    marker_record.kind = frame_pending ? RecordFrame : RecordGate;
    marker_record.lap = write_lap_q;
    marker_record.late = head.late;
    marker_record.number = switch_number_i;
    marker_record.cut_time = head.open_time;
  end

  // placement decision
  logic               stall;
  logic               issue_ready;
  logic               outstanding_ready;
  logic               place;
  logic               place_event;
  logic               place_marker;
  logic               place_last_marker;
  logic               drop_event;
  logic               token_flush;
  logic               token_release;
  logic [RecordW-1:0] record;

  always_comb begin
    stall = !issue_ready || !outstanding_ready || restart_q;
    place_event = 1'b0;
    place_marker = 1'b0;
    place_last_marker = 1'b0;
    drop_event = 1'b0;
    token_flush = 1'b0;
    token_release = 1'b0;
    head_pop = 1'b0;

    if (head_valid && !stall) begin
      if (head_is_event) begin
        head_pop = 1'b1;
        if (head.to_list) begin
          if (!ring_ok_q || ring_full) begin
            drop_event = 1'b1;
          end else begin
            place_event = 1'b1;
          end
        end
      end else if (!ring_ok_q) begin
        // without a usable ring the markers are skipped so the switch can finish
        head_pop = 1'b1;
        token_release = 1'b1;
      end else if (frame_pending || gate_pending) begin
        place_marker = !ring_full;
        place_last_marker = !ring_full && !(frame_pending && head.flags.gate);
      end else begin
        head_pop = 1'b1;
        token_flush = 1'b1;
        token_release = !head.flags.new_frame && !head.flags.gate;
      end
    end

    place  = place_event || place_marker;
    record = place_marker ? RecordW'(marker_record) : RecordW'(event_record);
  end

  // token progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_done_q <= 1'b0;
      gate_done_q  <= 1'b0;
    end else if (head_pop) begin
      frame_done_q <= 1'b0;
      gate_done_q  <= 1'b0;
    end else if (place_marker) begin
      if (frame_pending) begin
        frame_done_q <= 1'b1;
      end else begin
        gate_done_q <= 1'b1;
      end
    end
  end

  // beat buffer
  logic         [RecordsPerBeat-1:0][RecordW-1:0] buffer_data_q;
  logic         [RecordsPerBeat-1:0]              buffer_fill_q;
  logic         [   EventCountW-1:0]              buffer_events_q;
  logic                                           buffer_marker_q;
  logic                                           buffer_release_q;
  logic         [        FlushW-1:0]              buffer_timer_q;
  logic                                           buffer_any;
  logic                                           flush_due;
  logic         [RecordsPerBeat-1:0][RecordW-1:0] merged_data;
  logic         [RecordsPerBeat-1:0]              merged_fill;
  logic                                           close;
  beat_t                                          closed_beat;
  outstanding_t                                   closed_info;

  assign buffer_any = |buffer_fill_q;
  assign flush_due  = buffer_any && (buffer_timer_q == '0);

  always_comb begin
    for (int unsigned s = 0; s < RecordsPerBeat; s++) begin
      merged_fill[s] = buffer_fill_q[s] || (place && slot == SlotW'(s));
      merged_data[s] = (place && slot == SlotW'(s)) ? record : buffer_data_q[s];
    end

    close = !stall && ((place && slot == SlotW'(RecordsPerBeat - 1)) ||
                       (buffer_any && (flush_due || token_flush)));

    closed_beat.addr = beat_addr_q;
    for (int unsigned s = 0; s < RecordsPerBeat; s++) begin
      closed_beat.data[s*RecordW+:RecordW] = merged_fill[s] ? merged_data[s] : '0;
      closed_beat.strb[s*RecordBytes+:RecordBytes] = {RecordBytes{merged_fill[s]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_fill_q <= '0;
      buffer_events_q <= '0;
      buffer_marker_q <= 1'b0;
      buffer_release_q <= 1'b0;
      buffer_timer_q <= '0;
    end else if (close || restart_q) begin
      buffer_fill_q <= '0;
      buffer_events_q <= '0;
      buffer_marker_q <= 1'b0;
      buffer_release_q <= 1'b0;
      buffer_timer_q <= '0;
    end else begin
      if (place) begin
        buffer_fill_q <= merged_fill;
        buffer_events_q <= buffer_events_q + EventCountW'(place_event);
        buffer_marker_q <= buffer_marker_q || place_marker;
        buffer_release_q <= buffer_release_q || place_last_marker;
      end
      if (place && !buffer_any) begin
        buffer_timer_q <= flush_limit_q;
      end else if (buffer_timer_q != '0) begin
        buffer_timer_q <= buffer_timer_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (place) begin
      buffer_data_q <= merged_data;
    end
  end

  // position update
  logic    write_lap_d;
  offset_t write_offset_d;

  always_comb begin
    write_lap_d = write_lap_q;
    write_offset_d = write_offset_q;
    if (place) begin
      write_lap_d = write_lap_q ^ at_end;
      write_offset_d = at_end ? '0 : write_next_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_lap_q <= 1'b0;
      write_offset_q <= '0;
      write_next_q <= RingOffsetW'(RecordBytes);
      beat_addr_q <= '0;
    end else if (restart_q) begin
      write_lap_q <= 1'b0;
      write_offset_q <= '0;
      write_next_q <= RingOffsetW'(RecordBytes);
      beat_addr_q <= base_q;
    end else if (place) begin
      write_lap_q <= write_lap_d;
      write_offset_q <= write_offset_d;
      write_next_q <= at_end ? RingOffsetW'(RecordBytes) : write_next_q + RingOffsetW'(RecordBytes);
      if (slot == SlotW'(RecordsPerBeat - 1)) begin
        beat_addr_q <= at_end ? base_q : beat_addr_q + AddrW'(BeatBytes);
      end
    end
  end

  always_comb begin
    closed_info.end_lap = write_lap_d;
    closed_info.end_offset = write_offset_d;
    closed_info.events = buffer_events_q + EventCountW'(place_event);
    closed_info.marker = buffer_marker_q || place_marker;
    closed_info.release_switch = buffer_release_q || place_last_marker;
    closed_info.addr = beat_addr_q;
  end

  // closed beats toward the bus
  logic  issue_valid;
  beat_t issue_beat;
  logic  issue_pop;
  logic  aw_done_q;
  logic  w_done_q;
  logic  aw_fire;
  logic  w_fire;

  fc_fifo #(
      .T    (beat_t),
      .Depth(IssueDepth)
  ) u_issue_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (close),
      .in_ready_o (issue_ready),
      .in_data_i  (closed_beat),
      .out_valid_o(issue_valid),
      .out_ready_i(issue_pop),
      .out_data_o (issue_beat),
      // occupancy is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign aw_valid_o = issue_valid && !aw_done_q;
  assign w_valid_o = issue_valid && !w_done_q;
  assign aw_fire = aw_valid_o && aw_ready_i;
  assign w_fire = w_valid_o && w_ready_i;
  assign issue_pop = issue_valid && (aw_done_q || aw_fire) && (w_done_q || w_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else if (issue_pop) begin
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else begin
      aw_done_q <= aw_done_q || aw_fire;
      w_done_q  <= w_done_q || w_fire;
    end
  end

  always_comb begin
    aw_o.id   = ListModeId;
    aw_o.addr = issue_beat.addr;
    aw_o.len  = '0;
    w_o.data  = issue_beat.data;
    w_o.strb  = issue_beat.strb;
    w_o.last  = 1'b1;
  end

  // writes awaiting their responses, in ring order
  logic         [  OutstandingPtrW-1:0] outstanding_write_q;
  logic         [  OutstandingPtrW-1:0] outstanding_read_q;
  logic         [  OutstandingPtrW-1:0] outstanding_read_next;
  logic         [OutstandingCountW-1:0] outstanding_count_q;
  logic                                 outstanding_full_q;
  logic                                 outstanding_valid;
  logic         [     OutstandingW-1:0] outstanding_word;
  outstanding_t                         response_info;
  logic                                 response;

  assign b_ready_o = alive_q;
  assign response = b_valid_i && b_ready_o;
  assign outstanding_ready = !outstanding_full_q;
  assign outstanding_valid = (outstanding_count_q != '0);
  assign outstanding_read_next = outstanding_read_q + OutstandingPtrW'(response);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_write_q <= '0;
      outstanding_read_q  <= '0;
      outstanding_count_q <= '0;
      outstanding_full_q  <= 1'b0;
    end else begin
      outstanding_write_q <= outstanding_write_q + OutstandingPtrW'(close);
      outstanding_read_q <= outstanding_read_next;
      outstanding_count_q <= outstanding_count_q + OutstandingCountW'(close) -
          OutstandingCountW'(response);
      outstanding_full_q <= (outstanding_count_q + OutstandingCountW'(close) -
          OutstandingCountW'(response)) == OutstandingCountW'(OutstandingDepth);
    end
  end

  // Every entry in the queue at a restart belongs to the old ring, a beat closed in the restart
  // cycle included. Responses return in issue order, so the next that many are not published,
  // however many restarts follow before they return.
  logic [OutstandingCountW-1:0] stale_q;
  logic                         response_stale;

  assign response_stale = (stale_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else if (restart_q) begin
      stale_q <= outstanding_count_q + OutstandingCountW'(close) - OutstandingCountW'(response);
    end else if (response && response_stale) begin
      stale_q <= stale_q - 1'b1;
    end
  end

  // The head is read every cycle at the entry that will be the head next cycle. A word written
  // to that entry in the same cycle reads back one cycle later, which is still in time, because
  // its beat cannot reach memory and be answered before then.
  fc_ram_1r1w #(
      .Depth(OutstandingDepth),
      .Width(OutstandingW)
  ) u_outstanding (
      .clk_i       (clk_i),
      .write_i     (close),
      .write_addr_i(outstanding_write_q),
      .write_data_i(closed_info),
      .read_i      (1'b1),
      .read_addr_i (outstanding_read_next),
      .read_data_o (outstanding_word)
  );

  assign response_info = outstanding_t'(outstanding_word);

  // publication and response outcome
  logic              published_lap_q;
  offset_t           published_offset_q;
  logic              response_error;
  logic              response_release;
  logic        [1:0] release_backlog_q;
  logic              released_q;
  axi_error_t        error_q;
  count_step_t       count_lost_q;
  logic              marker_lost_q;

  assign response_error   = response && b_i.resp[1];
  assign response_release = response && response_info.release_switch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      published_lap_q <= 1'b0;
      published_offset_q <= '0;
      error_q <= '0;
      count_lost_q <= '0;
      marker_lost_q <= 1'b0;
    end else begin
      if (restart_q) begin
        published_lap_q <= 1'b0;
        published_offset_q <= '0;
      end else if (response && !response_stale) begin
        published_lap_q <= response_info.end_lap;
        published_offset_q <= response_info.end_offset;
      end
      error_q.valid <= response_error;
      error_q.addr <= response_info.addr;
      error_q.id <= b_i.id;
      error_q.resp <= b_i.resp;
      error_q.read <= 1'b0;
      count_lost_q <= response_error ? CountStepW'(response_info.events) : '0;
      marker_lost_q <= response_error && response_info.marker;
    end
  end

  // switch release, two sources may meet in one cycle
  logic [1:0] release_total;

  assign release_total = release_backlog_q + 2'(response_release) + 2'(token_release);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_backlog_q <= '0;
      released_q <= 1'b0;
    end else begin
      released_q <= (release_total != '0);
      release_backlog_q <= (release_total != '0) ? release_total - 1'b1 : '0;
    end
  end

  // published level
  logic    level_wrapped_q;
  offset_t level_difference_q;
  offset_t level_content_q;
  logic    level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_wrapped_q <= 1'b0;
      level_difference_q <= '0;
      level_content_q <= '0;
      level_q <= 1'b0;
    end else begin
      level_wrapped_q <= (published_lap_q != cfg_i.ring_read_lap);
      level_difference_q <= published_offset_q - read_offset;
      level_content_q <= level_wrapped_q ? level_difference_q + size_q : level_difference_q;
      level_q <= (cfg_i.ring_threshold != '0) && (level_content_q >= cfg_i.ring_threshold);
    end
  end

  // counts and interrupts
  count_step_t count_written_q;
  count_step_t count_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_written_q <= '0;
      count_dropped_q <= '0;
    end else begin
      count_written_q <= CountStepW'(place);
      count_dropped_q <= CountStepW'(drop_event);
    end
  end

  assign write_lap_o = published_lap_q;
  assign write_offset_o = published_offset_q;
  assign released_o = released_q;
  assign error_o = error_q;
  assign count_written_o = count_written_q;
  assign count_dropped_o = count_dropped_q;
  assign count_lost_o = count_lost_q;
  assign irq_level_o = level_q;
  assign irq_full_o = count_dropped_q != '0;
  assign irq_marker_lost_o = marker_lost_q;

`ifndef SYNTHESIS
  // distance of a ring position ahead of the read pointer
  function automatic logic [RingOffsetW:0] ahead_of_read(input logic lap, input offset_t offset);
    if (lap == cfg_i.ring_read_lap) begin
      return {1'b0, offset} - {1'b0, read_offset};
    end
    return {1'b0, size_q} - {1'b0, read_offset} + {1'b0, offset};
  endfunction

  logic                 ring_settled;
  logic [RingOffsetW:0] write_ahead;
  logic [RingOffsetW:0] published_ahead;
  logic                 marker_blocked;
  logic                 head_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_fresh_q <= 1'b0;
    end else begin
      head_fresh_q <= close && (outstanding_write_q == outstanding_read_next);
    end
  end

  assign ring_settled = ring_ok_q && !restart_q && (base_in == base_q) && (size_in == size_q);
  assign write_ahead = ahead_of_read(write_lap_q, write_offset_q);
  assign published_ahead = ahead_of_read(published_lap_q, published_offset_q);
  assign marker_blocked = head_valid && !head_is_event && ring_ok_q && ring_full &&
      (frame_pending || gate_pending);
`endif

  `FC_COVER(cov_list_full_drop, drop_event && ring_ok_q && ring_full)
  `FC_COVER(cov_list_marker_waits, marker_blocked)
  `FC_COVER(cov_list_slverr, response && b_i.resp == 2'b10)
  `FC_COVER(cov_list_decerr, response && b_i.resp == 2'b11)
  `FC_COVER(cov_list_marker_lost, response_error && response_info.marker)
  `FC_ASSERT_HANDSHAKE(list_in, in_valid_i, in_ready_o, in_i)
  `FC_ASSERT_HANDSHAKE(list_aw, aw_valid_o, aw_ready_i, aw_o)
  `FC_ASSERT_HANDSHAKE(list_w, w_valid_o, w_ready_i, w_o)
  `FC_ASSERT(list_response_expected, b_valid_i |-> outstanding_valid)
  `FC_ASSERT(list_close_room, close |-> issue_ready && outstanding_ready)
  `FC_ASSERT(list_response_not_fresh, response |-> !head_fresh_q)
  `FC_ASSERT(list_outstanding_count, outstanding_count_q <= OutstandingCountW'(OutstandingDepth))
  `FC_ASSERT(list_stale_in_queue, stale_q <= outstanding_count_q)
  `FC_ASSERT(list_aw_aligned, aw_valid_o |-> aw_o.addr[BeatLsb-1:0] == '0)
  `FC_ASSERT(list_w_strobes, w_valid_o |-> w_o.strb != '0)
  `FC_ASSERT(list_one_record, !(place_event && place_marker))
  `FC_ASSERT(list_slot_in_ring, ring_settled |-> write_offset_q < size_q)
  `FC_ASSERT(list_write_within_ring, ring_settled |-> write_ahead <= {1'b0, size_q})
  `FC_ASSERT(list_published_behind_write, ring_settled |-> published_ahead <= write_ahead)
  `FC_ASSERT(list_marker_waits, marker_blocked |-> !head_pop && !place)
  `FC_ASSERT_KNOWN(list_aw_valid, aw_valid_o)
  `FC_ASSERT_KNOWN(list_w_valid, w_valid_o)

endmodule
