module fc_coinc_hold
  import fc_pkg::*;
  import fc_coinc_pkg::*;
#(
    parameter type group_t = fc_coinc_pkg::group_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   in_valid_i,
    input  group_t in_i,
    output logic   in_ready_o,
    output logic   out_valid_o,
    output group_t out_o,
    input  logic   out_ready_i
);

  `include "fc_assert.svh"

  localparam int unsigned HoldAddrW = $clog2(HoldDepth);
  localparam int unsigned HoldCountW = $clog2(HoldDepth + 1);

  // epoch state
  logic                    epoch_q;
  logic                    pending_q;

  // hold queue, kept in a register file
  logic   [ HoldAddrW-1:0] write_ptr_q;
  logic   [ HoldAddrW-1:0] read_ptr_q;
  logic   [HoldCountW-1:0] stored_q;
  logic                    head_valid_q;
  group_t                  head;
  logic                    push;
  logic                    read;
  logic                    pop;
  logic                    draining;
  logic                    is_group;
  logic                    hold;
  logic                    pass;

  assign is_group = in_i.kind == GroupPairs;
  assign draining = !pending_q && (head_valid_q || (stored_q != '0));

  // new-epoch groups wait while the switch is pending, old ones and the close item pass
  always_comb begin
    hold = 1'b0;
    pass = 1'b0;
    if (in_valid_i && !draining && (in_i.kind != GroupSwitch)) begin
      if (pending_q && is_group && (in_i.epoch != epoch_q)) begin
        hold = 1'b1;
      end else begin
        pass = 1'b1;
      end
    end
  end

  assign push = hold && (stored_q < HoldCountW'(HoldDepth));
  assign pop  = draining && head_valid_q && out_ready_i;
  assign read = (stored_q != '0) && (!head_valid_q || pop);

  always_comb begin
    in_ready_o = 1'b0;
    if (!draining) begin
      if (in_i.kind == GroupSwitch) begin
        in_ready_o = 1'b1;
      end else if (hold) begin
        in_ready_o = push;
      end else begin
        in_ready_o = out_ready_i;
      end
    end
  end

  always_comb begin
    out_valid_o = 1'b0;
    out_o = in_i;
    if (draining) begin
      out_valid_o = head_valid_q;
      out_o = head;
    end else begin
      out_valid_o = pass;
    end
  end

  fc_ram_1r1w #(
      .Depth(HoldDepth),
      .Width($bits(group_t))
  ) u_queue (
      .clk_i       (clk_i),
      .write_i     (push),
      .write_addr_i(write_ptr_q),
      .write_data_i(in_i),
      .read_i      (read),
      .read_addr_i (read_ptr_q),
      .read_data_o (head)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + HoldCountW'(push) - HoldCountW'(read);
      if (read) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q   <= 1'b0;
      pending_q <= 1'b0;
    end else if (in_valid_i && in_ready_o) begin
      if (in_i.kind == GroupSwitch) begin
        pending_q <= 1'b1;
        epoch_q   <= in_i.epoch;
      end else if (in_i.kind == GroupClose) begin
        pending_q <= 1'b0;
        epoch_q   <= !in_i.epoch;
      end else if (!pending_q) begin
        epoch_q <= in_i.epoch;
      end
    end
  end

  `FC_ASSERT(hold_no_overflow, hold |-> stored_q < HoldCountW'(HoldDepth))
  `FC_ASSERT(hold_only_new, push |-> pending_q && (in_i.epoch != epoch_q))
  `FC_ASSERT(hold_no_switch_while_pending, in_valid_i && in_i.kind == GroupSwitch |-> !pending_q)
  `FC_COVER(cov_hold_several, push && (stored_q >= HoldCountW'(4)))
  `FC_COVER(cov_hold_drain, draining && pop)
  `FC_ASSERT_HANDSHAKE(hold_out, out_valid_o, out_ready_i, out_o)

endmodule
