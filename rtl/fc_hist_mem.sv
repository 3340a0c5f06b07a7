module fc_hist_mem
  import fc_pkg::*;
#(
    parameter int unsigned Lines = HistLines,
    parameter int unsigned PendingDepth = 32,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned LineAddrW = AddrW - 5,
    localparam int unsigned LineW = $clog2(Lines)
) (
    input logic clk_i,
    input logic rst_ni,

    // memory
    output logic       aw_valid_o,
    output axi_addr_t  aw_o,
    input  logic       aw_ready_i,
    output logic       w_valid_o,
    output axi_wdata_t w_o,
    input  logic       w_ready_i,
    input  logic       b_valid_i,
    input  axi_bresp_t b_i,
    output logic       b_ready_o,
    output logic       ar_valid_o,
    output axi_addr_t  ar_o,
    input  logic       ar_ready_i,
    input  logic       r_valid_i,
    input  axi_rdata_t r_i,
    output logic       r_ready_o,

    // buffered responses
    output logic       r_valid_o,
    output axi_rdata_t r_o,
    input  logic       r_take_i,
    output logic       b_valid_o,
    output axi_bresp_t b_o,
    input  logic       b_take_i,

    // write-back, with its data from the execute stage a cycle later
    input  logic                 write_push_i,
    input  logic [LineAddrW-1:0] write_addr_i,
    input  logic [ AxiDataW-1:0] write_data_i,
    output logic                 write_queue_room_o,

    // fills
    input  logic                 fill_push_i,
    input  logic [    LineW-1:0] fill_line_i,
    output logic [    LineW-1:0] fill_head_o,
    input  logic [LineAddrW-1:0] fill_addr_i,
    input  logic                 fill_blocked_i
);

  `include "fc_assert.svh"

  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [LineW-1:0] line_t;

  typedef struct packed {
    line_addr_t          addr;
    logic [AxiDataW-1:0] data;
  } write_entry_t;

  logic                           r_buffer_ready;
  logic                           b_buffer_ready;
  logic                           push_q;
  line_addr_t                     push_addr_q;
  logic                           queue_in_valid;
  logic                           queue_in_ready;
  write_entry_t                   queue_in;
  logic                           queue_out_valid;
  logic                           queue_out_ready;
  write_entry_t                   queue_out;
  logic         [QueueCountW-1:0] queue_count;
  logic                           aw_sent_q;
  logic                           w_sent_q;
  logic                           aw_done;
  logic                           w_done;
  logic                           fill_in_ready;
  logic                           fill_head_valid;
  logic                           fill_head_ready;
  line_t                          fill_head;
  logic                           ar_valid_q;
  axi_addr_t                      ar_q;

  // every response is taken in the cycle it is offered, and the buffers cannot fill because fill
  // returns have the first claim on the decide stage and responses never outnumber the list
  assign r_ready_o = rst_ni;
  assign b_ready_o = rst_ni;

  // memory responses enter through registered buffers
  fc_fifo #(
      .T    (axi_rdata_t),
      .Depth(2)
  ) u_r_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (r_valid_i),
      .in_ready_o (r_buffer_ready),
      .in_data_i  (r_i),
      .out_valid_o(r_valid_o),
      .out_ready_i(r_take_i),
      .out_data_o (r_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // the fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  fc_fifo #(
      .T    (axi_bresp_t),
      .Depth(PendingDepth)
  ) u_b_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b_valid_i),
      .in_ready_o (b_buffer_ready),
      .in_data_i  (b_i),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_take_i),
      .out_data_o (b_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // the fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= write_push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    push_addr_q <= write_addr_i;
  end

  assign write_queue_room_o = (queue_count + QueueCountW'(push_q)) < QueueCountW'(QueueDepth);

  // write queue, address and data leave together so W follows AW
  assign queue_in_valid = push_q;
  assign queue_in = '{addr: push_addr_q, data: write_data_i};

  fc_fifo #(
      .T    (write_entry_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (queue_in_valid),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_out_valid),
      .out_ready_i(queue_out_ready),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  assign aw_valid_o = queue_out_valid && !aw_sent_q;
  assign aw_o = '{id: HistWriteId, addr: AddrW'({queue_out.addr, 5'b0}), len: '0};
  assign w_valid_o = queue_out_valid && !w_sent_q;
  assign w_o = '{data: queue_out.data, strb: '1, last: 1'b1};
  assign aw_done = aw_sent_q || (aw_valid_o && aw_ready_i);
  assign w_done = w_sent_q || (w_valid_o && w_ready_i);
  assign queue_out_ready = queue_out_valid && aw_done && w_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else if (queue_out_ready) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      aw_sent_q <= aw_done;
      w_sent_q  <= w_done;
    end
  end

  // fill requests wait while a write of their address is outstanding
  fc_fifo #(
      .T    (line_t),
      .Depth(Lines)
  ) u_fills (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fill_push_i),
      .in_ready_o (fill_in_ready),
      .in_data_i  (fill_line_i),
      .out_valid_o(fill_head_valid),
      .out_ready_i(fill_head_ready),
      .out_data_o (fill_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // the fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fill_head_ready = fill_head_valid && !fill_blocked_i && (!ar_valid_q || ar_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (fill_head_ready) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_head_ready) begin
      ar_q <= '{id: AxiIdW'(fill_head), addr: AddrW'({fill_addr_i, 5'b0}), len: '0};
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;
  assign fill_head_o = fill_head;

  // channels
  `FC_ASSERT_HANDSHAKE(hist_aw, aw_valid_o, aw_ready_i, aw_o)
  `FC_ASSERT_HANDSHAKE(hist_w, w_valid_o, w_ready_i, w_o)
  `FC_ASSERT_HANDSHAKE(hist_ar, ar_valid_o, ar_ready_i, ar_o)

  // room
  `FC_ASSERT(hist_r_room, r_valid_i |-> r_buffer_ready)
  `FC_ASSERT(hist_b_room, b_valid_i |-> b_buffer_ready)
  `FC_ASSERT(hist_queue_room, queue_in_valid |-> queue_in_ready)
  `FC_ASSERT(hist_fill_room, fill_push_i |-> fill_in_ready)

  // no fill leaves while a write of its address is pending
  `FC_ASSERT(hist_fill_clear, fill_head_ready |-> !fill_blocked_i)

endmodule
