module fc_dig_interp_div
  import fc_pkg::*;
#(
    parameter int unsigned CfdW     = 20,
    parameter int unsigned FracW    = 8,
    parameter int unsigned PayloadW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       valid_i,
    output logic                       ready_o,
    input  logic signed [    CfdW-1:0] before_i,
    input  logic signed [    CfdW-1:0] after_i,
    input  time_t                      time_i,
    input  logic        [PayloadW-1:0] payload_i,
    input  wmark_t                     wmark_i,

    output logic                  valid_o,
    input  logic                  ready_i,
    output logic   [   FracW-1:0] fraction_o,
    output time_t                 time_o,
    output logic   [PayloadW-1:0] payload_o,
    output wmark_t                wmark_o
);

  `include "fc_assert.svh"

  // the shifted remainder needs one bit more than the divisor
  localparam int unsigned RemW = CfdW + 1;
  localparam int unsigned Stages = FracW + 1;

  typedef struct packed {
    logic [CfdW-1:0]     divisor;
    logic [RemW-1:0]     remainder;
    logic [FracW-1:0]    quotient;
    time_t               record_time;
    logic [PayloadW-1:0] payload;
  } stage_t;

  function automatic wmark_t wmark_min(input wmark_t upstream, input logic held,
                                       input time_t held_time);
    wmark_t result;
    result = upstream;
    if (held && time_before(held_time, upstream.value)) begin
      result.value = held_time;
    end
    return result;
  endfunction

  logic   [Stages-1:0] valid_q;
  logic   [Stages-1:0] ready;
  logic   [Stages-1:0] load;
  stage_t [Stages-1:0] stage_d;
  stage_t [Stages-1:0] stage_q;
  wmark_t [Stages-1:0] wmark_q;

  // a stage takes a record when it is empty or its own record moves on
  for (genvar stage = 0; stage < Stages; stage++) begin : g_ready
    if (stage == Stages - 1) begin : g_last
      assign ready[stage] = !valid_q[stage] || ready_i;
    end else begin : g_inner
      assign ready[stage] = !valid_q[stage] || ready[stage+1];
    end
  end

  assign ready_o = ready[0];

  // operands
  logic [CfdW-1:0] numerator;

  assign numerator = CfdW'(-before_i);

  always_comb begin
    stage_d[0].divisor = CfdW'(after_i - before_i);
    stage_d[0].remainder = RemW'(numerator);
    stage_d[0].quotient = '0;
    stage_d[0].record_time = time_i;
    stage_d[0].payload = payload_i;
  end

  // one quotient bit per stage, most significant first
  for (genvar stage = 1; stage < Stages; stage++) begin : g_bit
    logic [RemW-1:0] shifted;
    logic [RemW-1:0] difference;
    logic            fits;

    assign shifted = {stage_q[stage-1].remainder[RemW-2:0], 1'b0};
    assign difference = shifted - RemW'(stage_q[stage-1].divisor);
    assign fits = shifted >= RemW'(stage_q[stage-1].divisor);

    always_comb begin
      stage_d[stage] = stage_q[stage-1];
      stage_d[stage].remainder = fits ? difference : shifted;
      stage_d[stage].quotient = {stage_q[stage-1].quotient[FracW-2:0], fits};
    end
  end

  always_comb begin
    load[0] = valid_i && ready[0];
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      load[stage] = valid_q[stage-1] && ready[stage];
    end
  end

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        if (load[stage]) begin
          valid_q[stage] <= 1'b1;
        end else if (ready[stage]) begin
          valid_q[stage] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      if (load[stage]) begin
        stage_q[stage] <= stage_d[stage];
      end
    end
  end

  // each stage bounds the records it holds and everything upstream of it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wmark_q <= '0;
    end else begin
      wmark_q[0] <= wmark_min(wmark_i, valid_q[0], stage_q[0].record_time);
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        wmark_q[stage] <= wmark_min(wmark_q[stage-1], valid_q[stage], stage_q[stage].record_time);
      end
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign fraction_o = stage_q[Stages-1].quotient;
  assign time_o = stage_q[Stages-1].record_time;
  assign payload_o = stage_q[Stages-1].payload;
  assign wmark_o = wmark_q[Stages-1];

  `FC_ASSERT(crossing_signs, valid_i |-> before_i <= 0 && after_i > 0)
  `FC_ASSERT_HANDSHAKE(out, valid_o, ready_i, {fraction_o, time_o, payload_o})
  `FC_ASSERT(remainder_below_divisor,
             valid_o |-> stage_q[Stages-1].remainder < RemW'(stage_q[Stages-1].divisor))
  `FC_ASSERT(wmark_bounds_output, valid_o && wmark_o.valid |-> !time_before(time_o, wmark_o.value))
  for (genvar stage = 0; stage < Stages; stage++) begin : g_bound
    `FC_ASSERT(
        wmark_bounds_stage,
        valid_q[stage] && wmark_o.valid |-> !time_before(stage_q[stage].record_time, wmark_o.value))
  end
  `FC_COVER(cov_stall_full, valid_q == '1 && !ready_i)
  `FC_COVER(cov_fraction_zero, valid_o && fraction_o == '0)
  `FC_COVER(cov_fraction_top, valid_o && fraction_o == '1)

endmodule
