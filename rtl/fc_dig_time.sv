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

  typedef logic [CycleCountW-1:0] cycles_t;

  // the low bits stay zero, so only the cycle count is kept
  cycles_t cycles_q;
  logic    take_load;
  logic    refuse_load;

  assign take_load   = sync_i && load_i.arm && !enable_i;
  assign refuse_load = sync_i && load_i.arm && enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_q <= '0;
    end else if (take_load) begin
      cycles_q <= load_i.value[TimeW-1:CycleShift];
    end else begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  assign time_o = {cycles_q, CycleShift'(0)};

  assign status_o.armed = load_i.arm;
  assign status_o.applied = take_load;
  assign status_o.refused = refuse_load;

  // time stands still in the first cycle after reset
  `FC_ASSERT(time_advances, $past(rst_ni) && !$past(take_load) |-> time_o == $past(time_o)
                            + time_t'(CycleLsb))
  `FC_ASSERT(load_applied, $past(take_load) |-> time_o == {$past(load_i.value[TimeW-1:CycleShift])
                           , CycleShift'(0)})
  `FC_COVER(cov_load_applied, take_load)
  `FC_COVER(cov_load_refused, refuse_load)

endmodule
