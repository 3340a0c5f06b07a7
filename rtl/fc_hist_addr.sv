module fc_hist_addr
  import fc_pkg::*;
#(
    localparam int unsigned LineAddrW = AddrW - 5,
    localparam int unsigned SlotW = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // crystals, segment, time and list-mode fields are not needed for the bin
    input  lor_event_t                 in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hist_bank_t [          1:0] bank_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output item_kind_e                 out_kind_o,
    output logic                       out_epoch_o,
    output logic                       out_new_frame_o,
    output logic       [LineAddrW-1:0] out_line_o,
    output logic       [    SlotW-1:0] out_slot_o
);

  `include "fc_assert.svh"

  localparam int unsigned Stages = 6;
  localparam int unsigned WordW = AddrW - 1;
  localparam int unsigned HalfW = StrideW / 2;
  localparam int unsigned PlaneProductW = PlaneW + HalfW;
  localparam int unsigned ViewProductW = ViewW + HalfW;
  localparam int unsigned RadialProductW = RadialW + HalfW;

  typedef struct packed {
    item_kind_e kind;
    logic       epoch;
    logic       new_frame;
  } tag_t;

  typedef struct packed {
    item_kind_e       kind;
    logic             epoch;
    logic             new_frame;
    logic [WordW-1:0] word_addr;
  } out_t;

  logic                            advance;
  out_t                            last;
  logic                            last_valid;
  out_t                            out_q;
  out_t                            spare_q;
  logic                            out_valid_q;
  logic                            spare_valid_q;
  logic       [        Stages-1:0] valid_q;
  tag_t       [        Stages-1:0] tag_q;

  // operands
  logic       [        PlaneW-1:0] plane_q;
  logic       [         ViewW-1:0] view_q;
  logic       [       RadialW-1:0] radial_q;
  logic       [          TofW-1:0] tof_q;
  logic       [       StrideW-1:0] stride_plane_q;
  logic       [       StrideW-1:0] stride_view_q;
  logic       [       StrideW-1:0] stride_radial_q;
  logic       [         WordW-1:0] base_q;

  // partial products
  logic       [ PlaneProductW-1:0] plane_low_q;
  logic       [ PlaneProductW-1:0] plane_high_q;
  logic       [  ViewProductW-1:0] view_low_q;
  logic       [  ViewProductW-1:0] view_high_q;
  logic       [RadialProductW-1:0] radial_low_q;
  logic       [RadialProductW-1:0] radial_high_q;
  logic       [          TofW-1:0] tof_2_q;
  logic       [         WordW-1:0] base_2_q;

  // products, sums and the byte address
  addr_t                           plane_product_q;
  addr_t                           view_product_q;
  addr_t                           radial_product_q;
  logic       [          TofW-1:0] tof_3_q;
  logic       [         WordW-1:0] base_3_q;
  addr_t                           sum_plane_view_q;
  addr_t                           sum_radial_tof_q;
  logic       [         WordW-1:0] base_4_q;
  logic       [         WordW-1:0] index_q;
  logic       [         WordW-1:0] base_5_q;
  logic       [         WordW-1:0] word_addr_q;

  hist_bank_t                      bank;

  assign advance = !spare_valid_q;
  assign in_ready_o = advance;
  assign bank = bank_i[in_i.epoch];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      tag_q[0] <= '{kind: in_i.kind, epoch: in_i.epoch, new_frame: in_i.flags.new_frame};
      for (int stage = 1; stage < Stages; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end

      // operands
      plane_q <= in_i.plane;
      view_q <= in_i.view;
      radial_q <= in_i.radial;
      tof_q <= in_i.tof;
      stride_plane_q <= bank.stride_plane;
      stride_view_q <= bank.stride_view;
      stride_radial_q <= bank.stride_radial;
      base_q <= in_i.delayed ? bank.hist_delayed_base[AddrW-1:1] : bank.hist_prompt_base[AddrW-1:1];

      // first multiply stage, halves of each stride
      plane_low_q <= plane_q * stride_plane_q[HalfW-1:0];
      plane_high_q <= plane_q * stride_plane_q[StrideW-1:HalfW];
      view_low_q <= view_q * stride_view_q[HalfW-1:0];
      view_high_q <= view_q * stride_view_q[StrideW-1:HalfW];
      radial_low_q <= radial_q * stride_radial_q[HalfW-1:0];
      radial_high_q <= radial_q * stride_radial_q[StrideW-1:HalfW];
      tof_2_q <= tof_q;
      base_2_q <= base_q;

      // second multiply stage
      plane_product_q <= AddrW'(plane_low_q) + (AddrW'(plane_high_q) << HalfW);
      view_product_q <= AddrW'(view_low_q) + (AddrW'(view_high_q) << HalfW);
      radial_product_q <= AddrW'(radial_low_q) + (AddrW'(radial_high_q) << HalfW);
      tof_3_q <= tof_2_q;
      base_3_q <= base_2_q;

      // bin index
      sum_plane_view_q <= plane_product_q + view_product_q;
      sum_radial_tof_q <= radial_product_q + AddrW'(tof_3_q);
      base_4_q <= base_3_q;
      index_q <= WordW'(sum_plane_view_q + sum_radial_tof_q);
      base_5_q <= base_4_q;

      // counters are 16-bit words, so the address is kept in words
      word_addr_q <= base_5_q + index_q;
    end
  end

  // two-entry output, so the stages above advance on a register and not on the ready
  assign last = '{
          kind: tag_q[Stages-1].kind,
          epoch: tag_q[Stages-1].epoch,
          new_frame: tag_q[Stages-1].new_frame,
          word_addr: word_addr_q
      };
  assign last_valid = valid_q[Stages-1] && advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (out_ready_i || !out_valid_q) begin
      out_valid_q   <= spare_valid_q || last_valid;
      spare_valid_q <= 1'b0;
    end else if (last_valid) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_ready_i || !out_valid_q) begin
      out_q <= spare_valid_q ? spare_q : last;
    end else if (last_valid) begin
      spare_q <= last;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_kind_o = out_q.kind;
  assign out_epoch_o = out_q.epoch;
  assign out_new_frame_o = out_q.new_frame;
  assign out_line_o = out_q.word_addr[WordW-1:SlotW];
  assign out_slot_o = out_q.word_addr[SlotW-1:0];

  `FC_ASSERT_HANDSHAKE(hist_addr_out, out_valid_o, out_ready_i, {
                       out_kind_o, out_epoch_o, out_new_frame_o, out_line_o, out_slot_o})
  `FC_ASSERT(hist_addr_spare, spare_valid_q |-> out_valid_q)

endmodule
