module fc_hist_lines_check
  import fc_pkg::*;
#(
    parameter int unsigned Lines = 4,
    parameter int unsigned MaxFills = 2,
    parameter int unsigned PendingDepth = 2,
    parameter int unsigned KeyW = 3,
    localparam int unsigned LineW = $clog2(Lines),
    localparam int unsigned PendingCountW = $clog2(PendingDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // item at the compare stage
    input logic            c_valid_i,
    input logic            c_token_i,
    input logic            c_epoch_i,
    input logic            c_new_frame_i,
    input logic [KeyW-1:0] c_key_i,
    input logic [     3:0] c_slot_i,
    input logic [     1:0] age_key_i,

    // memory
    input logic             aw_ready_i,
    input logic             w_ready_i,
    input logic             ar_ready_i,
    input logic             r_valid_i,
    input logic [LineW-1:0] r_line_i,
    input logic             r_error_i,
    input logic             b_valid_i,
    input logic             b_error_i
);

  // the response buffers of the memory side are left out, and responses go straight to the
  // decide stage, which takes a fill return at once and a write response when no fill returns

  // tags are only compared for equality, so a few line addresses stand for all of them
  localparam int unsigned LineAddrW = KeyW;

  logic                            c_ready;
  axi_rdata_t                      r_data;
  logic                            r_take;
  axi_bresp_t                      b_data;
  logic                            b_take;
  logic                            op_valid;
  logic                            op_incr;
  logic                            op_alloc;
  logic                            op_merge;
  logic        [        LineW-1:0] op_line;
  logic        [              3:0] op_slot;
  logic                            write_push;
  logic        [    LineAddrW-1:0] write_addr;
  logic                            write_queue_room;
  logic                            fill_push;
  logic        [        LineW-1:0] fill_line;
  logic        [        LineW-1:0] fill_head;
  logic        [    LineAddrW-1:0] fill_addr;
  logic                            pending_push;
  logic        [    LineAddrW-1:0] pending_push_addr;
  logic        [        StatW-1:0] pending_push_carry;
  logic                            pending_push_owned;
  logic        [        LineW-1:0] pending_push_line;
  logic        [              1:0] pending_push_frame;
  logic                            pending_push_drain;
  logic                            pending_head_valid;
  logic        [    LineAddrW-1:0] pending_head_addr;
  logic        [        StatW-1:0] pending_head_carry;
  logic                            pending_head_owned;
  logic        [        LineW-1:0] pending_head_line;
  logic                            pending_disown;
  logic                            pending_close;
  logic                            pending_close_new_frame;
  logic                            pending_close_epoch;
  logic                            pending_any_drain;
  logic                            pending_match;
  logic        [PendingCountW-1:0] pending_count;
  logic                            aw_valid;
  axi_addr_t                       aw;
  logic                            w_valid;
  axi_wdata_t                      w;
  logic                            b_ready;
  logic                            ar_valid;
  axi_addr_t                       ar;
  logic                            r_ready;
  axi_bresp_t                      b_buffered;
  axi_rdata_t                      r_buffered;
  logic                            r_buffered_valid;
  logic                            b_buffered_valid;
  logic                            released;
  logic                            frame_done;
  axi_error_t                      error;
  count_step_t                     count_incr;
  logic        [        StatW-1:0] lost_amount;

  assign r_data = '{id: AxiIdW'(r_line_i), data: '0, resp: {r_error_i, 1'b0}, last: 1'b1};
  assign b_data = '{id: HistWriteId, resp: {b_error_i, 1'b0}};

  fc_hist_lines #(
      .Lines       (Lines),
      .MaxFills    (MaxFills),
      .PendingDepth(PendingDepth),
      .LineAddrW   (LineAddrW)
  ) u_lines (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .c_valid_i                (c_valid_i),
      .c_ready_o                (c_ready),
      .c_kind_i                 (c_token_i ? ItemToken : ItemSingle),
      .c_epoch_i                (c_epoch_i),
      .c_new_frame_i            (c_new_frame_i),
      .c_line_addr_i            (c_key_i),
      .c_slot_i                 (c_slot_i),
      .age_cycles_i             (AgeW'(age_key_i)),
      .r_valid_i                (r_valid_i),
      .r_id_i                   (r_data.id),
      .r_resp_i                 (r_data.resp),
      .r_last_i                 (r_data.last),
      .r_take_o                 (r_take),
      .b_valid_i                (b_valid_i),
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
      .released_o               (released),
      .frame_done_o             (frame_done),
      .error_o                  (error),
      .count_incr_o             (count_incr),
      .lost_amount_o            (lost_amount)
  );

  fc_hist_mem #(
      .Lines       (Lines),
      .PendingDepth(PendingDepth),
      .QueueDepth  (2),
      .LineAddrW   (LineAddrW)
  ) u_mem (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .aw_valid_o        (aw_valid),
      .aw_o              (aw),
      .aw_ready_i        (aw_ready_i),
      .w_valid_o         (w_valid),
      .w_o               (w),
      .w_ready_i         (w_ready_i),
      .b_valid_i         (1'b0),
      .b_i               ('0),
      .b_ready_o         (b_ready),
      .ar_valid_o        (ar_valid),
      .ar_o              (ar),
      .ar_ready_i        (ar_ready_i),
      .r_valid_i         (1'b0),
      .r_i               ('0),
      .r_ready_o         (r_ready),
      .r_valid_o         (r_buffered_valid),
      .r_o               (r_buffered),
      .r_take_i          (r_take),
      .b_valid_o         (b_buffered_valid),
      .b_o               (b_buffered),
      .b_take_i          (b_take),
      .write_push_i      (write_push),
      .write_addr_i      (write_addr),
      .write_data_i      ('0),
      .write_queue_room_o(write_queue_room),
      .fill_push_i       (fill_push),
      .fill_line_i       (fill_line),
      .fill_head_o       (fill_head),
      .fill_addr_i       (fill_addr),
      .fill_blocked_i    (pending_match)
  );

  fc_hist_pending #(
      .Depth    (PendingDepth),
      .Lines    (Lines),
      .LineAddrW(LineAddrW)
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

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // memory: a read returns once for each accepted request, and a write is answered once both
  // its address and data are taken, in order
  logic [        Lines-1:0] reading_q;
  logic [PendingCountW-1:0] writes_q;

  always_comb begin
    if (r_valid_i) assume (rst_ni && reading_q[r_line_i]);
    if (b_valid_i) assume (rst_ni && writes_q != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= '0;
      writes_q  <= '0;
    end else begin
      if (ar_valid && ar_ready_i) begin
        reading_q[ar.id[LineW-1:0]] <= 1'b1;
      end
      if (r_take) begin
        reading_q[r_line_i] <= 1'b0;
      end
      writes_q <= writes_q + PendingCountW'(u_mem.queue_out_ready) - PendingCountW'(b_take);
    end
  end

  // fills queued and fills sent, by line
  logic [Lines-1:0] queued_q;
  logic [Lines-1:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      sent_q   <= '0;
    end else begin
      if (fill_push) begin
        queued_q[fill_line] <= 1'b1;
      end
      if (u_mem.fill_head_ready) begin
        queued_q[fill_head] <= 1'b0;
        sent_q[fill_head]   <= 1'b1;
      end
      if (r_take) begin
        sent_q[r_line_i] <= 1'b0;
      end
    end
  end

  // the fill queue holds exactly the queued lines, once each
  logic [LineW:0] fill_slots;

  always_comb begin
    if (rst_ni) begin
      assert (u_mem.u_fills.count_q == (LineW + 1)'($countones(queued_q)));
      assert (u_mem.u_fills.full_q == (u_mem.u_fills.count_q == (LineW + 1)'(Lines)));
      assert ((LineW + 1)'((u_mem.u_fills.write_ptr_q + Lines - u_mem.u_fills.read_ptr_q) % Lines) ==
              u_mem.u_fills.count_q % (LineW + 1)'(Lines));
      for (int slot = 0; slot < Lines; slot++) begin
        fill_slots = (LineW + 1)'((slot + Lines - u_mem.u_fills.read_ptr_q) % Lines);
        if (fill_slots < u_mem.u_fills.count_q) begin
          assert (queued_q[u_mem.u_fills.mem_q[slot]]);
          for (int other = 0; other < Lines; other++) begin
            if (other != slot && (LineW + 1)'((other + Lines - u_mem.u_fills.read_ptr_q) % Lines) <
                u_mem.u_fills.count_q) begin
              assert (u_mem.u_fills.mem_q[slot] != u_mem.u_fills.mem_q[other]);
            end
          end
        end
      end
      assert ((queued_q & sent_q) == '0);
      assert ((queued_q | sent_q) == (u_lines.valid_q & u_lines.filling_q));
      assert ((reading_q & ~sent_q) == '0);

      // every pending write is in the execute stage, the write queue or the memory
      assert (8'(u_pending.count_q) == 8'(u_mem.push_q) + 8'(u_mem.queue_count) + 8'(writes_q));
      assert (u_pending.count_q <= PendingCountW'(PendingDepth));
      assert (PendingCountW'((u_pending.tail_q + PendingDepth - u_pending.head_q) % PendingDepth) ==
              u_pending.count_q % PendingCountW'(PendingDepth));
      for (int entry = 0; entry < PendingDepth; entry++) begin
        assert (u_pending.valid_q[entry] == (PendingCountW'(
            (entry + PendingDepth - u_pending.head_q) % PendingDepth) < u_pending.count_q));
      end

      // a write owned by its line keeps the line resident, one write per line
      assert ((u_lines.write_busy_q & ~(u_lines.valid_q & ~u_lines.filling_q)) == '0);
      for (int entry = 0; entry < PendingDepth; entry++) begin
        if (u_pending.valid_q[entry] && u_pending.owned_q[entry]) begin
          assert (u_lines.write_busy_q[u_pending.line_q[entry]] &&
                  u_lines.tag_q[u_pending.line_q[entry]] == u_pending.addr_q[entry]);
          for (int other = entry + 1; other < PendingDepth; other++) begin
            if (u_pending.valid_q[other] && u_pending.owned_q[other]) begin
              assert (u_pending.line_q[entry] != u_pending.line_q[other]);
            end
          end
        end
      end
      if (u_mem.ar_valid_q) begin
        assert (sent_q[ar.id[LineW-1:0]] && !reading_q[ar.id[LineW-1:0]]);
      end
      for (int line = 0; line < Lines; line++) begin
        if (sent_q[line] && !reading_q[line]) begin
          assert (u_mem.ar_valid_q && ar.id[LineW-1:0] == LineW'(line));
        end
      end
    end
  end

  // one line per address, and no fill while a write of its address is pending
  always_comb begin
    if (rst_ni) begin
      for (int first = 0; first < Lines; first++) begin
        for (int second = first + 1; second < Lines; second++) begin
          if (u_lines.valid_q[first] && u_lines.valid_q[second]) begin
            assert (u_lines.tag_q[first] != u_lines.tag_q[second]);
          end
        end
      end
      assert ((u_lines.filling_q & ~u_lines.valid_q) == '0);
      for (int line = 0; line < Lines; line++) begin
        for (int entry = 0; entry < PendingDepth; entry++) begin
          if (sent_q[line] && u_pending.valid_q[entry]) begin
            assert (u_pending.addr_q[entry] != u_lines.tag_q[line]);
          end
        end
      end
      assert ((sent_q & ~u_lines.filling_q) == '0);
      if (u_lines.d_valid_q && u_lines.d_kind_q == ItemSingle) begin
        for (int line = 0; line < Lines; line++) begin
          assert (u_lines.hit[line] == (u_lines.valid_q[line] &&
                                        u_lines.tag_q[line] == u_lines.d_line_addr_q));
        end
      end
      if (ar_valid) begin
        assert (u_lines.valid_q[ar.id[LineW-1:0]] && u_lines.filling_q[ar.id[LineW-1:0]]);
      end
    end
  end

  // reachability
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover ($countones(sent_q) == MaxFills && $countones(u_lines.valid_q) == Lines);
      cover (pending_count == PendingCountW'(PendingDepth) && u_mem.fill_head_valid &&
             pending_match);
      cover (pending_head_valid && !pending_head_owned && u_lines.filling_q != '0);
    end
  end
`endif

endmodule
