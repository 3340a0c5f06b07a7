module tb_coinc
  import fc_pkg::*;
#(
    parameter bit DelayedEn = 1'b1
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       in_valid_i,
    input  logic                                       in_token_i,
    input  logic                                       in_epoch_i,
    input  logic [     TimeW-1:0]                      in_time_i,
    input  logic [  CrystalW-1:0]                      in_crystal_i,
    input  logic [   EnergyW-1:0]                      in_energy_i,
    input  logic [           2:0]                      in_flags_i,
    input  logic                                       in_late_i,
    output logic                                       in_ready_o,
    input  logic                                       wmark_valid_i,
    input  logic [     TimeW-1:0]                      wmark_time_i,
    input  logic [           1:0][        WindowW-1:0] window_i,
    input  logic [           1:0][         DelayW-1:0] delay_i,
    input  logic [           1:0][                1:0] policy_i,
    input  logic [           1:0][Modules*Modules-1:0] fov_i,
    input  logic                                       arm_i,
    input  logic                                       active_epoch_i,
    output logic                                       out_valid_o,
    input  logic                                       out_ready_i,
    output logic                                       out_token_o,
    output logic                                       out_epoch_o,
    output logic                                       out_delayed_o,
    output logic [  CrystalW-1:0]                      out_crystal_a_o,
    output logic [  CrystalW-1:0]                      out_crystal_b_o,
    output logic [       DtW-1:0]                      out_dt_o,
    output logic [     TimeW-1:0]                      out_time_o,
    output logic [           2:0]                      out_flags_o,
    output logic                                       out_late_o,
    output logic [CountStepW-1:0]                      count_prompt_over_o,
    output logic [CountStepW-1:0]                      count_delayed_over_o,
    output logic [CountStepW-1:0]                      count_history_lost_o,
    output logic [CountStepW-1:0]                      count_fov_reject_o,
    output logic                                       backlog_o,
    output logic                                       fov_loaded_o
);

  cal_item_t         item;
  wmark_t            wmark;
  coinc_bank_t [1:0] bank;
  switch_req_t       switch_req;
  event_t            out_event;
  table_bus_t        table_bus;
  logic              dut_ready;

  // FOV rows are written over the table bus in turn, one a cycle, so that a change of fov_i
  // reaches the table within 64 cycles. Input is held off until every row is in after a reset.
  logic        [5:0] fov_row_q;
  logic              fov_loaded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fov_row_q <= '0;
      fov_loaded_q <= 1'b0;
    end else begin
      fov_row_q <= fov_row_q + 1'b1;
      if (fov_row_q == '1) begin
        fov_loaded_q <= 1'b1;
      end
    end
  end

  always_comb begin
    table_bus = '0;
    table_bus.write = rst_ni;
    table_bus.bank = fov_row_q[5];
    table_bus.target = BankTableFov;
    table_bus.index = TableWordW'(fov_row_q[4:0]);
    table_bus.data = fov_i[fov_row_q[5]][fov_row_q[4:0]*Modules+:Modules];
    table_bus.strb = '1;
  end

  assign fov_loaded_o = fov_loaded_q;

  always_comb begin
    item = '0;
    item.kind = in_token_i ? ItemToken : ItemSingle;
    item.epoch = in_epoch_i;
    item.cal_time = in_time_i;
    item.crystal = in_crystal_i;
    item.energy = in_energy_i;
    item.flags = in_flags_i;
    item.late = in_late_i;
    wmark.valid = wmark_valid_i;
    wmark.value = wmark_time_i;
    bank = '0;
    for (int e = 0; e < 2; e++) begin
      bank[e].window = window_i[e];
      bank[e].delay = delay_i[e];
      bank[e].policy = policy_e'(policy_i[e]);
    end
    switch_req = '0;
    switch_req.arm = arm_i;
  end

  fc_coinc #(
      .DelayedEn(DelayedEn)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .in_valid_i          (in_valid_i && fov_loaded_q),
      .in_i                (item),
      .in_ready_o          (dut_ready),
      .in_wmark_i          (wmark),
      .bank_i              (bank),
      .switch_req_i        (switch_req),
      .active_epoch_i      (active_epoch_i),
      .out_valid_o         (out_valid_o),
      .out_o               (out_event),
      .out_ready_i         (out_ready_i),
      .count_prompt_over_o (count_prompt_over_o),
      .count_delayed_over_o(count_delayed_over_o),
      .count_history_lost_o(count_history_lost_o),
      .count_fov_reject_o  (count_fov_reject_o),
      .table_bus_i         (table_bus),
      .table_copy_i        ('0),
      .fov_read_o          ()
  );

  assign in_ready_o = dut_ready && fov_loaded_q;

  assign out_token_o = out_event.kind == ItemToken;
  assign out_epoch_o = out_event.epoch;
  assign out_delayed_o = out_event.delayed;
  assign out_crystal_a_o = out_event.crystal_a;
  assign out_crystal_b_o = out_event.crystal_b;
  assign out_dt_o = out_event.dt;
  assign out_time_o = out_event.open_time;
  assign out_flags_o = out_event.flags;
  assign out_late_o = out_event.late;
  assign backlog_o = u_dut.backlog;

endmodule
