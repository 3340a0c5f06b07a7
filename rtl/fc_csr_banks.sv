module fc_csr_banks
  import fc_pkg::*;
#(
    localparam int unsigned BankIndexW = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // register write
    input logic                  write_i,
    input logic                  write_bank_i,
    input logic [BankIndexW-1:0] write_index_i,
    input logic [  ApbDataW-1:0] write_data_i,
    input logic [ApbDataW/8-1:0] write_strb_i,

    // copy of one bank into the other
    input logic copy_i,
    input logic copy_from_i,

    // register read
    input  logic                  read_bank_i,
    input  logic [BankIndexW-1:0] read_index_i,
    output logic [  ApbDataW-1:0] read_data_o,
    output logic                  read_mapped_o,

    // settings of each unit
    output calib_bank_t [1:0] calib_bank_o,
    output coinc_bank_t [1:0] coinc_bank_o,
    output lor_bank_t   [1:0] lor_bank_o,
    output hist_bank_t  [1:0] hist_bank_o,

    // tables held in the sorter and in the lor unit
    output table_bus_t                table_bus_o,
    output bank_copy_t                table_copy_o,
    input  logic       [ApbDataW-1:0] fov_read_i,
    input  logic       [ApbDataW-1:0] span_read_i
);

  `include "fc_assert.svh"

  typedef logic [ApbDataW-1:0] word_t;

  // word index of each register in a bank window
  localparam logic [BankIndexW-1:0] WindowWord = 8'd0;
  localparam logic [BankIndexW-1:0] DelayWord = 8'd1;
  localparam logic [BankIndexW-1:0] ControlWord = 8'd2;
  localparam logic [BankIndexW-1:0] RadialWord = 8'd3;
  localparam logic [BankIndexW-1:0] TofHalfWord = 8'd4;
  localparam logic [BankIndexW-1:0] TofRecipWord = 8'd5;
  localparam logic [BankIndexW-1:0] TofBinsWord = 8'd6;
  localparam logic [BankIndexW-1:0] PromptBaseLoWord = 8'd8;
  localparam logic [BankIndexW-1:0] PromptBaseHiWord = 8'd9;
  localparam logic [BankIndexW-1:0] DelayedBaseLoWord = 8'd10;
  localparam logic [BankIndexW-1:0] DelayedBaseHiWord = 8'd11;
  localparam logic [BankIndexW-1:0] StridePlaneWord = 8'd12;
  localparam logic [BankIndexW-1:0] StrideViewWord = 8'd13;
  localparam logic [BankIndexW-1:0] StrideRadialWord = 8'd14;
  localparam logic [BankIndexW-1:0] FovWord = 8'd64;
  localparam logic [BankIndexW-1:0] SpanWord = 8'd128;

  // control register bits
  localparam int unsigned PileupBit = 4;
  localparam int unsigned ListPromptBit = 8;
  localparam int unsigned ListDelayedBit = 9;
  localparam int unsigned HistPromptBit = 10;
  localparam int unsigned HistDelayedBit = 11;

  localparam logic [WindowW-1:0] WindowReset = 10'd256;
  localparam logic [DelayW-1:0] DelayReset = 17'd6400;
  localparam logic [RadialHalfW-1:0] RadialReset = 9'd128;

  function automatic bank_cfg_t bank_reset();
    bank_cfg_t bank;
    bank = '0;
    bank.coinc.window = WindowReset;
    bank.coinc.delay = DelayReset;
    bank.coinc.policy = PolicyTakeAll;
    bank.lor.list_prompt_en = 1'b1;
    bank.lor.list_delayed_en = 1'b1;
    bank.lor.radial_half = RadialReset;
    bank.lor.tof_bins = TofBinsW'(1);
    return bank;
  endfunction

  function automatic logic is_fov(input logic [BankIndexW-1:0] index);
    return index >= FovWord && index < FovWord + BankIndexW'(Modules);
  endfunction

  function automatic logic is_span(input logic [BankIndexW-1:0] index);
    return index >= SpanWord && index < SpanWord + BankIndexW'(SpanEntries);
  endfunction

  function automatic logic bank_mapped(input logic [BankIndexW-1:0] index);
    return index <= TofBinsWord || (index >= PromptBaseLoWord && index <= StrideRadialWord) ||
        is_fov(index) || is_span(index);
  endfunction

  function automatic word_t bank_word(input bank_cfg_t bank, input logic [BankIndexW-1:0] index);
    word_t word;
    word = '0;
    unique case (index)
      WindowWord: word[WindowW-1:0] = bank.coinc.window;
      DelayWord: word[DelayW-1:0] = bank.coinc.delay;
      ControlWord: begin
        word[1:0] = bank.coinc.policy;
        word[PileupBit] = bank.calib.pileup_reject;
        word[ListPromptBit] = bank.lor.list_prompt_en;
        word[ListDelayedBit] = bank.lor.list_delayed_en;
        word[HistPromptBit] = bank.lor.hist_prompt_en;
        word[HistDelayedBit] = bank.lor.hist_delayed_en;
      end
      RadialWord: word[RadialHalfW-1:0] = bank.lor.radial_half;
      TofHalfWord: word[TofHalfW-1:0] = bank.lor.tof_half;
      TofRecipWord: word[TofRecipW-1:0] = bank.lor.tof_recip;
      TofBinsWord: word[TofBinsW-1:0] = bank.lor.tof_bins;
      PromptBaseLoWord: word = bank.hist.hist_prompt_base[31:0];
      PromptBaseHiWord: word[AddrW-33:0] = bank.hist.hist_prompt_base[AddrW-1:32];
      DelayedBaseLoWord: word = bank.hist.hist_delayed_base[31:0];
      DelayedBaseHiWord: word[AddrW-33:0] = bank.hist.hist_delayed_base[AddrW-1:32];
      StridePlaneWord: word = bank.hist.stride_plane;
      StrideViewWord: word = bank.hist.stride_view;
      StrideRadialWord: word = bank.hist.stride_radial;
      default: word = '0;
    endcase
    return word;
  endfunction

  bank_cfg_t [1:0] bank_q;

  // copy or register write, each register merging with its own old value
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    bank_cfg_t state_q;
    bank_cfg_t state_d;
    logic      selected;
    word_t     control;

    assign selected = write_i && write_bank_i == 1'(bank);
    assign control  = strobe_merge(bank_word(state_q, ControlWord), write_data_i, write_strb_i);

    always_comb begin
      state_d = state_q;
      if (copy_i) begin
        if (copy_from_i != 1'(bank)) begin
          state_d = bank_q[copy_from_i];
        end
      end else if (selected) begin
        unique case (write_index_i)
          WindowWord:
          state_d.coinc.window =
              WindowW'(strobe_merge(word_t'(state_q.coinc.window), write_data_i, write_strb_i));
          DelayWord:
          state_d.coinc.delay =
              DelayW'(strobe_merge(word_t'(state_q.coinc.delay), write_data_i, write_strb_i));
          ControlWord: begin
            state_d.coinc.policy = policy_e'(control[1:0]);
            state_d.calib.pileup_reject = control[PileupBit];
            state_d.lor.list_prompt_en = control[ListPromptBit];
            state_d.lor.list_delayed_en = control[ListDelayedBit];
            state_d.lor.hist_prompt_en = control[HistPromptBit];
            state_d.lor.hist_delayed_en = control[HistDelayedBit];
          end
          RadialWord:
          state_d.lor.radial_half = RadialHalfW
              '(strobe_merge(word_t'(state_q.lor.radial_half), write_data_i, write_strb_i));
          TofHalfWord:
          state_d.lor.tof_half =
              TofHalfW'(strobe_merge(word_t'(state_q.lor.tof_half), write_data_i, write_strb_i));
          TofRecipWord:
          state_d.lor.tof_recip =
              TofRecipW'(strobe_merge(word_t'(state_q.lor.tof_recip), write_data_i, write_strb_i));
          TofBinsWord:
          state_d.lor.tof_bins =
              TofBinsW'(strobe_merge(word_t'(state_q.lor.tof_bins), write_data_i, write_strb_i));
          PromptBaseLoWord:
          state_d.hist.hist_prompt_base[31:0] =
              strobe_merge(state_q.hist.hist_prompt_base[31:0], write_data_i, write_strb_i);
          PromptBaseHiWord:
          state_d.hist.hist_prompt_base[AddrW-1:32] = (AddrW - 32)
              '(strobe_merge(word_t'(state_q.hist.hist_prompt_base[AddrW-1:32]), write_data_i,
                             write_strb_i));
          DelayedBaseLoWord:
          state_d.hist.hist_delayed_base[31:0] =
              strobe_merge(state_q.hist.hist_delayed_base[31:0], write_data_i, write_strb_i);
          DelayedBaseHiWord:
          state_d.hist.hist_delayed_base[AddrW-1:32] = (AddrW - 32)
              '(strobe_merge(word_t'(state_q.hist.hist_delayed_base[AddrW-1:32]), write_data_i,
                             write_strb_i));
          StridePlaneWord:
          state_d.hist.stride_plane =
              strobe_merge(state_q.hist.stride_plane, write_data_i, write_strb_i);
          StrideViewWord:
          state_d.hist.stride_view =
              strobe_merge(state_q.hist.stride_view, write_data_i, write_strb_i);
          StrideRadialWord:
          state_d.hist.stride_radial =
              strobe_merge(state_q.hist.stride_radial, write_data_i, write_strb_i);
          default: ;
        endcase
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= bank_reset();
      end else begin
        state_q <= state_d;
      end
    end

    assign bank_q[bank] = state_q;
  end

  // table words are read from the unit that holds them, within the same cycle
  always_comb begin
    if (is_fov(read_index_i)) begin
      read_data_o = fov_read_i;
    end else if (is_span(read_index_i)) begin
      read_data_o = span_read_i;
    end else begin
      read_data_o = bank_word(bank_q[read_bank_i], read_index_i);
    end
  end

  assign read_mapped_o = bank_mapped(read_index_i);

  // The bus address is taken from the setup-phase decode. During the access phase of a write it
  // equals the registered write address, because APB holds the address stable.
  always_comb begin
    table_bus_o.write = write_i && (is_fov(write_index_i) || is_span(write_index_i));
    table_bus_o.bank = read_bank_i;
    table_bus_o.target = is_span(read_index_i) ? BankTableSpan : BankTableFov;
    table_bus_o.index = is_span(read_index_i) ? read_index_i[TableWordW-1:0] :
        TableWordW'(read_index_i[4:0]);
    table_bus_o.data = write_data_i;
    table_bus_o.strb = write_strb_i;
  end

  assign table_copy_o.valid  = copy_i;
  assign table_copy_o.source = copy_from_i;

  // unit settings, a bin count of 0 taken as 1
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      calib_bank_o[bank] = bank_q[bank].calib;
      coinc_bank_o[bank] = bank_q[bank].coinc;
      lor_bank_o[bank]   = bank_q[bank].lor;
      hist_bank_o[bank]  = bank_q[bank].hist;
      if (bank_q[bank].lor.tof_bins == '0) begin
        lor_bank_o[bank].tof_bins = TofBinsW'(1);
      end
    end
  end

  `FC_ASSERT(copy_without_write, copy_i |-> !write_i)
  `FC_ASSERT(write_mapped, write_i |-> bank_mapped(write_index_i))
  `FC_ASSERT(table_write_address,
             table_bus_o.write |-> read_index_i == write_index_i && read_bank_i == write_bank_i)

endmodule
