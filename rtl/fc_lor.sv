module fc_lor
  import fc_pkg::*;
#(
    parameter int unsigned SpanTableEntries = SpanEntries
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic   in_valid_i,
    input  event_t in_i,
    output logic   in_ready_o,

    input lor_bank_t [1:0] bank_i,

    output logic       list_valid_o,
    output lor_event_t list_o,
    input  logic       list_ready_i,

    output logic       hist_valid_o,
    output lor_event_t hist_o,
    input  logic       hist_ready_i,

    output count_step_t count_radial_o,
    output count_step_t count_ring_o,
    output count_step_t count_prompt_o,
    output count_step_t count_delayed_o,

    // span table access
    input  table_bus_t                table_bus_i,
    input  bank_copy_t                table_copy_i,
    output logic       [ApbDataW-1:0] span_read_o
);

  `include "fc_assert.svh"

  localparam int unsigned OutDepth = 16;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned SumW = TransW + 1;
  localparam int unsigned KeyW = TransW + RingW;
  localparam int unsigned SpanIndexW = $clog2(SpanEntries);
  localparam int unsigned RadialRawW = SumW + 1;
  localparam int unsigned TofSumW = TofHalfW + 2;
  localparam int unsigned TofProductW = TofSumW - 1 + TofRecipW;
  localparam int unsigned TofRawW = TofProductW - TofShift;
  localparam int unsigned PartialW = TofSumW - 1 + TofRecipW / 2;
  localparam int unsigned HalfRecipW = TofRecipW / 2;
  localparam int unsigned RingLsb = OffsetW;
  localparam int unsigned ModuleLsb = LocalCrystalW;

  typedef logic [TransW-1:0] trans_t;
  typedef logic [RingW-1:0] ring_t;

  // fields that travel with every item
  typedef struct packed {
    item_kind_e    kind;
    logic          epoch;
    logic          delayed;
    logic          to_list;
    logic          to_hist;
    crystal_t      crystal_a;
    crystal_t      crystal_b;
    time_t         open_time;
    switch_flags_t flags;
    logic          late;
  } carry_t;

  logic                         accept;
  logic                         ready_q;

  // orientation registers
  logic                         valid1_q;
  carry_t                       carry1_q;
  logic                         negate1_q;
  logic                         same1_q;
  logic        [      SumW-1:0] sum1_q;
  trans_t                       diff1_q;
  logic signed [       DtW-1:0] dt1_q;

  // wrap registers
  logic                         valid2_q;
  carry_t                       carry2_q;
  logic                         same2_q;
  logic        [     ViewW-1:0] view2_q;
  logic        [      SumW-1:0] diff2_q;
  logic signed [       DtW-1:0] dt2_q;

  // radial, ring and tof sum registers
  logic                         valid3_q;
  carry_t                       carry3_q;
  logic                         same3_q;
  logic        [     ViewW-1:0] view3_q;
  logic signed [RadialRawW-1:0] radial3_q;
  logic        [SpanIndexW-1:0] span_index3_q;
  logic        [       RingW:0] ring_sum3_q;
  logic signed [   TofSumW-1:0] tof_sum3_q;

  // range check and span registers
  logic                         valid4_q;
  carry_t                       carry4_q;
  logic        [     ViewW-1:0] view4_q;
  logic        [   RadialW-1:0] radial4_q;
  logic                         radial_bad4_q;
  logic                         span_bad4_q;
  logic        [  SegmentW-1:0] segment4_q;
  logic        [    PlaneW-1:0] plane_base4_q;
  logic        [       RingW:0] ring_sum4_q;
  logic        [   TofSumW-2:0] tof_offset4_q;

  // partial product registers
  logic                         valid5_q;
  carry_t                       carry5_q;
  logic        [     ViewW-1:0] view5_q;
  logic        [   RadialW-1:0] radial5_q;
  logic                         radial_bad5_q;
  logic                         span_bad5_q;
  logic        [  SegmentW-1:0] segment5_q;
  logic        [    PlaneW-1:0] plane5_q;
  logic        [  PartialW-1:0] product_low5_q;
  logic        [  PartialW-1:0] product_high5_q;
  logic        [      TofW-1:0] tof_limit5_q;

  // product sum registers
  logic                         valid6_q;
  carry_t                       carry6_q;
  logic        [     ViewW-1:0] view6_q;
  logic        [   RadialW-1:0] radial6_q;
  logic                         radial_bad6_q;
  logic                         span_bad6_q;
  logic        [  SegmentW-1:0] segment6_q;
  logic        [    PlaneW-1:0] plane6_q;
  logic        [   TofRawW-1:0] tof_raw6_q;
  logic        [      TofW-1:0] tof_limit6_q;

  assign accept = in_valid_i && in_ready_o;

  // orientation
  logic   is_event_in;
  trans_t trans_a_in;
  trans_t trans_b_in;
  logic   swap_in;
  carry_t carry_in;

  always_comb begin
    is_event_in = (in_i.kind == ItemSingle);
    trans_a_in = {in_i.crystal_a[CrystalW-1:ModuleLsb], in_i.crystal_a[OffsetW-1:0]};
    trans_b_in = {in_i.crystal_b[CrystalW-1:ModuleLsb], in_i.crystal_b[OffsetW-1:0]};
    swap_in = is_event_in && ({trans_a_in, in_i.crystal_a[RingLsb+:RingW]} >
                              KeyW'({trans_b_in, in_i.crystal_b[RingLsb+:RingW]}));

    carry_in.kind = in_i.kind;
    carry_in.epoch = in_i.epoch;
    carry_in.delayed = in_i.delayed;
    carry_in.crystal_a = swap_in ? in_i.crystal_b : in_i.crystal_a;
    carry_in.crystal_b = swap_in ? in_i.crystal_a : in_i.crystal_b;
    carry_in.open_time = in_i.open_time;
    carry_in.flags = in_i.flags;
    carry_in.late = in_i.late;
    if (is_event_in) begin
      carry_in.to_list = in_i.delayed ? bank_i[in_i.epoch].list_delayed_en :
          bank_i[in_i.epoch].list_prompt_en;
      carry_in.to_hist = in_i.delayed ? bank_i[in_i.epoch].hist_delayed_en :
          bank_i[in_i.epoch].hist_prompt_en;
    end else begin
      carry_in.to_list = 1'b1;
      carry_in.to_hist = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    carry1_q <= carry_in;
    negate1_q <= swap_in;
    same1_q <= (trans_a_in == trans_b_in);
    sum1_q <= SumW'(trans_a_in) + SumW'(trans_b_in);
    diff1_q <= swap_in ? trans_a_in - trans_b_in : trans_b_in - trans_a_in;
    dt1_q <= in_i.dt;
  end

  // wrap past half a ring
  logic wrap1;

  assign wrap1 = sum1_q[SumW-1] && (carry1_q.kind == ItemSingle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    carry2_q <= carry1_q;
    if (wrap1) begin
      carry2_q.crystal_a <= carry1_q.crystal_b;
      carry2_q.crystal_b <= carry1_q.crystal_a;
    end
    same2_q <= same1_q;
    view2_q <= sum1_q[SumW-2:1];
    diff2_q <= wrap1 ? SumW'(TransPerRing) - SumW'(diff1_q) : SumW'(diff1_q);
    dt2_q   <= (negate1_q ^ wrap1) ? -dt1_q : dt1_q;
  end

  // radial, ring difference, tof offset
  ring_t ring_a2;
  ring_t ring_b2;

  assign ring_a2 = carry2_q.crystal_a[RingLsb+:RingW];
  assign ring_b2 = carry2_q.crystal_b[RingLsb+:RingW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    carry3_q <= carry2_q;
    same3_q <= same2_q;
    view3_q <= view2_q;
    radial3_q <= RadialRawW'(diff2_q) + RadialRawW'(bank_i[carry2_q.epoch].radial_half) -
        RadialRawW'(TransPerRing / 2);
    span_index3_q <= SpanIndexW'(ring_b2) - SpanIndexW'(ring_a2) + SpanIndexW'(Rings - 1);
    ring_sum3_q <= (RingW + 1)'(ring_a2) + (RingW + 1)'(ring_b2);
    tof_sum3_q <= TofSumW'(dt2_q) + $signed(TofSumW'(bank_i[carry2_q.epoch].tof_half));
  end

  // range checks and span lookup
  logic        [RadialHalfW-1:0] radial_half3;
  span_entry_t                   span3;

  assign radial_half3 = bank_i[carry3_q.epoch].radial_half;

  fc_lor_span #(
      .Entries(SpanTableEntries)
  ) u_span (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lookup_bank_i (carry3_q.epoch),
      .lookup_index_i(span_index3_q),
      .lookup_o      (span3),
      .table_bus_i   (table_bus_i),
      .table_copy_i  (table_copy_i),
      .table_read_o  (span_read_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    carry4_q <= carry3_q;
    view4_q <= view3_q;
    radial4_q <= radial3_q[RadialW-1:0];
    radial_bad4_q <= same3_q || radial3_q[RadialRawW-1] ||
        (radial3_q[RadialRawW-2:0] >= (RadialRawW - 1)'({radial_half3, 1'b0}));
    span_bad4_q <= !span3.valid;
    segment4_q <= span3.segment;
    plane_base4_q <= span3.plane_base;
    ring_sum4_q <= ring_sum3_q;
    tof_offset4_q <= tof_sum3_q[TofSumW-1] ? '0 : tof_sum3_q[TofSumW-2:0];
  end

  // partial products and plane
  logic [ TofBinsW-1:0] tof_bins4;
  logic [TofRecipW-1:0] tof_recip4;

  assign tof_bins4  = bank_i[carry4_q.epoch].tof_bins;
  assign tof_recip4 = bank_i[carry4_q.epoch].tof_recip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
    end else begin
      valid5_q <= valid4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    carry5_q <= carry4_q;
    view5_q <= view4_q;
    radial5_q <= radial4_q;
    radial_bad5_q <= radial_bad4_q;
    span_bad5_q <= span_bad4_q;
    segment5_q <= segment4_q;
    plane5_q <= plane_base4_q + PlaneW'(ring_sum4_q);
    product_low5_q <= PartialW'(tof_offset4_q) * PartialW'(tof_recip4[HalfRecipW-1:0]);
    product_high5_q <= PartialW'(tof_offset4_q) * PartialW'(tof_recip4[TofRecipW-1:HalfRecipW]);
    if (tof_bins4 == '0) begin
      tof_limit5_q <= '0;
    end else if (tof_bins4 > TofBinsW'(1 << TofW)) begin
      tof_limit5_q <= '1;
    end else begin
      tof_limit5_q <= TofW'(tof_bins4 - 1'b1);
    end
  end

  // product sum
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid6_q <= 1'b0;
    end else begin
      valid6_q <= valid5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    carry6_q <= carry5_q;
    view6_q <= view5_q;
    radial6_q <= radial5_q;
    radial_bad6_q <= radial_bad5_q;
    span_bad6_q <= span_bad5_q;
    segment6_q <= segment5_q;
    plane6_q <= plane5_q;
    tof_raw6_q <= TofRawW'((TofProductW'(product_low5_q) + {product_high5_q, HalfRecipW'(0)}) >>
                          TofShift);
    tof_limit6_q <= tof_limit5_q;
  end

  // clamp and route
  logic       is_event6;
  logic       passed6;
  logic       push_list;
  logic       push_hist;
  lor_event_t result;

  always_comb begin
    is_event6 = (carry6_q.kind == ItemSingle);
    passed6 = !radial_bad6_q && !span_bad6_q;
    push_list = valid6_q && (!is_event6 || (passed6 && carry6_q.to_list));
    push_hist = valid6_q && (!is_event6 || (passed6 && carry6_q.to_hist));

    result.kind = carry6_q.kind;
    result.epoch = carry6_q.epoch;
    result.delayed = carry6_q.delayed;
    result.to_list = carry6_q.to_list;
    result.to_hist = carry6_q.to_hist;
    result.crystal_a = carry6_q.crystal_a;
    result.crystal_b = carry6_q.crystal_b;
    result.open_time = carry6_q.open_time;
    result.flags = carry6_q.flags;
    result.late = carry6_q.late;
    if (is_event6) begin
      result.tof = (tof_raw6_q > TofRawW'(tof_limit6_q)) ? tof_limit6_q : tof_raw6_q[TofW-1:0];
      result.view = view6_q;
      result.radial = radial6_q;
      result.plane = plane6_q;
      result.segment = segment6_q;
    end else begin
      result.tof = '0;
      result.view = '0;
      result.radial = '0;
      result.plane = '0;
      result.segment = '0;
    end
  end

  // output queues
  logic               list_push_ready;
  logic               hist_push_ready;
  logic [CreditW-1:0] list_count;
  logic [CreditW-1:0] hist_count;

  fc_fifo #(
      .T    (lor_event_t),
      .Depth(OutDepth)
  ) u_list_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_list),
      .in_ready_o (list_push_ready),
      .in_data_i  (result),
      .out_valid_o(list_valid_o),
      .out_ready_i(list_ready_i),
      .out_data_o (list_o),
      .count_o    (list_count)
  );

  fc_fifo #(
      .T    (lor_event_t),
      .Depth(OutDepth)
  ) u_hist_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_hist),
      .in_ready_o (hist_push_ready),
      .in_data_i  (result),
      .out_valid_o(hist_valid_o),
      .out_ready_i(hist_ready_i),
      .out_data_o (hist_o),
      .count_o    (hist_count)
  );

  // credits
  // Every accepted item holds a slot in both queues until it leaves or is
  // dropped, so the pipeline never stalls and the input ready is a register.
  logic [CreditW-1:0] list_credit_q;
  logic [CreditW-1:0] list_credit_d;
  logic [CreditW-1:0] hist_credit_q;
  logic [CreditW-1:0] hist_credit_d;
  logic               list_pop;
  logic               hist_pop;

  assign list_pop = list_valid_o && list_ready_i;
  assign hist_pop = hist_valid_o && hist_ready_i;

  always_comb begin
    list_credit_d = list_credit_q + CreditW'(accept) - CreditW'(valid6_q && !push_list) -
        CreditW'(list_pop);
    hist_credit_d = hist_credit_q + CreditW'(accept) - CreditW'(valid6_q && !push_hist) -
        CreditW'(hist_pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_credit_q <= '0;
      hist_credit_q <= '0;
      ready_q <= 1'b0;
    end else begin
      list_credit_q <= list_credit_d;
      hist_credit_q <= hist_credit_d;
      ready_q <= (list_credit_d < CreditW'(OutDepth)) && (hist_credit_d < CreditW'(OutDepth));
    end
  end

  assign in_ready_o = ready_q;

  // counters
  count_step_t count_radial_q;
  count_step_t count_ring_q;
  count_step_t count_prompt_q;
  count_step_t count_delayed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_radial_q <= '0;
      count_ring_q <= '0;
      count_prompt_q <= '0;
      count_delayed_q <= '0;
    end else begin
      count_radial_q <= CountStepW'(valid6_q && is_event6 && radial_bad6_q);
      count_ring_q <= CountStepW'(valid6_q && is_event6 && !radial_bad6_q && span_bad6_q);
      count_prompt_q <= CountStepW'(valid6_q && is_event6 && passed6 && !carry6_q.delayed);
      count_delayed_q <= CountStepW'(valid6_q && is_event6 && passed6 && carry6_q.delayed);
    end
  end

  assign count_radial_o = count_radial_q;
  assign count_ring_o = count_ring_q;
  assign count_prompt_o = count_prompt_q;
  assign count_delayed_o = count_delayed_q;

  `FC_ASSERT_HANDSHAKE(lor_in, in_valid_i, in_ready_o, in_i)
  `FC_ASSERT_HANDSHAKE(lor_list, list_valid_o, list_ready_i, list_o)
  `FC_ASSERT_HANDSHAKE(lor_hist, hist_valid_o, hist_ready_i, hist_o)
  `FC_ASSERT(lor_list_room, push_list |-> list_push_ready)
  `FC_ASSERT(lor_hist_room, push_hist |-> hist_push_ready)
  `FC_ASSERT(lor_list_credit, list_credit_q <= CreditW'(OutDepth) && list_count <= list_credit_q)
  `FC_ASSERT(lor_hist_credit, hist_credit_q <= CreditW'(OutDepth) && hist_count <= hist_credit_q)
  `FC_ASSERT(lor_list_routed, list_valid_o |-> list_o.kind == ItemToken || list_o.to_list)
  `FC_ASSERT(lor_hist_routed, hist_valid_o |-> hist_o.kind == ItemToken || hist_o.to_hist)
  `FC_ASSERT(lor_token_both, valid6_q && !is_event6 |-> push_list && push_hist)
  `FC_ASSERT(lor_tof_range, push_list && is_event6 |-> result.tof <= tof_limit6_q)
  `FC_ASSERT_KNOWN(lor_list_valid, list_valid_o)
  `FC_ASSERT_KNOWN(lor_hist_valid, hist_valid_o)

endmodule
