// verilator lint_off UNUSEDSIGNAL
// the body is empty until the unit is written, so its inputs are not read yet
module fc_dig_interp
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Channels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // records from the collect tree
    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  chan_record_t in_i,
    input  wmark_t       in_wmark_i,

    // settings and tables
    input  logic signed    [DigTimeOffsetW-1:0] time_offset_i,
    input  local_crystal_t [      Channels-1:0] crystal_map_i,
    input  fine_write_t                         fine_write_i,
    input  logic           [     FractionW-1:0] fine_read_index_i,
    output fine_t                               fine_read_value_o,

    // singles toward the sort
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dig_single_t out_o,
    output wmark_t      out_wmark_o
);

  `include "fc_assert.svh"

  assign in_ready_o = 1'b0;
  assign fine_read_value_o = '0;
  assign out_valid_o = 1'b0;
  assign out_o = '0;
  assign out_wmark_o = '0;

endmodule
// verilator lint_on UNUSEDSIGNAL
