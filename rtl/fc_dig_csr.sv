// verilator lint_off UNUSEDSIGNAL
// the body is empty until the unit is written, so its inputs are not read yet
module fc_dig_csr
  import fc_pkg::*;
  import fc_dig_pkg::*;
#(
    parameter int unsigned Channels = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // configuration port
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [  ApbAddrW-1:0] apb_paddr_i,
    input  logic [  ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbDataW/8-1:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic                  apb_pready_o,
    output logic [  ApbDataW-1:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

    // settings
    output dig_cfg_t                      cfg_o,
    output chan_cfg_t      [Channels-1:0] chan_cfg_o,
    output local_crystal_t [Channels-1:0] crystal_map_o,

    // time base
    output time_load_t   time_load_o,
    input  time_status_t time_status_i,
    input  time_t        time_i,

    // fine-time table
    output fine_write_t                 fine_write_o,
    output logic        [FractionW-1:0] fine_read_index_o,
    input  fine_t                       fine_read_value_i,

    // status and counter events
    input sample_t     [Channels-1:0] baseline_i,
    input chan_count_t [Channels-1:0] chan_count_i,
    input casc_count_t                casc_count_i,
    input logic                       heartbeat_sent_i,

    output logic irq_o
);

  `include "fc_assert.svh"

  assign apb_pready_o = 1'b0;
  assign apb_prdata_o = '0;
  assign apb_pslverr_o = 1'b0;
  assign cfg_o = '0;
  assign chan_cfg_o = '0;
  assign crystal_map_o = '0;
  assign time_load_o = '0;
  assign fine_write_o = '0;
  assign fine_read_index_o = '0;
  assign irq_o = 1'b0;

endmodule
// verilator lint_on UNUSEDSIGNAL
