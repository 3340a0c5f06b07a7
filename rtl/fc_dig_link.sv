// verilator lint_off UNUSEDSIGNAL
// the body is empty until the unit is written, so its inputs are not read yet
module fc_dig_link
  import fc_pkg::*;
  import fc_dig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // settings
    input logic                          enable_i,
    input logic [HeartbeatIntervalW-1:0] interval_i,

    // merged stream
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  dig_single_t in_i,
    input  wmark_t      in_floor_i,

    // link manager
    output logic             link_tvalid_o,
    input  logic             link_tready_i,
    output logic [BeatW-1:0] link_tdata_o,

    output wmark_t heartbeat_time_o,
    output logic   heartbeat_sent_o
);

  `include "fc_assert.svh"

  assign in_ready_o = 1'b0;
  assign link_tvalid_o = 1'b0;
  assign link_tdata_o = '0;
  assign heartbeat_time_o = '0;
  assign heartbeat_sent_o = 1'b0;

endmodule
// verilator lint_on UNUSEDSIGNAL
