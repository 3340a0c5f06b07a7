module fc_calib
  import fc_pkg::*;
#(
    parameter int unsigned NumLinks = 32
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    input  raw_single_t         in_i,
    output logic                in_ready_o,
    input  wmark_t              in_wmark_i,
    input  calib_bank_t   [1:0] bank_i,
    input  switch_req_t         switch_req_i,
    output switch_ack_t         switch_ack_o,
    input  table_notice_t       table_notice_i,
    input  logic                table_request_i,
    input  logic                table_write_i,
    input  logic                table_bank_i,
    input  crystal_t            table_addr_i,
    input  cal_entry_t          table_data_i,
    output logic                table_valid_o,
    output cal_entry_t          table_data_o,
    output logic                active_epoch_o,
    output logic                active_table_o,
    output logic                out_valid_o,
    output cal_item_t           out_o,
    input  logic                out_ready_i,
    output wmark_t              out_wmark_o,
    output count_step_t         count_window_o,
    output count_step_t         count_dead_o,
    output count_step_t         count_pileup_o,
    output count_step_t         count_reorder_o,
    output count_step_t         count_merged_o
);

  `include "fc_assert.svh"

  localparam int unsigned TableDepth = NumLinks * CrystalsPerLink;
  localparam int unsigned TableAddrW = $clog2(TableDepth);
  localparam int unsigned Credits = 8;
  localparam int unsigned CreditW = $clog2(Credits + 1);
  localparam int unsigned PartialW = GainW + EnergyW / 2;
  localparam int unsigned ProductW = GainW + EnergyW;
  localparam int unsigned SumW = ProductW - GainFrac + 2;

  typedef enum logic [1:0] {
    SwitchIdle,
    SwitchFired,
    SwitchCancelled
  } switch_state_e;

  // pipeline slot, raw time up to stage 3 and calibrated time after
  typedef struct packed {
    logic          valid;
    item_kind_e    kind;
    logic          epoch;
    logic          bank;
    time_t         time_value;
    crystal_t      crystal;
    energy_t       energy;
    logic          pileup;
    switch_flags_t flags;
    logic          late;
    wmark_t        wmark;
  } slot_t;

  typedef struct packed {
    logic    dead;
    energy_t upper;
    energy_t lower;
  } window_t;

  typedef struct packed {
    cal_item_t item;
    wmark_t    wmark;
  } staged_t;

  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [TableAddrW-1:0] addr;
    cal_entry_t            data;
  } held_write_t;

  // input register
  logic                              head_valid;
  raw_single_t                       head;
  logic                              head_pop;

  // epoch decision
  switch_state_e                     switch_state_q;
  logic                              epoch_q;
  logic                              table_q;
  logic                              last_valid_q;
  time_t                             last_raw_q;
  logic                              wmark_seen_q;
  logic                              armed;
  logic                              head_at_switch;
  logic                              wmark_at_switch;
  logic                              last_at_switch;
  logic                              wmark_after_last;
  logic                              late_condition;
  logic                              fire_condition;
  logic                              fire;
  logic                              cancel;
  logic                              table_yield;
  logic                              load;
  time_t                             bound;
  logic                              bound_valid;
  time_t                             cut_time;
  switch_ack_t                       ack_q;
  time_t                             token_cut_q;
  logic                              token_pending_q;

  // credits
  logic          [      CreditW-1:0] outstanding_q;
  logic          [      CreditW-1:0] outstanding_d;
  logic                              credit_q;

  // pipeline
  slot_t                             slot1_q;
  slot_t                             slot2_q;
  slot_t                             slot3_q;
  slot_t                             slot4_q;
  slot_t                             slot5_q;
  slot_t                             slot6_q;
  cal_entry_t                        entry3_q;
  logic          [     PartialW-1:0] partial_low_q;
  logic          [     PartialW-1:0] partial_high_q;
  logic          [     ProductW-1:0] product_q;
  logic signed   [EnergyOffsetW-1:0] offset4_q;
  logic signed   [EnergyOffsetW-1:0] offset5_q;
  window_t                           window4_q;
  window_t                           window5_q;
  window_t                           window6_q;
  time_t                             time_addend;
  logic signed   [         SumW-1:0] energy_sum;
  energy_t                           energy_clamped;

  // table banks
  logic          [              1:0] pipe_request;
  logic          [              1:0] table_read;
  logic          [              1:0] table_hit;
  logic          [              1:0] drain;
  held_write_t                       held_q;
  logic                              held_stays;
  logic                              pipe_bypass;
  logic                              pipe_bypass_q;
  cal_entry_t                        pipe_bypass_data_q;
  logic                              table_bypass;
  logic                              table_bypass_q;
  cal_entry_t                        table_bypass_data_q;
  logic          [              1:0] ram_request;
  logic          [              1:0] ram_write;
  logic          [   TableAddrW-1:0] ram_addr            [2];
  cal_entry_t                        ram_read_data       [2];
  logic                              table_read_q;
  logic                              table_read_bank_q;
  logic                              table_valid_q;
  cal_entry_t                        table_data_q;

  // drop decision
  logic                              exit_single;
  logic                              drop_dead;
  logic                              drop_pileup;
  logic                              drop_window;
  logic                              exit_keep;

  // staging fifo and reorder
  staged_t                           staged_in;
  staged_t                           staged_out;
  logic                              staged_valid;
  logic                              staged_ready;
  logic                              staged_in_ready;
  logic          [      CreditW-1:0] staged_count;
  wmark_t                            raw_wmark_q;
  wmark_t                            raw_candidate;
  cal_item_t                         reorder_out;
  logic                              reorder_drop;

  logic                              count_merged_q;
  logic                              count_dead_q;
  logic                              count_pileup_q;
  logic                              count_window_q;
  logic                              count_reorder_q;
  logic                              unused_inputs;

  fc_skid #(
      .T(raw_single_t)
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head)
  );

  // switch conditions
  assign armed = switch_req_i.arm && switch_state_q == SwitchIdle;
  assign head_at_switch = !time_before(head.raw_time, switch_req_i.switch_time);
  assign wmark_at_switch = in_wmark_i.valid && !time_before(
      in_wmark_i.value, switch_req_i.switch_time
  );
  assign last_at_switch = last_valid_q && !time_before(last_raw_q, switch_req_i.switch_time);
  assign wmark_after_last = !last_valid_q || !time_before(in_wmark_i.value, last_raw_q);

  // lower bound on the raw time of every single not yet loaded
  always_comb begin
    bound_valid = wmark_seen_q || in_wmark_i.valid;
    if (head_valid) begin
      bound = head.raw_time;
    end else if (in_valid_i) begin
      bound = in_i.raw_time;
    end else if (in_wmark_i.valid && wmark_after_last) begin
      bound = in_wmark_i.value;
    end else begin
      bound = last_raw_q;
      bound_valid = bound_valid && last_valid_q;
    end
  end

  // The merge watermark alone may fire the switch only while no single is held here or offered,
  // because either of them may still lie below it.
  assign late_condition = last_at_switch;
  assign fire_condition = late_condition ||
      (head_valid ? head_at_switch : (!in_valid_i && wmark_at_switch));
  assign fire = armed && fire_condition && credit_q;
  assign load = fire || head_pop;

  // a cancel that meets the firing loses
  assign cancel = armed && switch_req_i.cancel && !fire;

  // A table read of the bank that the next loaded single would read takes that cycle, so the head
  // single waits one cycle. A write waits in the held register for a free cycle instead, and only
  // a write that finds the register still occupied makes the head wait, so that the old write
  // leaves as the new one arrives. A token reads no table and may still be loaded.
  assign held_stays = held_q.valid && drain == '0;
  assign table_yield = table_notice_i.valid && (table_notice_i.write ?
      (held_stays && held_q.bank == table_q) : table_notice_i.bank == table_q);
  assign head_pop = head_valid && credit_q && !(armed && fire_condition) && !table_yield;
  assign cut_time = late_condition ? bound : switch_req_i.switch_time;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_state_q <= SwitchIdle;
      epoch_q <= 1'b0;
      table_q <= 1'b0;
      last_valid_q <= 1'b0;
      last_raw_q <= '0;
      wmark_seen_q <= 1'b0;
      ack_q <= '0;
      token_cut_q <= '0;
      token_pending_q <= 1'b0;
    end else begin
      ack_q.fired <= 1'b0;
      ack_q.cancelled <= cancel;
      if (in_wmark_i.valid) begin
        wmark_seen_q <= 1'b1;
      end
      if (head_pop) begin
        last_valid_q <= 1'b1;
        last_raw_q   <= head.raw_time;
      end
      if (fire) begin
        switch_state_q <= SwitchFired;
        epoch_q <= !epoch_q;
        table_q <= table_q ^ switch_req_i.flags.table_swap;
        ack_q.fired <= 1'b1;
        ack_q.late <= late_condition;
        ack_q.cut_time <= cut_time;
        ack_q.new_epoch <= !epoch_q;
        ack_q.new_table_bank <= table_q ^ switch_req_i.flags.table_swap;
        token_cut_q <= cut_time;
        token_pending_q <= 1'b1;
      end else if (cancel) begin
        switch_state_q <= SwitchCancelled;
      end else if (switch_state_q != SwitchIdle && !switch_req_i.arm) begin
        switch_state_q <= SwitchIdle;
      end
      if (out_valid_o && out_ready_i && out_o.kind == ItemToken) begin
        token_pending_q <= 1'b0;
      end
    end
  end

  assign switch_ack_o   = ack_q;
  assign active_epoch_o = epoch_q;
  assign active_table_o = table_q;

  // Every loaded item holds a credit until it leaves the staging fifo, so the fifo never overflows
  // and the pipeline behind the epoch stage never stalls.
  always_comb begin
    outstanding_d = outstanding_q;
    if (load) begin
      outstanding_d = outstanding_d + 1'b1;
    end
    if (staged_valid && staged_ready) begin
      outstanding_d = outstanding_d - 1'b1;
    end
    if (slot6_q.valid && !exit_keep) begin
      outstanding_d = outstanding_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      credit_q <= 1'b1;
    end else begin
      outstanding_q <= outstanding_d;
      credit_q <= outstanding_d < CreditW'(Credits);
    end
  end

  // stage 1: epoch and bank, table read issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot1_q <= '0;
    end else begin
      slot1_q.valid <= load;
      slot1_q.kind <= fire ? ItemToken : ItemSingle;
      slot1_q.epoch <= epoch_q;
      slot1_q.bank <= table_q;
      slot1_q.time_value <= fire ? cut_time : head.raw_time;
      slot1_q.crystal <= fire ? '0 : head.crystal;
      slot1_q.energy <= fire ? '0 : head.energy;
      slot1_q.pileup <= !fire && head.pileup;
      slot1_q.flags <= fire ? switch_req_i.flags : '0;
      slot1_q.late <= fire && late_condition;
      slot1_q.wmark.valid <= bound_valid;
      slot1_q.wmark.value <= fire ? cut_time : bound;
    end
  end

  // table banks, the pipeline first, then a table read, then the held write
  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign pipe_request[b] = slot1_q.valid && slot1_q.kind == ItemSingle && slot1_q.bank == b;
    assign table_read[b] = table_request_i && !table_write_i && table_bank_i == b;
    assign drain[b] = held_q.valid && held_q.bank == b && !pipe_request[b] && !table_read[b];
    assign table_hit[b] = table_read[b] || drain[b];
    assign ram_request[b] = pipe_request[b] || table_hit[b];
    assign ram_write[b] = drain[b];
    always_comb begin
      if (pipe_request[b]) begin
        ram_addr[b] = slot1_q.crystal[TableAddrW-1:0];
      end else if (table_read[b]) begin
        ram_addr[b] = table_addr_i[TableAddrW-1:0];
      end else begin
        ram_addr[b] = held_q.addr;
      end
    end

    fc_ram_1rw #(
        .Depth(TableDepth),
        .Width($bits(cal_entry_t))
    ) u_table (
        .clk_i       (clk_i),
        .request_i   (ram_request[b]),
        .write_i     (ram_write[b]),
        .addr_i      (ram_addr[b]),
        .write_data_i(held_q.data),
        .read_data_o (ram_read_data[b])
    );

    `FC_ASSERT(table_access_kept, !(pipe_request[b] && table_hit[b]))
  end

  // held write, read back through a bypass until it reaches its bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (table_request_i && table_write_i) begin
      held_q.valid <= 1'b1;
      held_q.bank  <= table_bank_i;
      held_q.addr  <= table_addr_i[TableAddrW-1:0];
      held_q.data  <= table_data_i;
    end else if (drain != '0) begin
      held_q.valid <= 1'b0;
    end
  end

  assign pipe_bypass = held_q.valid && held_q.bank == slot1_q.bank &&
      held_q.addr == slot1_q.crystal[TableAddrW-1:0];
  assign table_bypass = held_q.valid && held_q.bank == table_bank_i &&
      held_q.addr == table_addr_i[TableAddrW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_bypass_q  <= 1'b0;
      table_bypass_q <= 1'b0;
    end else begin
      pipe_bypass_q  <= pipe_bypass;
      table_bypass_q <= table_bypass;
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_bypass_data_q  <= held_q.data;
    table_bypass_data_q <= held_q.data;
  end

  // table port answers two cycles after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_read_q <= 1'b0;
      table_read_bank_q <= 1'b0;
      table_valid_q <= 1'b0;
    end else begin
      table_read_q <= table_request_i && !table_write_i;
      table_read_bank_q <= table_bank_i;
      table_valid_q <= table_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_read_q) begin
      table_data_q <= table_bypass_q ? table_bypass_data_q : ram_read_data[table_read_bank_q];
    end
  end

  assign table_valid_o = table_valid_q;
  assign table_data_o  = table_data_q;

  // stages 2 and 3: table read, entry registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot2_q <= '0;
      slot3_q <= '0;
    end else begin
      slot2_q <= slot1_q;
      slot3_q <= slot2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    entry3_q <= pipe_bypass_q ? pipe_bypass_data_q : ram_read_data[slot2_q.bank];
  end

  // stage 4: calibrated time, partial products
  assign time_addend = (slot3_q.kind == ItemToken) ? -time_t'(CalSlack) :
      time_t'(signed'(entry3_q.time_offset));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot4_q <= '0;
    end else begin
      slot4_q <= slot3_q;
      slot4_q.time_value <= slot3_q.time_value + time_addend;
    end
  end

  always_ff @(posedge clk_i) begin
    partial_low_q <= entry3_q.energy_gain * slot3_q.energy[EnergyW/2-1:0];
    partial_high_q <= entry3_q.energy_gain * slot3_q.energy[EnergyW-1:EnergyW/2];
    offset4_q <= entry3_q.energy_offset;
    window4_q.dead <= entry3_q.dead;
    window4_q.upper <= entry3_q.energy_upper;
    window4_q.lower <= entry3_q.energy_lower;
  end

  // stage 5: product
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot5_q <= '0;
    end else begin
      slot5_q <= slot4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= {partial_high_q, (EnergyW / 2)'(0)} + ProductW'(partial_low_q);
    offset5_q <= offset4_q;
    window5_q <= window4_q;
  end

  // stage 6: energy offset and clamp
  assign energy_sum = signed'({2'b00, product_q[ProductW-1:GainFrac]}) + SumW'(offset5_q);

  always_comb begin
    if (energy_sum < 0) begin
      energy_clamped = '0;
    end else if (energy_sum > SumW'((1 << EnergyW) - 1)) begin
      energy_clamped = '1;
    end else begin
      energy_clamped = energy_sum[EnergyW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot6_q <= '0;
    end else begin
      slot6_q <= slot5_q;
      slot6_q.energy <= energy_clamped;
    end
  end

  always_ff @(posedge clk_i) begin
    window6_q <= window5_q;
  end

  // drops, in order of precedence
  assign exit_single = slot6_q.valid && slot6_q.kind == ItemSingle;
  assign drop_dead = exit_single && window6_q.dead;
  assign drop_pileup = exit_single && !window6_q.dead && slot6_q.pileup &&
      bank_i[slot6_q.epoch].pileup_reject;
  assign drop_window = exit_single && !window6_q.dead && !drop_pileup &&
      (slot6_q.energy < window6_q.lower || slot6_q.energy > window6_q.upper);
  assign exit_keep = slot6_q.valid && !drop_dead && !drop_pileup && !drop_window;

  assign staged_in.item.kind = slot6_q.kind;
  assign staged_in.item.epoch = slot6_q.epoch;
  assign staged_in.item.cal_time = slot6_q.time_value;
  assign staged_in.item.crystal = slot6_q.crystal;
  assign staged_in.item.energy = slot6_q.energy;
  assign staged_in.item.flags = slot6_q.flags;
  assign staged_in.item.late = slot6_q.late;
  assign staged_in.wmark = slot6_q.wmark;

  fc_fifo #(
      .T    (staged_t),
      .Depth(Credits)
  ) u_staging (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (exit_keep),
      .in_ready_o (staged_in_ready),
      .in_data_i  (staged_in),
      .out_valid_o(staged_valid),
      .out_ready_i(staged_ready),
      .out_data_o (staged_out),
      .count_o    (staged_count)
  );

  // raw watermark behind the pipeline
  assign raw_candidate = staged_valid ? staged_out.wmark : slot6_q.wmark;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_wmark_q <= '0;
    end else if (raw_candidate.valid && (!raw_wmark_q.valid || !time_before(
            raw_candidate.value, raw_wmark_q.value
        ))) begin
      raw_wmark_q <= raw_candidate;
    end
  end

  fc_reorder #(
      .Entries(16)
  ) u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (staged_valid),
      .in_i       (staged_out.item),
      .in_ready_o (staged_ready),
      .raw_wmark_i(raw_wmark_q),
      .out_valid_o(out_valid_o),
      .out_o      (reorder_out),
      .out_ready_i(out_ready_i),
      .out_wmark_o(out_wmark_o),
      .drop_o     (reorder_drop)
  );

  // token leaves with its cut time
  always_comb begin
    out_o = reorder_out;
    if (reorder_out.kind == ItemToken) begin
      out_o.cal_time = token_cut_q;
    end
  end

  // counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_merged_q <= 1'b0;
      count_dead_q <= 1'b0;
      count_pileup_q <= 1'b0;
      count_window_q <= 1'b0;
      count_reorder_q <= 1'b0;
    end else begin
      count_merged_q <= in_valid_i && in_ready_o;
      count_dead_q <= drop_dead;
      count_pileup_q <= drop_pileup;
      count_window_q <= drop_window;
      count_reorder_q <= reorder_drop;
    end
  end

  assign count_merged_o = count_step_t'(count_merged_q);
  assign count_dead_o = count_step_t'(count_dead_q);
  assign count_pileup_o = count_step_t'(count_pileup_q);
  assign count_window_o = count_step_t'(count_window_q);
  assign count_reorder_o = count_step_t'(count_reorder_q);

  // the product fraction is dropped
  assign unused_inputs = ^{table_addr_i, slot6_q.bank, entry3_q.reserved, product_q[GainFrac-1:0]};

  `FC_ASSERT_HANDSHAKE(calib_in, in_valid_i, in_ready_o, in_i)
  `FC_ASSERT_HANDSHAKE(calib_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(calib_credit_bound, outstanding_q <= CreditW'(Credits))
  `FC_ASSERT(calib_staging_in_credit, staged_count <= outstanding_q)
  `FC_ASSERT(calib_staging_room, exit_keep |-> staged_in_ready)
  `FC_ASSERT(calib_one_token, fire |-> !token_pending_q)
  `FC_ASSERT(calib_token_first,
             out_valid_o && out_o.kind == ItemSingle && token_pending_q |-> out_o.epoch != epoch_q)
  `FC_ASSERT(calib_ack_pulse, switch_ack_o.fired |=> !switch_ack_o.fired)
  `FC_ASSERT(calib_cancel_pulse, switch_ack_o.cancelled |=> !switch_ack_o.cancelled)
  `FC_ASSERT(calib_cancel_or_fire, !(switch_ack_o.fired && switch_ack_o.cancelled))
  `FC_ASSERT(calib_cancel_keeps_epoch, cancel |=> $stable(epoch_q) && $stable(table_q)
                                       && !token_pending_q)
  `FC_ASSERT(calib_arm_finds_idle, $rose(switch_req_i.arm) |-> switch_state_q == SwitchIdle)
  `FC_ASSERT(table_held_free, table_request_i && table_write_i |-> !held_stays)
  `FC_ASSERT(table_notice_first, table_request_i |-> $past(table_notice_i.valid) && $past
                                 (table_notice_i.bank) == table_bank_i)

  `FC_COVER(cov_switch_cancel_firing, switch_req_i.cancel && fire)
  `FC_COVER(cov_table_yield, table_yield && head_valid && credit_q)
  `FC_COVER(cov_table_held_wait, held_stays && pipe_request[held_q.bank])
  `FC_COVER(cov_table_pipe_bypass, pipe_bypass && pipe_request[slot1_q.bank])
  `FC_COVER(cov_table_read_bypass, table_bypass && table_request_i && !table_write_i)
  `FC_COVER(cov_table_active_write, table_request_i && table_write_i && table_bank_i == table_q)

endmodule
