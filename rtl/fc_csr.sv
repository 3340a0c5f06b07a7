module fc_csr
  import fc_pkg::*;
#(
    parameter int unsigned NumLinks = 32,
    parameter bit HistEn = 1'b1,
    parameter bit DelayedEn = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // apb4 subordinate
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // address bits 1:0 are ignored
    input  logic [  ApbAddrW-1:0] paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection attributes are ignored
    input  logic [           2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  pready_o,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pslverr_o,

    // settings
    output global_cfg_t       global_cfg_o,
    output calib_bank_t [1:0] calib_bank_o,
    output coinc_bank_t [1:0] coinc_bank_o,
    output lor_bank_t   [1:0] lor_bank_o,
    output hist_bank_t  [1:0] hist_bank_o,

    // fov and span tables
    output table_bus_t                table_bus_o,
    output bank_copy_t                table_copy_o,
    input  logic       [ApbDataW-1:0] fov_read_i,
    input  logic       [ApbDataW-1:0] span_read_i,

    // epoch switch
    output switch_req_t                  switch_req_o,
    input  switch_ack_t                  switch_ack_i,
    output logic        [SwitchNumW-1:0] switch_number_o,
    input  logic                         active_epoch_i,
    input  logic                         active_table_i,
    input  logic                         list_released_i,
    input  logic                         hist_released_i,
    input  logic                         frame_done_i,

    // calibration table access
    output table_notice_t table_notice_o,
    output logic          table_request_o,
    output logic          table_write_o,
    output logic          table_bank_o,
    output crystal_t      table_addr_o,
    output cal_entry_t    table_data_o,
    input  logic          table_valid_i,
    input  cal_entry_t    table_data_i,

    // counters, errors and interrupt sources
    input link_stat_t  [NumLinks-1:0] link_stat_i,
    input unit_count_t                unit_count_i,
    input logic        [   StatW-1:0] hist_lost_i,
    input axi_error_t                 list_error_i,
    input axi_error_t                 hist_error_i,
    input logic                       ring_level_irq_i,
    input logic                       ring_full_irq_i,
    input logic                       marker_lost_irq_i,
    input logic                       ring_write_lap_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // the ring offset never reaches bit 31
    input logic        [        31:0] ring_write_offset_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic irq_o
);

  `include "fc_assert.svh"

  typedef logic [ApbDataW-1:0] word_t;

  localparam int unsigned BankIndexW = 8;
  localparam int unsigned TableIndexW = CrystalW;
  localparam word_t IdValue = 32'h4643_0101;
  localparam logic [SkewW-1:0] SkewReset = SkewW'(DefaultSkew);
  localparam logic [FlushW-1:0] FlushReset = FlushW'(64);
  localparam logic [AgeW-1:0] AgeReset = AgeW'(43);
  localparam int unsigned TableLastIndex = NumLinks * CrystalsPerLink - 1;

  typedef enum logic [5:0] {
    RegUnmapped,
    RegId,
    RegBuild,
    RegLinkEnable,
    RegSkew,
    RegFlush,
    RegHistAge,
    RegStatus,
    RegSwitchTimeLo,
    RegSwitchTimeHi,
    RegSwitchNumber,
    RegSwitchArm,
    RegSwitchCancel,
    RegCutTimeLo,
    RegCutTimeHi,
    RegRingBaseLo,
    RegRingBaseHi,
    RegRingSize,
    RegRingWrite,
    RegRingRead,
    RegRingLevel,
    RegTableAddr,
    RegTableDataLo,
    RegTableDataHi,
    RegIrqStatus,
    RegIrqEnable,
    RegIrqRaw,
    RegErrorAddrLo,
    RegErrorAddrHi,
    RegErrorInfo,
    RegSnapshot,
    RegCounter,
    RegShadowBank,
    RegActiveBank
  } reg_e;

  function automatic reg_e global_reg(input logic [7:0] offset);
    unique case (offset)
      8'h00:   return RegId;
      8'h04:   return RegBuild;
      8'h08:   return RegLinkEnable;
      8'h0C:   return RegSkew;
      8'h10:   return RegFlush;
      8'h14:   return RegHistAge;
      8'h18:   return RegStatus;
      8'h20:   return RegSwitchTimeLo;
      8'h24:   return RegSwitchTimeHi;
      8'h28:   return RegSwitchNumber;
      8'h2C:   return RegSwitchArm;
      8'h30:   return RegCutTimeLo;
      8'h34:   return RegCutTimeHi;
      8'h3C:   return RegSwitchCancel;
      8'h40:   return RegRingBaseLo;
      8'h44:   return RegRingBaseHi;
      8'h48:   return RegRingSize;
      8'h4C:   return RegRingWrite;
      8'h50:   return RegRingRead;
      8'h54:   return RegRingLevel;
      8'h60:   return RegTableAddr;
      8'h64:   return RegTableDataLo;
      8'h68:   return RegTableDataHi;
      8'h80:   return RegIrqStatus;
      8'h84:   return RegIrqEnable;
      8'h88:   return RegIrqRaw;
      8'h90:   return RegErrorAddrLo;
      8'h94:   return RegErrorAddrHi;
      8'h98:   return RegErrorInfo;
      8'hFC:   return RegSnapshot;
      default: return RegUnmapped;
    endcase
  endfunction

  function automatic logic read_only(input reg_e register);
    unique case (register)
      RegId, RegBuild, RegStatus, RegCutTimeLo, RegCutTimeHi, RegRingWrite, RegIrqRaw,
          RegErrorAddrLo, RegErrorAddrHi, RegErrorInfo, RegCounter:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // registers
  logic       [   NumLinks-1:0]            link_enable_q;
  logic       [      SkewW-1:0]            skew_q;
  logic       [     FlushW-1:0]            flush_q;
  logic       [       AgeW-1:0]            age_q;
  time_t                                   switch_time_q;
  logic       [ SwitchNumW-1:0]            switch_number_q;
  logic       [      AddrW-1:5]            ring_base_q;
  logic       [           30:5]            ring_size_q;
  logic                                    ring_read_lap_q;
  logic       [           30:3]            ring_read_offset_q;
  logic       [           30:3]            ring_level_q;
  logic                                    table_select_q;
  logic       [TableIndexW-1:0]            table_index_q;
  word_t                                   table_lo_q;
  word_t                                   table_hi_q;
  logic       [    NumIrqs-1:0]            irq_enable_q;
  logic       [    NumIrqs-1:0]            irq_raw;
  /* verilator lint_off UNUSEDSIGNAL */
  // the valid bit of the last error is not shown
  axi_error_t                              last_error;
  /* verilator lint_on UNUSEDSIGNAL */

  // switch state
  logic                                    armed;
  logic                                    busy;
  logic                                    late;
  time_t                                   cut_time;
  logic                                    new_epoch;
  logic                                    switch_done;
  logic                                    late_fire;
  logic                                    cancel_answer;
  logic                                    cancel_refused;

  // table port
  logic                                    table_pending;

  // snapshots
  logic       [NumCounters-1:0][StatW-1:0] count_snap;
  logic       [   NumLinks-1:0][StatW-1:0] singles_snap;
  logic       [   NumLinks-1:0][StatW-1:0] loss_snap;
  logic                                    link_error;

  // bank window
  word_t                                   bank_read_data;
  logic                                    bank_read_mapped;
  logic                                    bank_read_select;
  logic                                    bank_write;
  logic                                    bank_write_select;
  logic                                    bank_copy;

  // address decode, taken in every selected cycle so that the access phase uses registers
  reg_e                                    decode_reg;
  logic       [ BankIndexW-1:0]            decode_index;
  word_t                                   decode_data;
  logic                                    decode_valid_q;
  reg_e                                    reg_q;
  logic       [ BankIndexW-1:0]            index_q;
  logic                                    write_q;
  word_t                                   read_data_q;

  assign bank_read_select = paddr_i[13] ? active_epoch_i : !active_epoch_i;

  always_comb begin
    decode_reg   = RegUnmapped;
    decode_index = paddr_i[9:2];
    if (paddr_i[11:10] == 2'b00) begin
      unique case (paddr_i[15:12])
        4'h0: begin
          unique case (paddr_i[9:8])
            2'b00: decode_reg = global_reg({paddr_i[7:2], 2'b00});
            2'b01: begin
              if (paddr_i[7:2] < 6'(NumCounters)) begin
                decode_reg = RegCounter;
              end
            end
            default: begin
              if (32'(paddr_i[7:2]) < NumLinks) begin
                decode_reg = RegCounter;
              end
            end
          endcase
        end
        4'h1: decode_reg = bank_read_mapped ? RegShadowBank : RegUnmapped;
        4'h2: decode_reg = bank_read_mapped ? RegActiveBank : RegUnmapped;
        default: decode_reg = RegUnmapped;
      endcase
    end
  end

  // read data
  word_t counter_word;

  always_comb begin
    unique case (paddr_i[9:8])
      2'b01:   counter_word = count_snap[paddr_i[6:2]];
      2'b10:   counter_word = singles_snap[paddr_i[6:2]];
      default: counter_word = loss_snap[paddr_i[6:2]];
    endcase
  end

  always_comb begin
    decode_data = '0;
    unique case (decode_reg)
      RegId: decode_data = IdValue;
      RegBuild: decode_data = {22'b0, DelayedEn, HistEn, 8'(NumLinks)};
      RegLinkEnable: decode_data = 32'(link_enable_q);
      RegSkew: decode_data = 32'(skew_q);
      RegFlush: decode_data = 32'(flush_q);
      RegHistAge: decode_data = 32'(age_q);
      RegStatus: decode_data = {27'b0, late, busy, armed, active_table_i, active_epoch_i};
      RegSwitchTimeLo: decode_data = switch_time_q[31:0];
      RegSwitchTimeHi: decode_data = 32'(switch_time_q[TimeW-1:32]);
      RegSwitchNumber: decode_data = 32'(switch_number_q);
      RegCutTimeLo: decode_data = cut_time[31:0];
      RegCutTimeHi: decode_data = 32'(cut_time[TimeW-1:32]);
      RegRingBaseLo: decode_data = {ring_base_q[31:5], 5'b0};
      RegRingBaseHi: decode_data = 32'(ring_base_q[AddrW-1:32]);
      RegRingSize: decode_data = {1'b0, ring_size_q, 5'b0};
      RegRingWrite: decode_data = {ring_write_lap_i, ring_write_offset_i[30:0]};
      RegRingRead: decode_data = {ring_read_lap_q, ring_read_offset_q, 3'b0};
      RegRingLevel: decode_data = {1'b0, ring_level_q, 3'b0};
      RegTableAddr: decode_data = {16'b0, table_select_q, table_index_q};
      RegTableDataLo: decode_data = table_lo_q;
      RegTableDataHi: decode_data = table_hi_q;
      RegIrqStatus: decode_data = 32'(irq_raw & irq_enable_q);
      RegIrqEnable: decode_data = 32'(irq_enable_q);
      RegIrqRaw: decode_data = 32'(irq_raw);
      RegErrorAddrLo: decode_data = last_error.addr[31:0];
      RegErrorAddrHi: decode_data = 32'(last_error.addr[AddrW-1:32]);
      RegErrorInfo:
      decode_data = {19'b0, last_error.read, 2'b0, last_error.resp, 2'b0, last_error.id};
      RegCounter: decode_data = counter_word;
      RegShadowBank, RegActiveBank: decode_data = bank_read_data;
      default: decode_data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      reg_q <= RegUnmapped;
      index_q <= '0;
      write_q <= 1'b0;
      read_data_q <= '0;
    end else begin
      decode_valid_q <= psel_i;
      if (psel_i) begin
        reg_q <= decode_reg;
        index_q <= decode_index;
        write_q <= pwrite_i;
        read_data_q <= decode_data;
      end
    end
  end

  // refusals
  logic links_on;
  logic table_in_range;
  logic table_refused;
  logic refused;

  assign links_on = link_enable_q != '0;
  assign table_in_range = 32'(table_index_q) <= TableLastIndex;
  assign table_refused = !table_in_range || busy;

  always_comb begin
    unique case (reg_q)
      RegUnmapped: refused = 1'b1;
      RegSwitchArm, RegShadowBank: refused = write_q && busy;
      RegSwitchCancel: refused = write_q && cancel_refused;
      RegActiveBank: refused = write_q && (busy || links_on);
      RegTableDataLo: refused = table_refused && !table_pending;
      RegTableDataHi: refused = table_refused;
      default: refused = write_q && read_only(reg_q);
    endcase
  end

  // access phase
  logic table_read;
  logic table_wait;
  logic table_done;
  logic cancel_wait;
  logic access;
  logic commit;
  logic commit_write;
  logic commit_read;

  assign table_read = reg_q == RegTableDataLo && !write_q && !refused;
  assign table_wait = table_read && !table_done;

  assign cancel_wait = write_q && reg_q == RegSwitchCancel && !cancel_answer;
  assign pready_o = decode_valid_q && !table_wait && !cancel_wait;
  assign pslverr_o = decode_valid_q && refused;
  assign prdata_o = table_read ? table_data_i[31:0] : read_data_q;

  assign access = psel_i && penable_i;
  assign commit = access && pready_o && !refused;
  assign commit_write = commit && write_q;
  assign commit_read = commit && !write_q;

  function automatic logic writes(input logic enable, input reg_e selected, input reg_e register);
    return enable && selected == register;
  endfunction

  // registers change only through apb, so the word read in the setup phase is current
  word_t written;

  assign written = strobe_merge(read_data_q, pwdata_i, pstrb_i);

  // table port
  logic setup_read;
  logic access_read;
  logic issue_write;

  assign setup_read = psel_i && !penable_i && !pwrite_i && decode_reg == RegTableDataLo &&
      !table_refused;
  assign access_read = access && table_read;
  assign issue_write = writes(commit_write, reg_q, RegTableDataHi);

  fc_csr_table u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .setup_read_i   (setup_read),
      .access_read_i  (access_read),
      .write_i        (issue_write),
      .select_active_i(table_select_q),
      .index_i        (table_index_q),
      .data_i         ({written, table_lo_q}),
      .active_table_i (active_table_i),
      .pending_o      (table_pending),
      .done_o         (table_done),
      .notice_o       (table_notice_o),
      .request_o      (table_request_o),
      .write_o        (table_write_o),
      .bank_o         (table_bank_o),
      .addr_o         (table_addr_o),
      .data_o         (table_data_o),
      .valid_i        (table_valid_i)
  );

  // epoch switch
  logic          arm;
  logic          cancel_access;
  switch_flags_t arm_flags;

  assign arm = writes(commit_write, reg_q, RegSwitchArm);
  assign cancel_access = access && write_q && reg_q == RegSwitchCancel;
  assign arm_flags.table_swap = pstrb_i[0] && pwdata_i[0];
  assign arm_flags.new_frame = pstrb_i[0] && pwdata_i[1];
  assign arm_flags.gate = pstrb_i[0] && pwdata_i[2];

  fc_csr_switch u_switch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .arm_i           (arm),
      .flags_i         (arm_flags),
      .switch_time_i   (switch_time_q),
      .number_i        (switch_number_q),
      .cancel_access_i (cancel_access),
      .cancel_answer_o (cancel_answer),
      .cancel_refused_o(cancel_refused),
      .switch_req_o    (switch_req_o),
      .switch_ack_i    (switch_ack_i),
      .switch_number_o (switch_number_o),
      .list_released_i (list_released_i),
      .hist_released_i (hist_released_i),
      .armed_o         (armed),
      .busy_o          (busy),
      .late_o          (late),
      .cut_time_o      (cut_time),
      .new_epoch_o     (new_epoch),
      .done_o          (switch_done),
      .late_fire_o     (late_fire)
  );

  // per-epoch banks
  assign bank_write = commit_write && (reg_q == RegShadowBank || reg_q == RegActiveBank);
  assign bank_write_select = (reg_q == RegActiveBank) ? active_epoch_i : !active_epoch_i;
  assign bank_copy = switch_done;

  fc_csr_banks u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (bank_write),
      .write_bank_i (bank_write_select),
      .write_index_i(index_q),
      .write_data_i (pwdata_i),
      .write_strb_i (pstrb_i),
      .copy_i       (bank_copy),
      .copy_from_i  (new_epoch),
      .read_bank_i  (bank_read_select),
      .read_index_i (decode_index),
      .read_data_o  (bank_read_data),
      .read_mapped_o(bank_read_mapped),
      .calib_bank_o (calib_bank_o),
      .coinc_bank_o (coinc_bank_o),
      .lor_bank_o   (lor_bank_o),
      .hist_bank_o  (hist_bank_o),
      .table_bus_o  (table_bus_o),
      .table_copy_o (table_copy_o),
      .fov_read_i   (fov_read_i),
      .span_read_i  (span_read_i)
  );

  // counters
  logic snapshot;

  assign snapshot = writes(commit_write, reg_q, RegSnapshot);

  fc_csr_counters #(
      .NumLinks(NumLinks)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_stat_i   (link_stat_i),
      .unit_count_i  (unit_count_i),
      .hist_lost_i   (hist_lost_i),
      .list_error_i  (list_error_i.valid),
      .hist_error_i  (hist_error_i.valid),
      .snapshot_i    (snapshot),
      .count_o       (count_snap),
      .link_singles_o(singles_snap),
      .link_loss_o   (loss_snap),
      .link_error_o  (link_error)
  );

  // plain registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_enable_q <= '0;
      skew_q <= SkewReset;
      flush_q <= FlushReset;
      age_q <= AgeReset;
      switch_time_q <= '0;
      switch_number_q <= '0;
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_read_lap_q <= 1'b0;
      ring_read_offset_q <= '0;
      ring_level_q <= '0;
      table_select_q <= 1'b0;
      table_index_q <= '0;
      table_lo_q <= '0;
      table_hi_q <= '0;
      irq_enable_q <= '0;
    end else if (commit_write) begin
      unique case (reg_q)
        RegLinkEnable: link_enable_q <= written[NumLinks-1:0];
        RegSkew: skew_q <= written[SkewW-1:0];
        RegFlush: flush_q <= written[FlushW-1:0];
        RegHistAge: age_q <= written[AgeW-1:0];
        RegSwitchTimeLo: switch_time_q[31:0] <= written;
        RegSwitchTimeHi: switch_time_q[TimeW-1:32] <= written[TimeW-33:0];
        RegSwitchNumber: switch_number_q <= written[SwitchNumW-1:0];
        RegRingBaseLo: ring_base_q[31:5] <= written[31:5];
        RegRingBaseHi: ring_base_q[AddrW-1:32] <= written[AddrW-33:0];

        // a new ring size restarts the ring from its base
        RegRingSize: begin
          ring_size_q <= written[30:5];
          ring_read_lap_q <= 1'b0;
          ring_read_offset_q <= '0;
        end
        RegRingRead: begin
          ring_read_lap_q <= written[31];
          ring_read_offset_q <= written[30:3];
        end
        RegRingLevel: ring_level_q <= written[30:3];
        RegTableAddr: {table_select_q, table_index_q} <= written[TableIndexW:0];
        RegTableDataLo: table_lo_q <= written;
        RegTableDataHi: begin
          table_hi_q <= written;
          table_index_q <= table_index_q + 1'b1;
        end
        RegIrqEnable: irq_enable_q <= written[NumIrqs-1:0];
        default: ;
      endcase
    end else begin
      if (table_done) begin
        table_lo_q <= table_data_i[31:0];
        table_hi_q <= table_data_i[63:32];
      end
      if (writes(commit_read, reg_q, RegTableDataHi)) begin
        table_index_q <= table_index_q + 1'b1;
      end
    end
  end

  // interrupts and the last axi error
  logic [NumIrqs-1:0] irq_clear;

  always_comb begin
    irq_clear = '0;
    if (writes(commit_write, reg_q, RegIrqStatus)) begin
      irq_clear = pstrb_i[0] ? pwdata_i[NumIrqs-1:0] : '0;
    end
  end

  fc_csr_irq u_irq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .switch_done_i(switch_done),
      .frame_done_i (frame_done_i),
      .late_arm_i   (late_fire),
      .ring_level_i (ring_level_irq_i),
      .ring_full_i  (ring_full_irq_i),
      .marker_lost_i(marker_lost_irq_i),
      .link_error_i (link_error),
      .list_error_i (list_error_i),
      .hist_error_i (hist_error_i),
      .clear_i      (irq_clear),
      .enable_i     (irq_enable_q),
      .raw_o        (irq_raw),
      .error_o      (last_error),
      .irq_o        (irq_o)
  );

  // settings out
  always_comb begin
    global_cfg_o = '0;
    global_cfg_o.link_enable = MaxLinks'(link_enable_q);
    global_cfg_o.skew = skew_q;
    global_cfg_o.flush_cycles = (flush_q == '0) ? FlushW'(1) : flush_q;
    global_cfg_o.hist_age_cycles = (age_q == '0) ? AgeW'(1) : age_q;
    global_cfg_o.ring_base = {ring_base_q, 5'b0};
    global_cfg_o.ring_size = {1'b0, ring_size_q, 5'b0};
    global_cfg_o.ring_read_lap = ring_read_lap_q;
    global_cfg_o.ring_read_offset = {1'b0, ring_read_offset_q, 3'b0};
    global_cfg_o.ring_threshold = {1'b0, ring_level_q, 3'b0};
  end

  // apb protocol
  `FC_ASSERT(apb_enable_selected, penable_i |-> psel_i)
  `FC_ASSERT(apb_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `FC_ASSERT(apb_setup_stable, psel_i && !penable_i |=> $stable(paddr_i) && $stable(pwrite_i)
                               && $stable(pwdata_i))
  `FC_ASSERT(apb_access_held, access && !pready_o |=> access && $stable(paddr_i) && $stable
                              (pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `FC_ASSERT_KNOWN(apb_pready, pready_o)
  `FC_ASSERT_KNOWN(apb_pslverr, pslverr_o)

`ifndef SYNTHESIS
  pready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o)
  else $error("%m: pready high in reset");
`endif

endmodule
