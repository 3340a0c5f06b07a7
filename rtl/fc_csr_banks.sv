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

    output bank_cfg_t [1:0] bank_o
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

  // span register fields
  localparam int unsigned SpanValidBit = 31;
  localparam int unsigned SpanSegmentLsb = 16;

  localparam logic [WindowW-1:0] WindowReset = 10'd256;
  localparam logic [DelayW-1:0] DelayReset = 17'd6400;
  localparam logic [RadialHalfW-1:0] RadialReset = 9'd128;

  function automatic bank_cfg_t bank_reset();
    bank_cfg_t bank;
    bank = '0;
    bank.window = WindowReset;
    bank.delay = DelayReset;
    bank.policy = PolicyTakeAll;
    bank.list_prompt_en = 1'b1;
    bank.list_delayed_en = 1'b1;
    bank.radial_half = RadialReset;
    bank.tof_bins = TofBinsW'(1);
    bank.fov = '1;
    for (int k = 0; k < SpanEntries; k++) begin
      bank.span[k].valid = 1'b1;
    end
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

  function automatic word_t span_word(input span_entry_t entry);
    word_t word;
    word = '0;
    word[SpanValidBit] = entry.valid;
    word[SpanSegmentLsb+:SegmentW] = entry.segment;
    word[PlaneW-1:0] = entry.plane_base;
    return word;
  endfunction

  function automatic word_t bank_word(input bank_cfg_t bank, input logic [BankIndexW-1:0] index);
    word_t word;
    word = '0;
    unique case (index)
      WindowWord: word[WindowW-1:0] = bank.window;
      DelayWord: word[DelayW-1:0] = bank.delay;
      ControlWord: begin
        word[1:0] = bank.policy;
        word[PileupBit] = bank.pileup_reject;
        word[ListPromptBit] = bank.list_prompt_en;
        word[ListDelayedBit] = bank.list_delayed_en;
        word[HistPromptBit] = bank.hist_prompt_en;
        word[HistDelayedBit] = bank.hist_delayed_en;
      end
      RadialWord: word[RadialHalfW-1:0] = bank.radial_half;
      TofHalfWord: word[TofHalfW-1:0] = bank.tof_half;
      TofRecipWord: word[TofRecipW-1:0] = bank.tof_recip;
      TofBinsWord: word[TofBinsW-1:0] = bank.tof_bins;
      PromptBaseLoWord: word = bank.hist_prompt_base[31:0];
      PromptBaseHiWord: word[AddrW-33:0] = bank.hist_prompt_base[AddrW-1:32];
      DelayedBaseLoWord: word = bank.hist_delayed_base[31:0];
      DelayedBaseHiWord: word[AddrW-33:0] = bank.hist_delayed_base[AddrW-1:32];
      StridePlaneWord: word = bank.stride_plane;
      StrideViewWord: word = bank.stride_view;
      StrideRadialWord: word = bank.stride_radial;
      default: begin
        if (is_fov(index)) begin
          word = bank.fov[index[4:0]*Modules+:Modules];
        end else if (is_span(index)) begin
          word = span_word(bank.span[index[6:0]]);
        end
      end
    endcase
    return word;
  endfunction

  function automatic word_t merge(input word_t old_word, input word_t data,
                                  input logic [ApbDataW/8-1:0] strb);
    word_t result;
    for (int unsigned byte_index = 0; byte_index < ApbDataW / 8; byte_index++) begin
      result[byte_index*8+:8] = strb[byte_index] ? data[byte_index*8+:8] : old_word[byte_index*8+:8];
    end
    return result;
  endfunction

  bank_cfg_t [1:0] bank_q;

  // copy or register write, each register merging with its own old value
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    bank_cfg_t state_q;
    bank_cfg_t state_d;
    logic      selected;
    word_t     control;
    word_t     span_written;

    assign selected = write_i && write_bank_i == 1'(bank);
    assign control  = merge(bank_word(state_q, ControlWord), write_data_i, write_strb_i);

    always_comb begin
      state_d = state_q;
      span_written = '0;
      if (copy_i) begin
        if (copy_from_i != 1'(bank)) begin
          state_d = bank_q[copy_from_i];
        end
      end else if (selected) begin
        unique case (write_index_i)
          WindowWord:
          state_d.window = WindowW'(merge(word_t'(state_q.window), write_data_i, write_strb_i));
          DelayWord:
          state_d.delay = DelayW'(merge(word_t'(state_q.delay), write_data_i, write_strb_i));
          ControlWord: begin
            state_d.policy = policy_e'(control[1:0]);
            state_d.pileup_reject = control[PileupBit];
            state_d.list_prompt_en = control[ListPromptBit];
            state_d.list_delayed_en = control[ListDelayedBit];
            state_d.hist_prompt_en = control[HistPromptBit];
            state_d.hist_delayed_en = control[HistDelayedBit];
          end
          RadialWord:
          state_d.radial_half =
              RadialHalfW'(merge(word_t'(state_q.radial_half), write_data_i, write_strb_i));
          TofHalfWord:
          state_d.tof_half =
              TofHalfW'(merge(word_t'(state_q.tof_half), write_data_i, write_strb_i));
          TofRecipWord:
          state_d.tof_recip =
              TofRecipW'(merge(word_t'(state_q.tof_recip), write_data_i, write_strb_i));
          TofBinsWord:
          state_d.tof_bins =
              TofBinsW'(merge(word_t'(state_q.tof_bins), write_data_i, write_strb_i));
          PromptBaseLoWord:
          state_d.hist_prompt_base[31:0] =
              merge(state_q.hist_prompt_base[31:0], write_data_i, write_strb_i);
          PromptBaseHiWord:
          state_d.hist_prompt_base[AddrW-1:32] = (AddrW - 32)
              '(merge(word_t'(state_q.hist_prompt_base[AddrW-1:32]), write_data_i, write_strb_i));
          DelayedBaseLoWord:
          state_d.hist_delayed_base[31:0] =
              merge(state_q.hist_delayed_base[31:0], write_data_i, write_strb_i);
          DelayedBaseHiWord:
          state_d.hist_delayed_base[AddrW-1:32] = (AddrW - 32)
              '(merge(word_t'(state_q.hist_delayed_base[AddrW-1:32]), write_data_i, write_strb_i));
          StridePlaneWord:
          state_d.stride_plane = merge(state_q.stride_plane, write_data_i, write_strb_i);
          StrideViewWord:
          state_d.stride_view = merge(state_q.stride_view, write_data_i, write_strb_i);
          StrideRadialWord:
          state_d.stride_radial = merge(state_q.stride_radial, write_data_i, write_strb_i);
          default: ;
        endcase
        for (int unsigned row = 0; row < Modules; row++) begin
          if (write_index_i == FovWord + BankIndexW'(row)) begin
            state_d.fov[row*Modules+:Modules] =
                merge(state_q.fov[row*Modules+:Modules], write_data_i, write_strb_i);
          end
        end
        for (int unsigned entry = 0; entry < SpanEntries; entry++) begin
          if (write_index_i == SpanWord + BankIndexW'(entry)) begin
            span_written = merge(span_word(state_q.span[entry]), write_data_i, write_strb_i);
            state_d.span[entry].valid = span_written[SpanValidBit];
            state_d.span[entry].segment = span_written[SpanSegmentLsb+:SegmentW];
            state_d.span[entry].plane_base = span_written[PlaneW-1:0];
          end
        end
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

  assign read_data_o   = bank_word(bank_q[read_bank_i], read_index_i);
  assign read_mapped_o = bank_mapped(read_index_i);

  // a bin count of 0 is taken as 1
  always_comb begin
    bank_o = bank_q;
    for (int bank = 0; bank < 2; bank++) begin
      if (bank_q[bank].tof_bins == '0) begin
        bank_o[bank].tof_bins = TofBinsW'(1);
      end
    end
  end

  `FC_ASSERT(copy_without_write, copy_i |-> !write_i)
  `FC_ASSERT(write_mapped, write_i |-> bank_mapped(write_index_i))

endmodule
