// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// the body is empty until the unit is written, so its inputs are not read yet
module fc_dig_channel
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // samples and settings
    input sample_t    sample_i,
    input time_t      time_i,
    input logic       enable_i,
    input pulse_cfg_t pulse_cfg_i,
    input chan_cfg_t  chan_cfg_i,

    output sample_t baseline_o,

    // record queue
    output logic         record_valid_o,
    input  logic         record_ready_i,
    output chan_record_t record_o,
    output wmark_t       wmark_o,

    output chan_count_t count_o
);

  `include "fc_assert.svh"

  assign baseline_o = '0;
  assign record_valid_o = 1'b0;
  assign record_o = '0;
  assign wmark_o = '0;
  assign count_o = '0;

endmodule
// verilator lint_on UNUSEDPARAM
// verilator lint_on UNUSEDSIGNAL
