// stands in for rtl/fc_coinc_prompt.sv in the gate-level build
module fc_coinc_prompt
  import fc_pkg::*;
  import fc_coinc_pkg::*;
#(
    parameter int unsigned GroupMax = GroupMaxDefault,
    parameter type group_t = fc_coinc_pkg::group_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   in_valid_i,
    input  group_t in_i,
    output logic   in_ready_o,
    output logic   out_valid_o,
    output event_t out_o,
    input  logic   out_ready_i
);

  coinc_prompt_fc_coinc_prompt u_netlist (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_i       (in_i),
      .in_ready_o (in_ready_o),
      .out_valid_o(out_valid_o),
      .out_o      (out_o),
      .out_ready_i(out_ready_i)
  );

endmodule
