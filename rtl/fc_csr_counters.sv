module fc_csr_counters
  import fc_pkg::*;
#(
    parameter int unsigned NumLinks = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // event sources
    input link_stat_t  [NumLinks-1:0] link_stat_i,
    input unit_count_t                unit_count_i,
    input logic        [   StatW-1:0] hist_lost_i,
    input logic                       list_error_i,
    input logic                       hist_error_i,

    // snapshot
    input  logic                              snapshot_i,
    output logic [NumCounters-1:0][StatW-1:0] count_o,
    output logic [   NumLinks-1:0][StatW-1:0] link_singles_o,
    output logic [   NumLinks-1:0][StatW-1:0] link_loss_o,

    output logic link_error_o
);

  `include "fc_assert.svh"

  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (NumLinks + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupSumW = $clog2(GroupSize + 1);
  localparam int unsigned AmountW = $clog2(MaxLinks + 1);
  localparam int unsigned LinkReasons = 6;
  localparam int unsigned LossW = 2;

  typedef logic [AmountW-1:0] amount_t;
  typedef logic [LossW-1:0] loss_t;

  // global counter fed by each link reason
  localparam int unsigned ReasonCounter[LinkReasons] = '{
      CntFormat,
      CntNoReference,
      CntBadCrystal,
      CntLate,
      CntOutOfOrder,
      CntLinkDisabled
  };

  // every input passes the same number of stages, so one snapshot cuts all counters at the same
  // input cycle and an event still in flight lands in the next snapshot

  // stage 1, input registers
  link_stat_t  [NumLinks-1:0] stat_q;
  unit_count_t                unit_q;
  logic        [   StatW-1:0] lost_q;
  logic        [         1:0] error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q  <= '0;
      unit_q  <= '0;
      lost_q  <= '0;
      error_q <= '0;
    end else begin
      stat_q  <= link_stat_i;
      unit_q  <= unit_count_i;
      lost_q  <= hist_lost_i;
      error_q <= {list_error_i, hist_error_i};
    end
  end

  // reasons and drops of each link
  logic [NumLinks-1:0][LinkReasons-1:0] reasons;
  logic [NumLinks-1:0]                  dropped;
  logic [NumLinks-1:0]                  flushed;

  always_comb begin
    for (int unsigned link = 0; link < NumLinks; link++) begin
      reasons[link] = {
        stat_q[link].disabled,
        stat_q[link].out_of_order,
        stat_q[link].late,
        stat_q[link].bad_crystal,
        stat_q[link].no_reference,
        stat_q[link].format
      };
      dropped[link] = |reasons[link][LinkReasons-2:0];
      flushed[link] = stat_q[link].flushed;
    end
  end

  // stage 2, popcounts of groups of links
  logic        [LinkReasons-1:0][Groups-1:0][GroupSumW-1:0] group_sum_d;
  logic        [LinkReasons-1:0][Groups-1:0][GroupSumW-1:0] group_sum_q;
  logic        [   NumLinks-1:0]                            singles_step2_q;
  loss_t       [   NumLinks-1:0]                            loss_step2_q;
  unit_count_t                                              unit2_q;
  logic        [      StatW-1:0]                            lost2_q;
  logic        [            1:0]                            error2_q;
  logic                                                     link_error_q;

  always_comb begin
    group_sum_d = '0;
    for (int unsigned link = 0; link < NumLinks; link++) begin
      for (int unsigned reason = 0; reason < LinkReasons; reason++) begin
        group_sum_d[reason][link/GroupSize] += GroupSumW'(reasons[link][reason]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_sum_q <= '0;
      singles_step2_q <= '0;
      loss_step2_q <= '0;
      unit2_q <= '0;
      lost2_q <= '0;
      error2_q <= '0;
      link_error_q <= 1'b0;
    end else begin
      group_sum_q <= group_sum_d;
      for (int unsigned link = 0; link < NumLinks; link++) begin
        singles_step2_q[link] <= stat_q[link].accepted;
        loss_step2_q[link] <= LossW'(dropped[link]) + LossW'(flushed[link]);
      end
      unit2_q <= unit_q;
      lost2_q <= lost_q;
      error2_q <= error_q;
      link_error_q <= |dropped;
    end
  end

  // stage 3, amount per counter
  amount_t [NumCounters-1:0] amount_d;
  amount_t [NumCounters-1:0] amount_q;
  logic    [      StatW-1:0] lost3_q;
  logic    [   NumLinks-1:0] singles_step3_q;
  loss_t   [   NumLinks-1:0] loss_step3_q;

  always_comb begin
    amount_d = '0;
    amount_d[CntMerged] = AmountW'(unit2_q.merged);
    amount_d[CntEnergyWindow] = AmountW'(unit2_q.energy_window);
    amount_d[CntDead] = AmountW'(unit2_q.dead);
    amount_d[CntPileup] = AmountW'(unit2_q.pileup);
    amount_d[CntReorderDrop] = AmountW'(unit2_q.reorder_drop);
    amount_d[CntPromptOver] = AmountW'(unit2_q.prompt_over);
    amount_d[CntDelayedOver] = AmountW'(unit2_q.delayed_over);
    amount_d[CntHistoryLost] = AmountW'(unit2_q.history_lost);
    amount_d[CntFovReject] = AmountW'(unit2_q.fov_reject);
    amount_d[CntRadialReject] = AmountW'(unit2_q.radial_reject);
    amount_d[CntRingReject] = AmountW'(unit2_q.ring_reject);
    amount_d[CntPrompts] = AmountW'(unit2_q.prompts);
    amount_d[CntDelayeds] = AmountW'(unit2_q.delayeds);
    amount_d[CntRecords] = AmountW'(unit2_q.records);
    amount_d[CntRecordsDrop] = AmountW'(unit2_q.records_drop);
    amount_d[CntRecordsLost] = AmountW'(unit2_q.records_lost);
    amount_d[CntHistIncr] = AmountW'(unit2_q.hist_incr);
    amount_d[CntHistSat] = AmountW'(unit2_q.hist_sat);
    for (int unsigned reason = 0; reason < LinkReasons; reason++) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        amount_d[ReasonCounter[reason]] += AmountW'(group_sum_q[reason][group]);
      end
    end
    amount_d[CntAxiError] = AmountW'(error2_q[0]) + AmountW'(error2_q[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amount_q <= '0;
      lost3_q <= '0;
      singles_step3_q <= '0;
      loss_step3_q <= '0;
    end else begin
      amount_q <= amount_d;
      lost3_q <= lost2_q;
      singles_step3_q <= singles_step2_q;
      loss_step3_q <= loss_step2_q;
    end
  end

  // stage 4, counters
  logic [NumCounters-1:0][StatW-1:0] count_q;
  logic [NumLinks-1:0][StatW-1:0]    singles_q;
  logic [NumLinks-1:0][StatW-1:0]    loss_q;
  logic [NumCounters-1:0][StatW-1:0] count_snap_q;
  logic [NumLinks-1:0][StatW-1:0]    singles_snap_q;
  logic [NumLinks-1:0][StatW-1:0]    loss_snap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      singles_q <= '0;
      loss_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NumCounters; index++) begin
        if (index == CntHistLost) begin
          count_q[index] <= count_q[index] + lost3_q;
        end else begin
          count_q[index] <= count_q[index] + StatW'(amount_q[index]);
        end
      end
      for (int unsigned link = 0; link < NumLinks; link++) begin
        singles_q[link] <= singles_q[link] + StatW'(singles_step3_q[link]);
        loss_q[link] <= loss_q[link] + StatW'(loss_step3_q[link]);
      end
    end
  end

  // snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_snap_q <= '0;
      singles_snap_q <= '0;
      loss_snap_q <= '0;
    end else if (snapshot_i) begin
      count_snap_q <= count_q;
      singles_snap_q <= singles_q;
      loss_snap_q <= loss_q;
    end
  end

  assign count_o = count_snap_q;
  assign link_singles_o = singles_snap_q;
  assign link_loss_o = loss_snap_q;
  assign link_error_o = link_error_q;

  for (genvar link = 0; link < NumLinks; link++) begin : g_check
    `FC_ASSERT(one_beat_outcome, stat_q[link].accepted |-> !dropped[link])
  end

  // every counted outcome
  `FC_COVER(cov_count_format, amount_q[CntFormat] != '0)
  `FC_COVER(cov_count_no_reference, amount_q[CntNoReference] != '0)
  `FC_COVER(cov_count_bad_crystal, amount_q[CntBadCrystal] != '0)
  `FC_COVER(cov_count_late, amount_q[CntLate] != '0)
  `FC_COVER(cov_count_out_of_order, amount_q[CntOutOfOrder] != '0)
  `FC_COVER(cov_count_merged, amount_q[CntMerged] != '0)
  `FC_COVER(cov_count_energy_window, amount_q[CntEnergyWindow] != '0)
  `FC_COVER(cov_count_dead, amount_q[CntDead] != '0)
  `FC_COVER(cov_count_pileup, amount_q[CntPileup] != '0)
  `FC_COVER(cov_count_reorder_drop, amount_q[CntReorderDrop] != '0)
  `FC_COVER(cov_count_prompt_over, amount_q[CntPromptOver] != '0)
  `FC_COVER(cov_count_delayed_over, amount_q[CntDelayedOver] != '0)
  `FC_COVER(cov_count_history_lost, amount_q[CntHistoryLost] != '0)
  `FC_COVER(cov_count_fov_reject, amount_q[CntFovReject] != '0)
  `FC_COVER(cov_count_radial_reject, amount_q[CntRadialReject] != '0)
  `FC_COVER(cov_count_ring_reject, amount_q[CntRingReject] != '0)
  `FC_COVER(cov_count_prompts, amount_q[CntPrompts] != '0)
  `FC_COVER(cov_count_delayeds, amount_q[CntDelayeds] != '0)
  `FC_COVER(cov_count_records, amount_q[CntRecords] != '0)
  `FC_COVER(cov_count_records_drop, amount_q[CntRecordsDrop] != '0)
  `FC_COVER(cov_count_records_lost, amount_q[CntRecordsLost] != '0)
  `FC_COVER(cov_count_hist_incr, amount_q[CntHistIncr] != '0)
  `FC_COVER(cov_count_hist_sat, amount_q[CntHistSat] != '0)
  `FC_COVER(cov_count_hist_lost, lost3_q != '0)
  `FC_COVER(cov_count_axi_error, amount_q[CntAxiError] != '0)
  `FC_COVER(cov_count_link_disabled, amount_q[CntLinkDisabled] != '0)
  `FC_COVER(cov_count_link_singles, singles_step3_q != '0)
  `FC_COVER(cov_count_link_flushed, flushed != '0)

endmodule
