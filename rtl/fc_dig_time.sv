// verilator lint_off UNUSEDSIGNAL
// the body is empty until the unit is written, so its inputs are not read yet
module fc_dig_time
  import fc_pkg::*;
  import fc_dig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       sync_i,
    input logic       enable_i,
    input time_load_t load_i,

    output time_t        time_o,
    output time_status_t status_o
);

  `include "fc_assert.svh"

  assign time_o   = '0;
  assign status_o = '0;

endmodule
// verilator lint_on UNUSEDSIGNAL
