module fc_hist_exec
  import fc_pkg::*;
#(
    parameter  int unsigned Lines = HistLines,
    localparam int unsigned LineW = $clog2(Lines),
    localparam int unsigned SlotW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // operation from the decide stage, with its line read in the same cycle
    input logic                op_valid_i,
    input logic                op_incr_i,
    input logic                op_alloc_i,
    input logic                op_merge_i,
    input logic [   LineW-1:0] op_line_i,
    input logic [   SlotW-1:0] op_slot_i,
    input logic [AxiDataW-1:0] op_fill_i,

    // the line before the operation, or the merged line after a fill, one cycle later
    output logic        [AxiDataW-1:0] line_o,
    output count_step_t                count_sat_o
);

  `include "fc_assert.svh"

  localparam int unsigned SumW = CounterW + 1;
  localparam int unsigned QuadW = SumW + 2;
  localparam int unsigned TotalW = QuadW + 2;
  localparam int unsigned SatDrainMax = 6;
  localparam logic [CounterW-1:0] CounterMax = '1;

  // The array keeps at least 32 rows, the depth of the smallest register file macro, so that a
  // build with fewer lines still holds it in macros and not in thousands of flops.
  localparam int unsigned DataDepth = (Lines < 32) ? 32 : Lines;
  localparam int unsigned DataAddrW = $clog2(DataDepth);

  typedef logic [LineW-1:0] line_t;
  typedef logic [CountersPerLine-1:0][CounterW-1:0] line_data_t;

  logic                      valid_q;
  logic                      incr_q;
  logic                      alloc_q;
  logic                      merge_q;
  line_t                     line_q;
  logic       [   SlotW-1:0] slot_q;
  line_data_t                fill_q;
  line_data_t                read_data;
  line_data_t                old;
  line_data_t                result;
  logic                      write;
  logic                      sat;
  logic       [CounterW-1:0] counter;
  logic       [    SumW-1:0] sum            [CountersPerLine];
  logic                      bypass_valid_q;
  line_t                     bypass_line_q;
  line_data_t                bypass_data_q;

  // saturation of merged fills
  logic                      merge_valid_q;
  logic       [    SumW-1:0] merge_sum_q    [CountersPerLine];
  logic                      excess_valid_q;
  logic       [    SumW-1:0] excess_q       [CountersPerLine];
  logic                      quad_valid_q;
  logic       [   QuadW-1:0] quad_q         [              4];
  logic                      total_valid_q;
  logic       [  TotalW-1:0] total_q;
  logic       [   StatW-1:0] sat_backlog_q;
  logic       [         2:0] sat_drain;
  logic                      sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      bypass_valid_q <= 1'b0;
    end else begin
      valid_q <= op_valid_i;
      if (write) begin
        bypass_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    incr_q  <= op_incr_i;
    alloc_q <= op_alloc_i;
    merge_q <= op_merge_i;
    line_q  <= op_line_i;
    slot_q  <= op_slot_i;
    if (op_merge_i) begin
      fill_q <= op_fill_i;
    end
    if (write) begin
      bypass_line_q <= line_q;
      bypass_data_q <= result;
    end
  end

  // line data array
  fc_ram_1r1w #(
      .Depth(DataDepth),
      .Width(AxiDataW)
  ) u_data (
      .clk_i       (clk_i),
      .write_i     (write),
      .write_addr_i(DataAddrW'(line_q)),
      .write_data_i(result),
      .read_i      (op_valid_i),
      .read_addr_i (DataAddrW'(op_line_i)),
      .read_data_o (read_data)
  );

  // the array returns the old word when a line is read in the cycle it is written, so the
  // last write is kept and used in its place
  assign old = (bypass_valid_q && bypass_line_q == line_q) ? bypass_data_q : read_data;
  assign line_o = merge_q ? result : old;

  always_comb begin
    result = old;
    write = 1'b0;
    sat = 1'b0;
    counter = old[slot_q];
    for (int slot = 0; slot < CountersPerLine; slot++) begin
      sum[slot] = SumW'(old[slot]) + SumW'(fill_q[slot]);
    end
    if (valid_q) begin
      if (incr_q) begin
        write = 1'b1;
        if (counter == CounterMax) begin
          sat = 1'b1;
        end else begin
          result[slot_q] = counter + 1'b1;
        end
      end else if (alloc_q) begin
        write = 1'b1;
        result = '0;
        result[slot_q] = CounterW'(1);
      end else if (merge_q) begin
        write = 1'b1;
        for (int slot = 0; slot < CountersPerLine; slot++) begin
          result[slot] = sum[slot][CounterW] ? CounterMax : sum[slot][CounterW-1:0];
        end
      end
    end
  end

  // increments that found a full counter while the fill was away
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
      excess_valid_q <= 1'b0;
      quad_valid_q <= 1'b0;
      total_valid_q <= 1'b0;
      sat_backlog_q <= '0;
      sat_q <= 1'b0;
    end else begin
      merge_valid_q <= valid_q && merge_q;
      excess_valid_q <= merge_valid_q;
      quad_valid_q <= excess_valid_q;
      total_valid_q <= quad_valid_q;
      sat_backlog_q <= sat_backlog_q + (total_valid_q ? StatW'(total_q) : '0) - StatW'(sat_drain);
      sat_q <= sat;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < CountersPerLine; slot++) begin
      merge_sum_q[slot] <= sum[slot];
      // a sum past the maximum exceeds it by its low bits plus one
      excess_q[slot] <= merge_sum_q[slot][CounterW] ? SumW'(merge_sum_q[slot][CounterW-1:0]) + 1'b1
                                                    : '0;
    end
    for (int quad = 0; quad < 4; quad++) begin
      quad_q[quad] <= QuadW'(excess_q[4*quad]) + QuadW'(excess_q[4*quad+1]) +
          QuadW'(excess_q[4*quad+2]) + QuadW'(excess_q[4*quad+3]);
    end
    total_q <= TotalW'(quad_q[0]) + TotalW'(quad_q[1]) + TotalW'(quad_q[2]) + TotalW'(quad_q[3]);
  end

  // up to six a cycle, so the sum with a saturated hit fits the count step
  assign sat_drain   = (sat_backlog_q > StatW'(SatDrainMax)) ? 3'(SatDrainMax) : sat_backlog_q[2:0];
  assign count_sat_o = count_step_t'(sat_q) + count_step_t'(sat_drain);

  `FC_ASSERT(exec_one_op, op_valid_i |-> $onehot0({op_incr_i, op_alloc_i, op_merge_i}))

  `FC_COVER(cov_saturation, valid_q && incr_q && sat)
  `FC_COVER(cov_merge_saturation, total_valid_q && total_q != '0)

`ifndef SYNTHESIS
  // a copy of the array in flops checks that the bypass returns the latest write
  line_data_t             shadow_q         [Lines];
  logic       [Lines-1:0] shadow_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_written_q <= '0;
    end else if (write) begin
      shadow_written_q[line_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      shadow_q[line_q] <= result;
    end
  end

  `FC_ASSERT(exec_read_fresh, valid_q && shadow_written_q[line_q] |-> old == shadow_q[line_q])
  `FC_ASSERT(exec_data_written, valid_q && !alloc_q |-> shadow_written_q[line_q])
`endif

endmodule
