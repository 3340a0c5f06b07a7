// verilator lint_off UNUSEDSIGNAL
// the body is empty until the unit is written, so its inputs are not read yet
module fc_dig_collect
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Channels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // channel queues
    input  logic         [Channels-1:0] in_valid_i,
    output logic         [Channels-1:0] in_ready_o,
    input  chan_record_t [Channels-1:0] in_i,
    input  wmark_t       [Channels-1:0] in_wmark_i,

    // toward interpolation
    output logic         out_valid_o,
    input  logic         out_ready_i,
    output chan_record_t out_o,
    output wmark_t       out_wmark_o
);

  `include "fc_assert.svh"

  assign in_ready_o = '0;
  assign out_valid_o = 1'b0;
  assign out_o = '0;
  assign out_wmark_o = '0;

endmodule
// verilator lint_on UNUSEDSIGNAL
