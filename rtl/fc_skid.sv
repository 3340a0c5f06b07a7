module fc_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  `include "fc_assert.svh"

  // two entries, so in_ready_o is a register and no ready path crosses the stage
  T     data_q;
  T     spare_q;
  logic valid_q;
  logic spare_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (out_ready_i || !valid_q) begin
        valid_q <= spare_valid_q || in_valid_i;
        spare_valid_q <= 1'b0;
      end else if (in_valid_i && in_ready_o) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_ready_i || !valid_q) begin
      data_q <= spare_valid_q ? spare_q : in_data_i;
    end else if (in_valid_i && in_ready_o) begin
      spare_q <= in_data_i;
    end
  end

  assign in_ready_o  = !spare_valid_q;
  assign out_valid_o = valid_q;
  assign out_data_o  = data_q;

  `FC_ASSERT_HANDSHAKE(skid_out, out_valid_o, out_ready_i, out_data_o)
  `FC_ASSERT(skid_spare_behind, spare_valid_q |-> valid_q)
  `FC_ASSERT(skid_spare_next, spare_valid_q && out_ready_i |=> out_valid_o && out_data_o == $past
                              (spare_q))

endmodule
