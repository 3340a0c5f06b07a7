module fc_csr_irq
  import fc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // sources
    input logic       switch_done_i,
    input logic       frame_done_i,
    input logic       late_arm_i,
    input logic       ring_level_i,
    input logic       ring_full_i,
    input logic       marker_lost_i,
    input logic       link_error_i,
    input axi_error_t list_error_i,
    input axi_error_t hist_error_i,

    // register side
    input  logic       [NumIrqs-1:0] clear_i,
    input  logic       [NumIrqs-1:0] enable_i,
    output logic       [NumIrqs-1:0] raw_o,
    output axi_error_t               error_o,

    output logic irq_o
);

  `include "fc_assert.svh"

  logic       [NumIrqs-1:0] irq_set;
  logic       [NumIrqs-1:0] irq_raw_q;
  logic                     irq_q;
  axi_error_t               error_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqSwitchDone] = switch_done_i;
    irq_set[IrqFrameDone] = frame_done_i;
    irq_set[IrqLateArm] = late_arm_i;
    irq_set[IrqRingLevel] = ring_level_i;
    irq_set[IrqRingFull] = ring_full_i;
    irq_set[IrqMarkerLost] = marker_lost_i;
    irq_set[IrqAxiError] = list_error_i.valid || hist_error_i.valid;
    irq_set[IrqLinkError] = link_error_i;
  end

  // a source set in the cycle of its clear stays set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_raw_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_raw_q <= (irq_raw_q & ~clear_i) | irq_set;
      irq_q <= |(irq_raw_q & enable_i);
    end
  end

  // last axi error, list mode first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else if (list_error_i.valid) begin
      error_q <= list_error_i;
    end else if (hist_error_i.valid) begin
      error_q <= hist_error_i;
    end
  end

  assign raw_o   = irq_raw_q;
  assign error_o = error_q;
  assign irq_o   = irq_q;

  `FC_COVER(cov_irq_switch_done, irq_set[IrqSwitchDone])
  `FC_COVER(cov_irq_frame_done, irq_set[IrqFrameDone])
  `FC_COVER(cov_irq_late_arm, irq_set[IrqLateArm])
  `FC_COVER(cov_irq_ring_level, irq_set[IrqRingLevel])
  `FC_COVER(cov_irq_ring_full, irq_set[IrqRingFull])
  `FC_COVER(cov_irq_marker_lost, irq_set[IrqMarkerLost])
  `FC_COVER(cov_irq_axi_error, irq_set[IrqAxiError])
  `FC_COVER(cov_irq_link_error, irq_set[IrqLinkError])
  `FC_COVER(cov_irq_set_and_clear, |(irq_set & clear_i))

endmodule
