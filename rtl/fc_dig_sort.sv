// verilator lint_off UNUSEDSIGNAL
// the body is empty until the unit is written, so its inputs are not read yet
module fc_dig_sort
  import fc_pkg::*;
  import fc_dig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // interpolated singles
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  dig_single_t in_i,
    input  wmark_t      in_wmark_i,

    // local stream in time order
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dig_single_t out_o,
    output wmark_t      out_wmark_o
);

  `include "fc_assert.svh"

  assign in_ready_o = 1'b0;
  assign out_valid_o = 1'b0;
  assign out_o = '0;
  assign out_wmark_o = '0;

endmodule
// verilator lint_on UNUSEDSIGNAL
