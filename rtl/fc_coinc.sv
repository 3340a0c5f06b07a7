module fc_coinc
  import fc_pkg::*;
  import fc_coinc_pkg::*;
#(
    parameter bit DelayedEn = 1'b1,
    parameter int unsigned GroupMax = GroupMaxDefault,
    parameter int unsigned HistDepth = HistDepthDefault,
    parameter int unsigned FovModules = Modules
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    input  cal_item_t         in_i,
    output logic              in_ready_o,
    input  wmark_t            in_wmark_i,
    input  coinc_bank_t [1:0] bank_i,
    input  switch_req_t       switch_req_i,
    input  logic              active_epoch_i,
    output logic              out_valid_o,
    output event_t            out_o,
    input  logic              out_ready_i,
    output count_step_t       count_prompt_over_o,
    output count_step_t       count_delayed_over_o,
    output count_step_t       count_history_lost_o,
    output count_step_t       count_fov_reject_o,

    // fov table access
    input  table_bus_t                table_bus_i,
    input  bank_copy_t                table_copy_i,
    output logic       [ApbDataW-1:0] fov_read_o
);

  `include "fc_assert.svh"
  `include "fc_coinc_group.svh"

  localparam int unsigned ClosedDepth = 4;
  localparam int unsigned EngineDepth = 2;
  localparam int unsigned EventDepth = 4;
  localparam int unsigned FovLanes = DelayedEn ? 2 : 1;

  `FC_COINC_GROUP_T(group_t, GroupMax)

  localparam int unsigned ClosedCountW = $clog2(ClosedDepth + 1);
  localparam int unsigned EngineCountW = $clog2(EngineDepth + 1);
  localparam int unsigned EventCountW = $clog2(EventDepth + 1);

  logic                           running_q;
  logic        [ClosedCountW-1:0] closed_count;
  logic        [EngineCountW-1:0] prompt_group_count;
  logic        [EngineCountW-1:0] delayed_group_count;
  logic        [ EventCountW-1:0] prompt_event_count;
  logic        [ EventCountW-1:0] delayed_event_count;

  // group former
  logic                           former_ready;
  logic                           formed_valid;
  group_t                         formed;
  logic                           closed_ready;
  logic                           hist_write;
  hist_entry_t                    hist_entry;
  logic        [        SeqW-1:0] hist_seq;
  logic                           backlog;
  logic                           prompt_over;

  // closed groups
  logic                           closed_valid;
  group_t                         closed;
  logic                           collect_ready;

  // delayed windows attached
  logic                           collected_valid;
  group_t                         collected;
  logic                           hold_ready;
  logic                           delayed_over;
  logic                           history_lost;

  // groups released to the engines
  logic                           released_valid;
  group_t                         released;
  logic                           fork_ready;
  logic                           prompt_group_ready;
  logic                           delayed_group_ready;
  logic                           prompt_group_valid;
  group_t                         prompt_group;
  logic                           prompt_engine_ready;

  // candidates, prompt in lane 0 and delayed in lane 1
  logic        [    FovLanes-1:0] candidate_valid;
  event_t      [    FovLanes-1:0] candidate;
  logic        [    FovLanes-1:0] candidate_ready;
  logic        [    FovLanes-1:0] checked_valid;
  event_t      [    FovLanes-1:0] checked;
  logic        [    FovLanes-1:0] checked_ready;
  logic        [    FovLanes-1:0] reject;
  logic                           prompt_reject;
  logic                           delayed_reject;

  // events
  logic                           prompt_event_valid;
  event_t                         prompt_event;
  logic                           prompt_event_ready;
  logic                           delayed_event_valid;
  event_t                         delayed_event;
  logic                           delayed_event_ready;

  // event merge
  logic                           merge_ready;
  logic                           merge_valid;
  event_t                         merged;
  logic                           take_prompt;
  logic                           take_delayed;
  logic                           take_token;
  logic                           prompt_token;
  logic                           delayed_token;
  logic                           prefer_delayed_q;
  logic                           out_epoch_valid_q;
  logic                           out_epoch_q;

  // no transfer is accepted until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign in_ready_o = former_ready && running_q;

  fc_coinc_former #(
      .GroupMax(GroupMax),
      .group_t (group_t)
  ) u_former (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i && running_q),
      .in_i        (in_i),
      .in_ready_o  (former_ready),
      .in_wmark_i  (in_wmark_i),
      .bank_i      (bank_i),
      .out_valid_o (formed_valid),
      .out_o       (formed),
      .out_ready_i (closed_ready),
      .backlog_i   (backlog),
      .hist_seq_i  (hist_seq),
      .hist_write_o(hist_write),
      .hist_entry_o(hist_entry),
      .count_over_o(prompt_over)
  );

  fc_fifo #(
      .T    (group_t),
      .Depth(ClosedDepth)
  ) u_closed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (formed_valid),
      .in_ready_o (closed_ready),
      .in_data_i  (formed),
      .out_valid_o(closed_valid),
      .out_ready_i(collect_ready),
      .out_data_o (closed),
      .count_o    (closed_count)
  );

  if (DelayedEn) begin : g_history
    fc_coinc_history #(
        .GroupMax (GroupMax),
        .HistDepth(HistDepth),
        .group_t  (group_t)
    ) u_history (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .hist_write_i  (hist_write),
        .hist_entry_i  (hist_entry),
        .in_valid_i    (closed_valid),
        .in_i          (closed),
        .in_ready_o    (collect_ready),
        .bank_i        (bank_i),
        .switch_req_i  (switch_req_i),
        .active_epoch_i(active_epoch_i),
        .out_valid_o   (collected_valid),
        .out_o         (collected),
        .out_ready_i   (hold_ready),
        .count_over_o  (delayed_over),
        .count_lost_o  (history_lost),
        .head_o        (hist_seq),
        .backlog_o     (backlog)
    );
  end else begin : g_no_history
    /* verilator lint_off UNUSEDSIGNAL */
    // the history write and the switch request only serve the delayed window
    logic unused;
    assign unused = ^{hist_write, hist_entry, switch_req_i, active_epoch_i};
    /* verilator lint_on UNUSEDSIGNAL */
    assign collected_valid = closed_valid;
    assign collected = closed;
    assign collect_ready = hold_ready;
    assign delayed_over = 1'b0;
    assign history_lost = 1'b0;
    assign hist_seq = '0;
    assign backlog = 1'b0;
  end

  fc_coinc_hold #(
      .group_t(group_t)
  ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (collected_valid),
      .in_i       (collected),
      .in_ready_o (hold_ready),
      .out_valid_o(released_valid),
      .out_o      (released),
      .out_ready_i(fork_ready)
  );

  // both engines take every released group
  assign fork_ready = prompt_group_ready && delayed_group_ready;

  fc_fifo #(
      .T    (group_t),
      .Depth(EngineDepth)
  ) u_prompt_groups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (released_valid && fork_ready),
      .in_ready_o (prompt_group_ready),
      .in_data_i  (released),
      .out_valid_o(prompt_group_valid),
      .out_ready_i(prompt_engine_ready),
      .out_data_o (prompt_group),
      .count_o    (prompt_group_count)
  );

  fc_coinc_prompt #(
      .GroupMax(GroupMax),
      .group_t (group_t)
  ) u_prompt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prompt_group_valid),
      .in_i       (prompt_group),
      .in_ready_o (prompt_engine_ready),
      .out_valid_o(candidate_valid[0]),
      .out_o      (candidate[0]),
      .out_ready_i(candidate_ready[0])
  );

  // one fov table serves both engines
  fc_coinc_fov #(
      .Lanes       (FovLanes),
      .TableModules(FovModules)
  ) u_fov (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (candidate_valid),
      .in_i        (candidate),
      .in_ready_o  (candidate_ready),
      .out_valid_o (checked_valid),
      .out_o       (checked),
      .out_ready_i (checked_ready),
      .reject_o    (reject),
      .table_bus_i (table_bus_i),
      .table_copy_i(table_copy_i),
      .table_read_o(fov_read_o)
  );

  assign prompt_reject = reject[0];

  fc_fifo #(
      .T    (event_t),
      .Depth(EventDepth)
  ) u_prompt_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (checked_valid[0]),
      .in_ready_o (checked_ready[0]),
      .in_data_i  (checked[0]),
      .out_valid_o(prompt_event_valid),
      .out_ready_i(prompt_event_ready),
      .out_data_o (prompt_event),
      .count_o    (prompt_event_count)
  );

  if (DelayedEn) begin : g_delayed
    logic   delayed_group_valid;
    group_t delayed_group;
    logic   delayed_engine_ready;

    fc_fifo #(
        .T    (group_t),
        .Depth(EngineDepth)
    ) u_delayed_groups (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (released_valid && fork_ready),
        .in_ready_o (delayed_group_ready),
        .in_data_i  (released),
        .out_valid_o(delayed_group_valid),
        .out_ready_i(delayed_engine_ready),
        .out_data_o (delayed_group),
        .count_o    (delayed_group_count)
    );

    fc_coinc_delayed #(
        .GroupMax(GroupMax),
        .group_t (group_t)
    ) u_delayed (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (delayed_group_valid),
        .in_i       (delayed_group),
        .in_ready_o (delayed_engine_ready),
        .out_valid_o(candidate_valid[1]),
        .out_o      (candidate[1]),
        .out_ready_i(candidate_ready[1])
    );

    assign delayed_reject = reject[1];

    fc_fifo #(
        .T    (event_t),
        .Depth(EventDepth)
    ) u_delayed_events (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (checked_valid[1]),
        .in_ready_o (checked_ready[1]),
        .in_data_i  (checked[1]),
        .out_valid_o(delayed_event_valid),
        .out_ready_i(delayed_event_ready),
        .out_data_o (delayed_event),
        .count_o    (delayed_event_count)
    );
  end else begin : g_no_delayed
    /* verilator lint_off UNUSEDSIGNAL */
    // the merge never pops a delayed event in this build
    logic unused_ready;
    assign unused_ready = delayed_event_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    assign delayed_group_ready = 1'b1;
    assign delayed_reject = 1'b0;
    assign delayed_event_valid = 1'b0;
    assign delayed_event = '0;
    assign delayed_group_count = '0;
    assign delayed_event_count = '0;
  end

  assign prompt_token  = prompt_event_valid && (prompt_event.kind == ItemToken);
  assign delayed_token = delayed_event_valid && (delayed_event.kind == ItemToken);

  // the close token leaves once both streams present it
  always_comb begin
    take_token   = 1'b0;
    take_prompt  = 1'b0;
    take_delayed = 1'b0;
    if (DelayedEn) begin
      if (prompt_token && delayed_token) begin
        take_token = 1'b1;
      end else if (prompt_event_valid && !prompt_token &&
                   (!delayed_event_valid || delayed_token || !prefer_delayed_q)) begin
        take_prompt = 1'b1;
      end else if (delayed_event_valid && !delayed_token) begin
        take_delayed = 1'b1;
      end
    end else begin
      take_prompt = prompt_event_valid;
    end
  end

  assign merge_valid = take_token || take_prompt || take_delayed;
  assign merged = take_delayed ? delayed_event : prompt_event;
  assign prompt_event_ready = merge_ready && (take_prompt || take_token);
  assign delayed_event_ready = merge_ready && (take_delayed || take_token);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_delayed_q <= 1'b0;
    end else if (merge_valid && merge_ready) begin
      prefer_delayed_q <= take_prompt;
    end
  end

  fc_skid #(
      .T(event_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (merge_valid),
      .in_ready_o (merge_ready),
      .in_data_i  (merged),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o)
  );

  // counters
  assign count_prompt_over_o  = count_step_t'(prompt_over);
  assign count_delayed_over_o = count_step_t'(delayed_over);
  assign count_history_lost_o = count_step_t'(history_lost);
  assign count_fov_reject_o   = count_step_t'(prompt_reject) + count_step_t'(delayed_reject);

  // epoch order at the output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_epoch_valid_q <= 1'b0;
      out_epoch_q <= 1'b0;
    end else if (out_valid_o && out_ready_i) begin
      out_epoch_valid_q <= 1'b1;
      out_epoch_q <= (out_o.kind == ItemToken) ? !out_o.epoch : out_o.epoch;
    end
  end

  `FC_ASSERT_INIT(coinc_group_max, GroupMax >= 2 && (GroupMax & (GroupMax - 1)) == 0)
  `FC_ASSERT(out_epoch_order, out_valid_o && out_epoch_valid_q |-> out_o.epoch == out_epoch_q)
  `FC_ASSERT_HANDSHAKE(coinc_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(coinc_in_stable, in_valid_i && !in_ready_o && running_q |=> in_valid_i)
  `FC_ASSERT_KNOWN(coinc_out_valid, out_valid_o)
  `FC_ASSERT(closed_queue_bound, closed_count <= ClosedCountW'(ClosedDepth))
  `FC_ASSERT(prompt_group_bound, prompt_group_count <= EngineCountW'(EngineDepth))
  `FC_ASSERT(delayed_group_bound, delayed_group_count <= EngineCountW'(EngineDepth))
  `FC_ASSERT(prompt_event_bound, prompt_event_count <= EventCountW'(EventDepth))
  `FC_ASSERT(delayed_event_bound, delayed_event_count <= EventCountW'(EventDepth))
  `FC_COVER(cov_token_waits, prompt_token && delayed_event_valid && !delayed_token)
  `FC_COVER(cov_fov_two_rejects, count_fov_reject_o == count_step_t'(2))

endmodule
