module fc_dig_csr_counters #(
    parameter  int unsigned Channels = 64,
    parameter  int unsigned Events   = 7,
    parameter  int unsigned CountW   = 32,
    localparam int unsigned ChannelW = (Channels > 1) ? $clog2(Channels) : 1,
    localparam int unsigned EventW   = (Events > 1) ? $clog2(Events) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // one strobe per channel and event
    input logic [Channels-1:0][Events-1:0] count_i,

    // snapshot
    input  logic snapshot_i,
    output logic busy_o,

    // snapshot read, data in the next cycle
    input  logic                read_i,
    input  logic [ChannelW-1:0] read_channel_i,
    input  logic [  EventW-1:0] read_event_i,
    output logic [  CountW-1:0] read_data_o
);

  `include "fc_assert.svh"

  // a channel is visited every Channels cycles, so a pending count holds at most Channels events
  localparam int unsigned PendingW = $clog2(Channels + 1);
  localparam int unsigned AmountW = PendingW + 1;

  typedef logic [PendingW-1:0] pending_t;
  typedef logic [AmountW-1:0] amount_t;
  typedef logic [Events-1:0][CountW-1:0] row_t;

  // input register
  logic     [Channels-1:0][Events-1:0] count_q;

  // pending events, and those frozen by a snapshot until the walk copies them
  pending_t [Channels-1:0][Events-1:0] pending_q;
  pending_t [Channels-1:0][Events-1:0] frozen_q;
  logic     [Channels-1:0]             snap_due_q;
  logic     [Channels-1:0]             count_valid_q;
  logic     [Channels-1:0]             snap_valid_q;

  // walk
  logic     [ChannelW-1:0]             walk_q;
  logic                                capture_valid_q;
  logic     [ChannelW-1:0]             capture_channel_q;
  logic                                capture_snap_q;
  amount_t  [  Events-1:0]             capture_total_q;
  pending_t [  Events-1:0]             capture_frozen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_i;
    end
  end

  // visit order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= '0;
    end else if (32'(walk_q) == Channels - 1) begin
      walk_q <= '0;
    end else begin
      walk_q <= walk_q + 1'b1;
    end
  end

  // pending counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      frozen_q   <= '0;
      snap_due_q <= '0;
    end else begin
      for (int unsigned channel = 0; channel < Channels; channel++) begin
        logic visited;
        visited = walk_q == ChannelW'(channel);

        for (int unsigned index = 0; index < Events; index++) begin
          if (visited) begin
            pending_q[channel][index] <= PendingW'(count_q[channel][index]);
            frozen_q[channel][index]  <= '0;
          end else if (snapshot_i) begin
            pending_q[channel][index] <= PendingW'(count_q[channel][index]);
            frozen_q[channel][index]  <= pending_q[channel][index];
          end else begin
            pending_q[channel][index] <= pending_q[channel][index] +
                PendingW'(count_q[channel][index]);
          end
        end

        // the channel being drained at the snapshot is copied on its next visit
        if (snapshot_i) begin
          snap_due_q[channel] <= 1'b1;
        end else if (visited) begin
          snap_due_q[channel] <= 1'b0;
        end
      end
    end
  end

  // capture of the visited channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q   <= 1'b0;
      capture_channel_q <= '0;
      capture_snap_q    <= 1'b0;
      capture_total_q   <= '0;
      capture_frozen_q  <= '0;
    end else begin
      capture_valid_q   <= count_valid_q[walk_q];
      capture_channel_q <= walk_q;
      capture_snap_q    <= snap_due_q[walk_q];
      for (int unsigned index = 0; index < Events; index++) begin
        capture_total_q[index] <= AmountW'(pending_q[walk_q][index]) +
            AmountW'(frozen_q[walk_q][index]);
        capture_frozen_q[index] <= frozen_q[walk_q][index];
      end
    end
  end

  // read, add and write back
  row_t count_row;
  row_t count_old;
  row_t count_new;
  row_t snap_new;
  row_t snap_row;

  fc_ram_1r1w #(
      .Depth(Channels),
      .Width(Events * CountW)
  ) u_count_ram (
      .clk_i       (clk_i),
      .write_i     (1'b1),
      .write_addr_i(capture_channel_q),
      .write_data_i(count_new),
      .read_i      (1'b1),
      .read_addr_i (walk_q),
      .read_data_o (count_row)
  );

  // rows never written since reset read as zero
  assign count_old = capture_valid_q ? count_row : '0;

  always_comb begin
    for (int unsigned index = 0; index < Events; index++) begin
      count_new[index] = count_old[index] + CountW'(capture_total_q[index]);
      snap_new[index]  = count_old[index] + CountW'(capture_frozen_q[index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
      snap_valid_q  <= '0;
    end else begin
      count_valid_q[capture_channel_q] <= 1'b1;
      if (capture_snap_q) begin
        snap_valid_q[capture_channel_q] <= 1'b1;
      end
    end
  end

  fc_ram_1r1w #(
      .Depth(Channels),
      .Width(Events * CountW)
  ) u_snap_ram (
      .clk_i       (clk_i),
      .write_i     (capture_snap_q),
      .write_addr_i(capture_channel_q),
      .write_data_i(snap_new),
      .read_i      (read_i),
      .read_addr_i (read_channel_i),
      .read_data_o (snap_row)
  );

  // read side
  logic              read_valid_q;
  logic [EventW-1:0] read_event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_event_q <= '0;
    end else if (read_i) begin
      read_valid_q <= snap_valid_q[read_channel_i];
      read_event_q <= read_event_i;
    end
  end

  assign read_data_o = read_valid_q ? snap_row[read_event_q] : '0;
  assign busy_o = (snap_due_q != '0) || capture_snap_q;

  // checks
  for (genvar channel = 0; channel < Channels; channel++) begin : g_check
    for (genvar index = 0; index < Events; index++) begin : g_event
      `FC_ASSERT(pending_no_overflow, count_q[channel][index] |-> pending_q[channel][index] != '1)
    end
  end

  `FC_ASSERT(snapshot_not_busy, snapshot_i |-> !busy_o)
  `FC_ASSERT(read_in_range, read_i |-> 32'(read_channel_i) < Channels && 32'(read_event_i) < Events)
  `FC_COVER(cov_snapshot_copy, capture_snap_q)
  `FC_COVER(cov_snapshot_at_visit, snapshot_i && count_q[walk_q] != '0)

endmodule
