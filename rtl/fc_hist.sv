module fc_hist
  import fc_pkg::*;
#(
    parameter int unsigned Lines = HistLines,
    parameter int unsigned MaxFills = 24,
    parameter int unsigned PendingDepth = 32,
    parameter int unsigned InputDepth = 16,
    parameter int unsigned QueueDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // addressed events and tokens
    input  logic              in_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // crystals, time and list-mode fields do not reach the histogram
    input  lor_event_t        in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              in_ready_o,
    input  hist_bank_t  [1:0] bank_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the age limit is used here
    input  global_cfg_t       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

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

    // status
    output logic                    released_o,
    output logic                    frame_done_o,
    output axi_error_t              error_o,
    output count_step_t             count_incr_o,
    output count_step_t             count_sat_o,
    output logic        [StatW-1:0] lost_amount_o
);

  `include "fc_assert.svh"

  localparam int unsigned LineW = $clog2(Lines);
  localparam int unsigned LineAddrW = AddrW - 5;
  localparam int unsigned SlotW = 4;
  localparam int unsigned PendingCountW = $clog2(PendingDepth + 1);

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [SlotW-1:0] slot_t;

  typedef struct packed {
    item_kind_e         kind;
    logic               epoch;
    logic               delayed;
    logic               new_frame;
    logic [PlaneW-1:0]  plane;
    logic [ViewW-1:0]   view;
    logic [RadialW-1:0] radial;
    logic [TofW-1:0]    tof;
  } queued_t;

  // input queue
  logic                           fifo_in_valid;
  logic                           fifo_in_ready;
  logic                           fifo_out_valid;
  logic                           fifo_out_ready;
  queued_t                        fifo_in;
  queued_t                        fifo_out;
  lor_event_t                     fifo_item;

  // compare stage, the last register of the address pipeline
  logic                           c_valid;
  logic                           c_ready;
  item_kind_e                     c_kind;
  logic                           c_epoch;
  logic                           c_new_frame;
  line_addr_t                     c_line_addr;
  slot_t                          c_slot;

  // execute stage
  logic                           op_valid;
  logic                           op_incr;
  logic                           op_alloc;
  logic                           op_merge;
  line_t                          op_line;
  slot_t                          op_slot;
  logic       [     AxiDataW-1:0] line_data;

  // memory side
  logic                           r_valid;
  axi_rdata_t                     r_data;
  logic                           r_take;
  logic                           b_valid;
  axi_bresp_t                     b_data;
  logic                           b_take;
  logic                           write_push;
  line_addr_t                     write_addr;
  logic                           write_queue_room;
  logic                           fill_push;
  line_t                          fill_line;
  line_t                          fill_head;
  line_addr_t                     fill_addr;

  // pending-write list
  logic                           pending_push;
  line_addr_t                     pending_push_addr;
  logic       [        StatW-1:0] pending_push_carry;
  logic                           pending_push_owned;
  line_t                          pending_push_line;
  logic       [              1:0] pending_push_frame;
  logic                           pending_push_drain;
  logic                           pending_head_valid;
  line_addr_t                     pending_head_addr;
  logic       [        StatW-1:0] pending_head_carry;
  logic                           pending_head_owned;
  line_t                          pending_head_line;
  logic                           pending_close;
  logic                           pending_close_new_frame;
  logic                           pending_close_epoch;
  logic                           pending_disown;
  logic                           pending_any_drain;
  logic                           pending_match;
  logic       [PendingCountW-1:0] pending_count;

  // input queue, events not bound for the histogram are taken and dropped
  assign fifo_in_valid = in_valid_i && (in_i.kind == ItemToken || in_i.to_hist);
  assign in_ready_o = fifo_in_ready && rst_ni;

  assign fifo_in = '{
          kind: in_i.kind,
          epoch: in_i.epoch,
          delayed: in_i.delayed,
          new_frame: in_i.flags.new_frame,
          plane: in_i.plane,
          view: in_i.view,
          radial: in_i.radial,
          tof: in_i.tof
      };

  fc_fifo #(
      .T    (queued_t),
      .Depth(InputDepth)
  ) u_input (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // the fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    fifo_item = '0;
    fifo_item.kind = fifo_out.kind;
    fifo_item.epoch = fifo_out.epoch;
    fifo_item.delayed = fifo_out.delayed;
    fifo_item.flags.new_frame = fifo_out.new_frame;
    fifo_item.plane = fifo_out.plane;
    fifo_item.view = fifo_out.view;
    fifo_item.radial = fifo_out.radial;
    fifo_item.tof = fifo_out.tof;
  end

  fc_hist_addr u_addr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (fifo_out_valid),
      .in_ready_o     (fifo_out_ready),
      .in_i           (fifo_item),
      .bank_i         (bank_i),
      .out_valid_o    (c_valid),
      .out_ready_i    (c_ready),
      .out_kind_o     (c_kind),
      .out_epoch_o    (c_epoch),
      .out_new_frame_o(c_new_frame),
      .out_line_o     (c_line_addr),
      .out_slot_o     (c_slot)
  );

  fc_hist_lines #(
      .Lines       (Lines),
      .MaxFills    (MaxFills),
      .PendingDepth(PendingDepth)
  ) u_lines (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .c_valid_i                (c_valid),
      .c_ready_o                (c_ready),
      .c_kind_i                 (c_kind),
      .c_epoch_i                (c_epoch),
      .c_new_frame_i            (c_new_frame),
      .c_line_addr_i            (c_line_addr),
      .c_slot_i                 (c_slot),
      .age_cycles_i             (cfg_i.hist_age_cycles),
      .r_valid_i                (r_valid),
      .r_id_i                   (r_data.id),
      .r_resp_i                 (r_data.resp),
      .r_last_i                 (r_data.last),
      .r_take_o                 (r_take),
      .b_valid_i                (b_valid),
      .b_i                      (b_data),
      .b_take_o                 (b_take),
      .op_valid_o               (op_valid),
      .op_incr_o                (op_incr),
      .op_alloc_o               (op_alloc),
      .op_merge_o               (op_merge),
      .op_line_o                (op_line),
      .op_slot_o                (op_slot),
      .write_push_o             (write_push),
      .write_addr_o             (write_addr),
      .write_queue_room_i       (write_queue_room),
      .fill_push_o              (fill_push),
      .fill_line_o              (fill_line),
      .fill_head_i              (fill_head),
      .fill_addr_o              (fill_addr),
      .pending_push_o           (pending_push),
      .pending_push_addr_o      (pending_push_addr),
      .pending_push_carry_o     (pending_push_carry),
      .pending_push_owned_o     (pending_push_owned),
      .pending_push_line_o      (pending_push_line),
      .pending_push_frame_o     (pending_push_frame),
      .pending_push_drain_o     (pending_push_drain),
      .pending_head_valid_i     (pending_head_valid),
      .pending_head_addr_i      (pending_head_addr),
      .pending_head_carry_i     (pending_head_carry),
      .pending_head_owned_i     (pending_head_owned),
      .pending_head_line_i      (pending_head_line),
      .pending_disown_o         (pending_disown),
      .pending_close_o          (pending_close),
      .pending_close_new_frame_o(pending_close_new_frame),
      .pending_close_epoch_o    (pending_close_epoch),
      .pending_any_drain_i      (pending_any_drain),
      .pending_count_i          (pending_count),
      .released_o               (released_o),
      .frame_done_o             (frame_done_o),
      .error_o                  (error_o),
      .count_incr_o             (count_incr_o),
      .lost_amount_o            (lost_amount_o)
  );

  fc_hist_exec #(
      .Lines(Lines)
  ) u_exec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .op_valid_i (op_valid),
      .op_incr_i  (op_incr),
      .op_alloc_i (op_alloc),
      .op_merge_i (op_merge),
      .op_line_i  (op_line),
      .op_slot_i  (op_slot),
      .op_fill_i  (r_data.data),
      .line_o     (line_data),
      .count_sat_o(count_sat_o)
  );

  fc_hist_mem #(
      .Lines       (Lines),
      .PendingDepth(PendingDepth),
      .QueueDepth  (QueueDepth)
  ) u_mem (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .aw_valid_o        (aw_valid_o),
      .aw_o              (aw_o),
      .aw_ready_i        (aw_ready_i),
      .w_valid_o         (w_valid_o),
      .w_o               (w_o),
      .w_ready_i         (w_ready_i),
      .b_valid_i         (b_valid_i),
      .b_i               (b_i),
      .b_ready_o         (b_ready_o),
      .ar_valid_o        (ar_valid_o),
      .ar_o              (ar_o),
      .ar_ready_i        (ar_ready_i),
      .r_valid_i         (r_valid_i),
      .r_i               (r_i),
      .r_ready_o         (r_ready_o),
      .r_valid_o         (r_valid),
      .r_o               (r_data),
      .r_take_i          (r_take),
      .b_valid_o         (b_valid),
      .b_o               (b_data),
      .b_take_i          (b_take),
      .write_push_i      (write_push),
      .write_addr_i      (write_addr),
      .write_data_i      (line_data),
      .write_queue_room_o(write_queue_room),
      .fill_push_i       (fill_push),
      .fill_line_i       (fill_line),
      .fill_head_o       (fill_head),
      .fill_addr_i       (fill_addr),
      .fill_blocked_i    (pending_match)
  );

  fc_hist_pending #(
      .Depth(PendingDepth),
      .Lines(Lines)
  ) u_pending (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (pending_push),
      .push_addr_i      (pending_push_addr),
      .push_carry_i     (pending_push_carry),
      .push_owned_i     (pending_push_owned),
      .push_line_i      (pending_push_line),
      .push_frame_i     (pending_push_frame),
      .push_drain_i     (pending_push_drain),
      .pop_i            (b_take),
      .head_valid_o     (pending_head_valid),
      .head_addr_o      (pending_head_addr),
      .head_carry_o     (pending_head_carry),
      .head_owned_o     (pending_head_owned),
      .head_line_o      (pending_head_line),
      .disown_i         (pending_disown),
      .disown_line_i    (fill_line),
      .close_i          (pending_close),
      .close_new_frame_i(pending_close_new_frame),
      .close_epoch_i    (pending_close_epoch),
      .any_drain_o      (pending_any_drain),
      .lookup_addr_i    (fill_addr),
      .lookup_match_o   (pending_match),
      .count_o          (pending_count)
  );

  // fill ids are line numbers, and the read channel is routed here by id
  `FC_ASSERT_INIT(hist_lines_fit, Lines <= HistLines && LineW <= HistLineW)

endmodule
