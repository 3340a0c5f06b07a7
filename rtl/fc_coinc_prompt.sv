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

  `include "fc_assert.svh"

  localparam int unsigned GroupIndexW = $clog2(GroupMax);
  localparam int unsigned SizeW = $clog2(GroupMax + 2);

  logic                      current_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the delayed window fields are read by the delayed engine only
  group_t                    current_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [GroupIndexW-1:0] first_q;
  logic    [GroupIndexW-1:0] second_q;
  logic    [      SizeW-1:0] count;
  logic                      is_close;
  logic                      has_pairs;
  logic                      last;
  logic                      done;
  logic                      step;
  member_t                   member_a;
  member_t                   member_b;

  assign count = current_q.prompt_count;
  assign is_close = current_q.kind == GroupClose;
  assign has_pairs = (current_q.kind == GroupPairs) && (count >= SizeW'(2));
  assign last = is_close || !has_pairs ||
      ((SizeW'(first_q) == count - SizeW'(2)) && (SizeW'(second_q) == count - SizeW'(1)));

  assign out_valid_o = current_valid_q && (is_close || has_pairs);
  assign done = current_valid_q && (!out_valid_o || out_ready_i) && last;
  assign step = out_valid_o && out_ready_i && !last;
  assign in_ready_o = !current_valid_q || done;

  assign member_a = current_q.member[first_q];
  assign member_b = current_q.member[second_q];

  // candidate pair, or the close token
  always_comb begin
    out_o = '0;
    out_o.epoch = current_q.epoch;
    out_o.open_time = current_q.open_time;
    if (is_close) begin
      out_o.kind  = ItemToken;
      out_o.flags = current_q.flags;
      out_o.late  = current_q.late;
    end else begin
      out_o.kind = ItemSingle;
      out_o.crystal_a = member_a.crystal;
      out_o.crystal_b = member_b.crystal;
      out_o.dt = DtW'(member_b.offset) - DtW'(member_a.offset);
    end
  end

  // pairs in order of the first member, then the second
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      first_q <= '0;
      second_q <= '0;
    end else if (in_valid_i && in_ready_o) begin
      current_valid_q <= 1'b1;
      first_q <= '0;
      second_q <= GroupIndexW'(1);
    end else if (done) begin
      current_valid_q <= 1'b0;
    end else if (step) begin
      if (SizeW'(second_q) == count - SizeW'(1)) begin
        first_q  <= first_q + 1'b1;
        second_q <= first_q + GroupIndexW'(2);
      end else begin
        second_q <= second_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      current_q <= in_i;
    end
  end

  `FC_ASSERT_HANDSHAKE(prompt_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(prompt_no_switch, current_valid_q |-> current_q.kind != GroupSwitch)
  `FC_ASSERT(prompt_order, out_valid_o && !is_close |-> first_q < second_q)

endmodule
