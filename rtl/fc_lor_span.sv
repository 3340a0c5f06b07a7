module fc_lor_span
  import fc_pkg::*;
#(
    parameter  int unsigned Entries = SpanEntries,
    localparam int unsigned IndexW  = $clog2(SpanEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // lookup, entry in the same cycle
    input  logic                     lookup_bank_i,
    input  logic        [IndexW-1:0] lookup_index_i,
    output span_entry_t              lookup_o,

    // table access from the register block
    input  table_bus_t                table_bus_i,
    input  bank_copy_t                table_copy_i,
    output logic       [ApbDataW-1:0] table_read_o
);

  `include "fc_assert.svh"

  localparam int unsigned SpanValidBit = 31;
  localparam int unsigned SpanSegmentLsb = 16;

  // two banks indexed by ring difference plus 63
  span_entry_t [1:0][Entries-1:0] span_q;
  logic                           span_write;

  function automatic logic [ApbDataW-1:0] span_word(input span_entry_t entry);
    logic [ApbDataW-1:0] word;
    word = '0;
    word[SpanValidBit] = entry.valid;
    word[SpanSegmentLsb+:SegmentW] = entry.segment;
    word[PlaneW-1:0] = entry.plane_base;
    return word;
  endfunction

  function automatic span_entry_t span_entry(input logic [ApbDataW-1:0] word);
    span_entry_t entry;
    entry.valid = word[SpanValidBit];
    entry.segment = word[SpanSegmentLsb+:SegmentW];
    entry.plane_base = word[PlaneW-1:0];
    return entry;
  endfunction

  assign span_write = table_bus_i.write && table_bus_i.target == BankTableSpan;

  // A bus write wins over the copy for its own entry, so that a write accepted in the cycle of the
  // copy is kept.
  for (genvar bank = 0; bank < 2; bank++) begin : g_span_bank
    for (genvar entry = 0; entry < Entries; entry++) begin : g_span_entry
      logic written;
      logic copied;

      assign written = span_write && table_bus_i.bank == 1'(bank) &&
          table_bus_i.index == TableWordW'(entry);
      assign copied = table_copy_i.valid && table_copy_i.source != 1'(bank);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          span_q[bank][entry] <= '{valid: 1'b1, segment: '0, plane_base: '0};
        end else if (written) begin
          span_q[bank][entry] <= span_entry(
              strobe_merge(span_word(span_q[bank][entry]), table_bus_i.data, table_bus_i.strb));
        end else if (copied) begin
          span_q[bank][entry] <= span_q[1-bank][entry];
        end
      end
    end
  end

  assign table_read_o = (table_bus_i.index < TableWordW'(Entries)) ? span_word(
      span_q[table_bus_i.bank][table_bus_i.index]
  ) : '0;

  // an index past a reduced table reads as an invalid entry
  if (Entries < SpanEntries) begin : g_reduced
    assign lookup_o = (lookup_index_i < IndexW'(Entries)) ?
        span_q[lookup_bank_i][lookup_index_i] : '0;
  end else begin : g_full
    assign lookup_o = span_q[lookup_bank_i][lookup_index_i];
  end

  `FC_ASSERT(span_write_entry, span_write |-> table_bus_i.index < TableWordW'(SpanEntries))
  `FC_ASSERT_INIT(span_entries, Entries >= 2 && Entries <= SpanEntries)

endmodule
