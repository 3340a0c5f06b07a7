module fc_dig_csr_irq #(
    parameter int unsigned Sources = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Sources-1:0] set_i,
    input  logic [Sources-1:0] clear_i,
    input  logic [Sources-1:0] enable_i,
    output logic [Sources-1:0] raw_o,

    output logic irq_o
);

  `include "fc_assert.svh"

  logic [Sources-1:0] raw_q;

  // a source set in the cycle of its clear stays set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_q <= '0;
    end else begin
      raw_q <= (raw_q & ~clear_i) | set_i;
    end
  end

  assign raw_o = raw_q;
  assign irq_o = |(raw_q & enable_i);

  `FC_ASSERT(set_is_seen, set_i != '0 |=> (raw_q & $past(set_i)) == $past(set_i))
  `FC_COVER(cov_set_and_clear, |(set_i & clear_i))

  for (genvar source = 0; source < Sources; source++) begin : g_cover
    `FC_COVER(cov_source, set_i[source])
  end

endmodule
