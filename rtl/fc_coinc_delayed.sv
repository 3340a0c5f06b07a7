module fc_coinc_delayed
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
  localparam logic [SizeW-1:0] SizeOver = SizeW'(GroupMax + 1);

  logic                      current_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // the prompt pair count is read by the prompt engine only
  group_t                    current_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [GroupIndexW-1:0] delayed_q;
  logic    [GroupIndexW-1:0] member_q;
  logic    [GroupIndexW-1:0] member_next;
  logic                      is_close;
  logic                      take_all;
  logic                      enabled;
  logic                      more_members;
  logic                      last_delayed;
  logic                      last;
  logic                      done;
  logic                      step;
  member_t                   member_a;
  member_t                   member_d;

  assign is_close = current_q.kind == GroupClose;
  assign take_all = (current_q.policy != PolicyKillAll) &&
      (current_q.policy != PolicyHighestEnergy);

  // take all needs both windows within the limit, kill all exactly one delayed member
  always_comb begin
    enabled = 1'b0;
    if (current_q.kind == GroupPairs && !current_q.delayed_lost) begin
      unique case (current_q.policy)
        PolicyKillAll: enabled = current_q.delayed_size == SizeW'(1);
        PolicyHighestEnergy: enabled = current_q.delayed_size != '0;
        default: begin
          enabled = (current_q.delayed_size != '0) && (current_q.delayed_size != SizeOver) &&
              (current_q.size != SizeOver);
        end
      endcase
    end
  end

  assign member_next = member_q + 1'b1;
  assign member_a = (member_q == '0) ?
      '{crystal: current_q.opener, offset: '0}
      : current_q.member[member_q];
  assign member_d = current_q.delayed_member[take_all?delayed_q : '0];

  // prompt members earlier than the shifted delayed member follow the opener
  assign more_members = take_all && (SizeW'(member_q) + SizeW'(1) < current_q.size) &&
      (current_q.member[member_next].offset < member_d.offset);
  assign last_delayed = !take_all || (SizeW'(delayed_q) + SizeW'(1) == current_q.delayed_size);
  assign last = is_close || !enabled || (!more_members && last_delayed);

  assign out_valid_o = current_valid_q && (is_close || enabled);
  assign done = current_valid_q && (!out_valid_o || out_ready_i) && last;
  assign step = out_valid_o && out_ready_i && !last;
  assign in_ready_o = !current_valid_q || done;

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
      out_o.delayed = 1'b1;
      out_o.crystal_a = member_a.crystal;
      out_o.crystal_b = member_d.crystal;
      out_o.dt = DtW'(member_d.offset) - DtW'(member_a.offset);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      delayed_q <= '0;
      member_q <= '0;
    end else if (in_valid_i && in_ready_o) begin
      current_valid_q <= 1'b1;
      delayed_q <= '0;
      member_q <= '0;
    end else if (done) begin
      current_valid_q <= 1'b0;
    end else if (step) begin
      if (more_members) begin
        member_q <= member_next;
      end else begin
        member_q  <= '0;
        delayed_q <= delayed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      current_q <= in_i;
    end
  end

  `FC_ASSERT_HANDSHAKE(delayed_out, out_valid_o, out_ready_i, out_o)
  `FC_ASSERT(delayed_no_switch, current_valid_q |-> current_q.kind != GroupSwitch)

endmodule
