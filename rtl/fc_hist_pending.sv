module fc_hist_pending
  import fc_pkg::*;
#(
    parameter int unsigned Depth = 32,
    parameter int unsigned Lines = HistLines,
    parameter int unsigned LineAddrW = AddrW - 5,
    localparam int unsigned LineW = $clog2(Lines),
    localparam int unsigned CarryW = StatW,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // write issued
    input logic                 push_i,
    input logic [LineAddrW-1:0] push_addr_i,
    input logic [   CarryW-1:0] push_carry_i,
    input logic                 push_owned_i,
    input logic [    LineW-1:0] push_line_i,
    input logic [          1:0] push_frame_i,
    input logic                 push_drain_i,

    // write response taken
    input  logic                 pop_i,
    output logic                 head_valid_o,
    output logic [LineAddrW-1:0] head_addr_o,
    output logic [   CarryW-1:0] head_carry_o,
    output logic                 head_owned_o,
    output logic [    LineW-1:0] head_line_o,

    // line reused while its write is outstanding
    input logic             disown_i,
    input logic [LineW-1:0] disown_line_i,

    // frame switch
    input  logic close_i,
    input  logic close_new_frame_i,
    input  logic close_epoch_i,
    output logic any_drain_o,

    // fill address check
    input  logic [LineAddrW-1:0] lookup_addr_i,
    output logic                 lookup_match_o,

    output logic [CountW-1:0] count_o
);

  `include "fc_assert.svh"

  localparam int unsigned PtrW = $clog2(Depth);

  logic [    Depth-1:0] valid_q;
  logic [LineAddrW-1:0] addr_q  [Depth];
  logic [   CarryW-1:0] carry_q [Depth];
  logic [    Depth-1:0] owned_q;
  logic [    LineW-1:0] line_q  [Depth];
  logic [          1:0] frame_q [Depth];
  logic [    Depth-1:0] drain_q;
  logic [     PtrW-1:0] head_q;
  logic [     PtrW-1:0] tail_q;
  logic [   CountW-1:0] count_q;
  logic [    Depth-1:0] match;

  // entries leave in push order, because every write uses one id
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      drain_q <= '0;
      owned_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      for (int entry = 0; entry < Depth; entry++) begin
        frame_q[entry] <= '0;
      end
    end else begin
      // frame bits follow the epoch that carries the frame
      if (close_i) begin
        for (int entry = 0; entry < Depth; entry++) begin
          if (close_new_frame_i) begin
            if (valid_q[entry] && frame_q[entry][close_epoch_i]) begin
              drain_q[entry] <= 1'b1;
            end
          end else if (frame_q[entry][close_epoch_i]) begin
            frame_q[entry][!close_epoch_i] <= 1'b1;
            frame_q[entry][close_epoch_i]  <= 1'b0;
          end
        end
      end

      if (disown_i) begin
        for (int entry = 0; entry < Depth; entry++) begin
          if (line_q[entry] == disown_line_i) begin
            owned_q[entry] <= 1'b0;
          end
        end
      end

      if (pop_i) begin
        valid_q[head_q] <= 1'b0;
        drain_q[head_q] <= 1'b0;
        head_q <= (head_q == PtrW'(Depth - 1)) ? '0 : head_q + 1'b1;
      end

      if (push_i) begin
        valid_q[tail_q] <= 1'b1;
        owned_q[tail_q] <= push_owned_i;
        frame_q[tail_q] <= push_frame_i;
        drain_q[tail_q] <= push_drain_i;
        tail_q <= (tail_q == PtrW'(Depth - 1)) ? '0 : tail_q + 1'b1;
      end

      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      addr_q[tail_q]  <= push_addr_i;
      carry_q[tail_q] <= push_carry_i;
      line_q[tail_q]  <= push_line_i;
    end
  end

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      match[entry] = valid_q[entry] && (addr_q[entry] == lookup_addr_i);
    end
  end

  assign lookup_match_o = |match;
  assign any_drain_o = |drain_q;
  assign head_valid_o = valid_q[head_q];
  assign head_addr_o = addr_q[head_q];
  assign head_carry_o = carry_q[head_q];
  assign head_owned_o = owned_q[head_q];
  assign head_line_o = line_q[head_q];
  assign count_o = count_q;

  `FC_ASSERT(pending_no_overflow, push_i |-> (count_q < CountW'(Depth) || pop_i))
  `FC_ASSERT(pending_no_underflow, pop_i |-> head_valid_o)
  `FC_ASSERT(pending_count_matches, count_q == CountW'($countones(valid_q)))
  `FC_ASSERT(pending_drain_valid, (drain_q & ~valid_q) == '0)
  `FC_ASSERT(pending_head_valid, valid_q[head_q] == (count_q != '0))
  `FC_ASSERT(pending_tail_free, count_q != CountW'(Depth) |-> !valid_q[tail_q])

endmodule
