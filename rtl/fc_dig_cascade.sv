// verilator lint_off UNUSEDSIGNAL
// the body is empty until the unit is written, so its inputs are not read yet
module fc_dig_cascade
  import fc_pkg::*;
  import fc_dig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // settings and module time
    input logic                      enable_i,
    input logic                      cascade_enable_i,
    input logic   [CascadeSkewW-1:0] skew_i,
    input time_t                     time_i,
    input wmark_t                    heartbeat_time_i,

    // upstream digitizer
    input  logic             casc_tvalid_i,
    output logic             casc_tready_o,
    input  logic [BeatW-1:0] casc_tdata_i,

    // local stream from the sort
    input  logic        local_valid_i,
    output logic        local_ready_o,
    input  dig_single_t local_i,
    input  wmark_t      local_wmark_i,

    // merged stream toward the link
    output logic        out_valid_o,
    input  logic        out_ready_i,
    output dig_single_t out_o,
    output wmark_t      out_floor_o,

    output casc_count_t count_o
);

  `include "fc_assert.svh"

  assign casc_tready_o = 1'b0;
  assign local_ready_o = 1'b0;
  assign out_valid_o = 1'b0;
  assign out_o = '0;
  assign out_floor_o = '0;
  assign count_o = '0;

endmodule
// verilator lint_on UNUSEDSIGNAL
