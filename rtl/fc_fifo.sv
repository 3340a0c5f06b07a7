module fc_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  T                  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output T                  out_data_o,
    output logic [CountW-1:0] count_o
);

  `include "fc_assert.svh"

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  T                  mem_q       [Depth];
  logic [  PtrW-1:0] read_ptr_q;
  logic [  PtrW-1:0] write_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              push;
  logic              pop;
  logic              full_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_ptr_q] <= in_data_i;
    end
  end

  // pointers and flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
    end else if (flush_i) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PtrW'(Depth - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PtrW'(Depth - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_d;
      full_q  <= (count_d == CountW'(Depth));
    end
  end

  assign in_ready_o = !full_q;
  assign out_valid_o = (count_q != '0);
  assign out_data_o = mem_q[read_ptr_q];
  assign count_o = count_q;

  `FC_ASSERT(fifo_no_overflow, push |-> count_q < CountW'(Depth))
  `FC_ASSERT(fifo_no_underflow, pop |-> count_q != '0)
  `FC_ASSERT(fifo_full_flag, full_q == (count_q == CountW'(Depth)))
  `FC_ASSERT(fifo_out_held, out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable
                            (out_data_o))
  `FC_ASSERT(fifo_count_range, count_q <= CountW'(Depth))

endmodule
