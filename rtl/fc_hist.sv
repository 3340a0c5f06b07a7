module fc_hist
  import fc_pkg::*;
#(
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
    input  bank_cfg_t   [1:0] bank_i,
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

  localparam int unsigned LineAddrW = AddrW - 5;
  localparam int unsigned SlotW = 4;
  localparam int unsigned UnwrittenW = StatW;
  localparam int unsigned FillCountW = $clog2(HistLines + 1);
  localparam int unsigned PendingCountW = $clog2(PendingDepth + 1);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam logic [UnwrittenW-1:0] UnwrittenMax = '1;
  localparam logic [AgeW-1:0] AgeMax = '1;

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [HistLineW-1:0] line_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [CountersPerLine-1:0][CounterW-1:0] line_data_t;

  typedef struct packed {
    line_addr_t addr;
    line_data_t data;
  } write_entry_t;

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
  logic                             fifo_in_valid;
  logic                             fifo_in_ready;
  logic                             fifo_out_valid;
  logic                             fifo_out_ready;
  queued_t                          fifo_in;
  queued_t                          fifo_out;
  lor_event_t                       fifo_item;

  // compare stage, the last register of the address pipeline
  logic                             c_valid;
  logic                             c_ready;
  item_kind_e                       c_kind;
  logic                             c_epoch;
  logic                             c_new_frame;
  line_addr_t                       c_line_addr;
  slot_t                            c_slot;
  logic         [    HistLines-1:0] c_hit;

  // decide stage
  logic                             d_valid_q;
  item_kind_e                       d_kind_q;
  logic                             d_epoch_q;
  logic                             d_new_frame_q;
  line_addr_t                       d_line_addr_q;
  slot_t                            d_slot_q;
  logic         [    HistLines-1:0] d_hit_q;
  logic                             d_alloc_valid_q;
  line_t                            d_alloc_line_q;
  logic                             d_same_q;
  logic                             d_done;
  logic         [    HistLines-1:0] hit;
  logic                             any_hit;
  line_t                            hit_line;

  // line table
  logic         [    HistLines-1:0] valid_q;
  logic         [    HistLines-1:0] valid_d;
  logic         [    HistLines-1:0] filling_q;
  logic         [    HistLines-1:0] filling_d;
  logic         [    HistLines-1:0] write_busy_q;
  logic         [    HistLines-1:0] write_busy_d;
  logic         [    HistLines-1:0] drain_q;
  logic         [    HistLines-1:0] drain_d;
  logic         [              1:0] frame_q            [HistLines];
  logic         [              1:0] frame_d            [HistLines];
  line_addr_t                       tag_q              [HistLines];
  line_addr_t                       tag_d              [HistLines];
  logic         [   UnwrittenW-1:0] unwritten_q        [HistLines];
  logic         [   UnwrittenW-1:0] unwritten_d        [HistLines];
  logic         [         AgeW-1:0] age_q              [HistLines];
  logic         [         AgeW-1:0] age_d              [HistLines];
  logic         [    HistLines-1:0] dirty_q;
  logic         [    HistLines-1:0] dirty_d;
  logic         [    HistLines-1:0] due_q;
  logic         [    HistLines-1:0] write_candidate;
  logic         [    HistLines-1:0] spare;
  logic         [    HistLines-1:0] idle;
  logic         [    HistLines-1:0] waiting;
  logic                             write_next_found;
  line_t                            write_next;
  logic                             write_found_q;
  line_t                            write_line_q;
  logic                             victim_next_found;
  line_t                            first_next;
  logic                             victim_found_q;
  line_t                            first_q;
  logic                             first_usable;
  line_t                            second_next;
  line_t                            second_q;
  logic         [         AgeW-1:0] age_limit;
  logic         [    HistLines-1:0] invalid;
  logic                             write_found;
  line_t                            write_line;
  logic                             victim_found;
  line_t                            victim;
  line_t                            victim_pointer_q;
  line_t                            victim_pointer_d;
  logic         [   FillCountW-1:0] fill_count_q;
  logic         [   FillCountW-1:0] fill_count_d;
  logic                             draining_q;
  logic                             draining_d;

  // operation chosen this cycle
  logic                             alloc;
  logic                             write_room;
  logic                             incr_taken;
  logic                             take_r;
  logic                             take_b;
  logic                             released_d;
  logic                             frame_done_d;
  axi_error_t                       error_d;
  logic         [        StatW-1:0] lost_d;
  logic         [        StatW-1:0] lost_line_d;
  logic         [        StatW-1:0] lost_q;
  logic         [        StatW-1:0] lost_line_q;

  // execute stage
  logic                             e_valid_d;
  logic                             e_incr_d;
  logic                             e_alloc_d;
  logic                             e_merge_d;
  line_t                            e_line_d;
  slot_t                            e_slot_d;
  logic                             e_push_q;
  logic                             e_push_d;
  line_addr_t                       e_push_addr_q;
  line_addr_t                       e_push_addr_d;
  line_data_t                       e_line_data;

  // memory side
  logic                             r_buffer_ready;
  logic                             b_buffer_ready;
  logic                             r_valid;
  axi_rdata_t                       r_data;
  logic                             b_valid;
  axi_bresp_t                       b_data;
  logic                             queue_in_valid;
  logic                             queue_in_ready;
  write_entry_t                     queue_in;
  logic                             queue_out_valid;
  logic                             queue_out_ready;
  write_entry_t                     queue_out;
  logic         [  QueueCountW-1:0] queue_count;
  logic                             aw_sent_q;
  logic                             w_sent_q;
  logic                             aw_done;
  logic                             w_done;
  logic                             fill_push;
  logic                             fill_in_ready;
  logic                             fill_head_valid;
  logic                             fill_head_ready;
  line_t                            fill_head;
  logic                             fill_blocked;
  logic                             ar_valid_q;
  axi_addr_t                        ar_q;

  // pending-write list
  logic                             pending_push;
  line_addr_t                       pending_push_addr;
  logic         [        StatW-1:0] pending_push_carry;
  logic                             pending_push_owned;
  line_t                            pending_push_line;
  logic         [              1:0] pending_push_frame;
  logic                             pending_push_drain;
  logic                             pending_head_valid;
  line_addr_t                       pending_head_addr;
  logic         [        StatW-1:0] pending_head_carry;
  logic                             pending_head_owned;
  line_t                            pending_head_line;
  logic                             pending_close;
  logic                             pending_disown;
  logic                             pending_any_drain;
  logic                             pending_match;
  logic         [PendingCountW-1:0] pending_count;

  // every response is taken in the cycle it is offered, and the buffers cannot fill because fill
  // returns have the first claim on the decide stage and responses never outnumber the list
  assign r_ready_o = rst_ni;
  assign b_ready_o = rst_ni;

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

  // tag compare
  always_comb begin
    for (int line = 0; line < HistLines; line++) begin
      c_hit[line] = valid_q[line] && (tag_q[line] == c_line_addr);
    end
  end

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
      .out_valid_o(r_valid),
      .out_ready_i(take_r),
      .out_data_o (r_data),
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
      .out_valid_o(b_valid),
      .out_ready_i(take_b),
      .out_data_o (b_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // the fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // a limit of zero is taken as one
  assign age_limit = (cfg_i.hist_age_cycles == '0) ? AgeW'(1) : cfg_i.hist_age_cycles;

  // line flags
  always_comb begin
    for (int line = 0; line < HistLines; line++) begin
      write_candidate[line] = valid_q[line] && !filling_q[line] && !write_busy_q[line] &&
          dirty_q[line] && (due_q[line] || drain_q[line]);
      spare[line] = valid_q[line] && !filling_q[line] && !drain_q[line] &&
          (!write_busy_q[line] || !dirty_q[line]);
      idle[line] = spare[line] && !write_busy_q[line];
      waiting[line] = spare[line] && write_busy_q[line];
      invalid[line] = !valid_q[line];
    end
  end

  // first line of a set at or after the pointer, wrapping
  function automatic line_t next_from(input logic [HistLines-1:0] lines, input line_t pointer);
    line_t found;
    found = '0;
    for (int line = HistLines - 1; line >= 0; line--) begin
      if (lines[line]) begin
        found = line_t'(line);
      end
    end
    for (int line = HistLines - 1; line >= 0; line--) begin
      if (lines[line] && line_t'(line) >= pointer) begin
        found = line_t'(line);
      end
    end
    return found;
  endfunction

  // last line of a set before the pointer, wrapping
  function automatic line_t last_before(input logic [HistLines-1:0] lines, input line_t pointer);
    line_t found;
    found = '0;
    for (int line = 0; line < HistLines; line++) begin
      if (lines[line]) begin
        found = line_t'(line);
      end
    end
    for (int line = 0; line < HistLines; line++) begin
      if (lines[line] && line_t'(line) < pointer) begin
        found = line_t'(line);
      end
    end
    return found;
  endfunction

  // the write-back and two victims are chosen a cycle ahead, and a choice is checked against the
  // line flags again when it is used, so a line changed in between is passed over
  always_comb begin
    write_next_found = write_candidate != '0;
    write_next = '0;
    for (int line = HistLines - 1; line >= 0; line--) begin
      if (write_candidate[line]) begin
        write_next = line_t'(line);
      end
    end

    // an invalid line, else the next idle resident line from the pointer, else a clean line still
    // waiting for its write response, because a miss to that address must wait for it, and the
    // second choice comes from the other end so that it differs whenever two lines qualify
    victim_next_found = 1'b1;
    if (invalid != '0) begin
      first_next  = next_from(invalid, '0);
      second_next = last_before(invalid, '0);
    end else if (idle != '0) begin
      first_next  = next_from(idle, victim_pointer_q);
      second_next = last_before(idle, victim_pointer_q);
    end else if (waiting != '0) begin
      first_next  = next_from(waiting, victim_pointer_q);
      second_next = last_before(waiting, victim_pointer_q);
    end else begin
      victim_next_found = 1'b0;
      first_next = '0;
      second_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_found_q  <= 1'b0;
      victim_found_q <= 1'b0;
      write_line_q   <= '0;
      first_q        <= '0;
      second_q       <= '0;
    end else begin
      write_found_q  <= write_next_found;
      victim_found_q <= victim_next_found;
      write_line_q   <= write_next;
      first_q        <= first_next;
      second_q       <= second_next;
    end
  end

  assign write_found = write_found_q && write_candidate[write_line_q];
  assign write_line = write_line_q;
  assign first_usable = victim_found_q && (invalid[first_q] || spare[first_q]);
  assign victim = first_usable ? first_q : second_q;
  assign victim_found = first_usable || (victim_found_q && (invalid[second_q] || spare[second_q]));

  // hit vector, corrected for the line allocated while it was compared
  always_comb begin
    hit = d_hit_q;
    if (d_alloc_valid_q) begin
      hit[d_alloc_line_q] = d_same_q;
    end
    hit &= valid_q;
    any_hit  = hit != '0;
    hit_line = '0;
    for (int line = 0; line < HistLines; line++) begin
      if (hit[line]) begin
        hit_line = line_t'(line);
      end
    end
  end

  assign write_room = pending_count < PendingCountW'(PendingDepth) &&
      (queue_count + QueueCountW'(e_push_q)) < QueueCountW'(QueueDepth);

  // one operation a cycle: fill return, write response, write-back, then the item
  always_comb begin
    valid_d = valid_q;
    filling_d = filling_q;
    write_busy_d = write_busy_q;
    drain_d = drain_q;
    frame_d = frame_q;
    tag_d = tag_q;
    unwritten_d = unwritten_q;
    dirty_d = dirty_q;
    victim_pointer_d = victim_pointer_q;
    fill_count_d = fill_count_q;
    draining_d = draining_q;

    alloc = 1'b0;
    incr_taken = 1'b0;
    take_r = 1'b0;
    take_b = 1'b0;
    d_done = 1'b0;
    released_d = 1'b0;
    frame_done_d = 1'b0;
    error_d = '0;
    lost_d = '0;
    lost_line_d = '0;
    fill_push = 1'b0;
    pending_close = 1'b0;
    pending_disown = 1'b0;

    e_valid_d = 1'b0;
    e_incr_d = 1'b0;
    e_alloc_d = 1'b0;
    e_merge_d = 1'b0;
    e_line_d = '0;
    e_slot_d = '0;
    e_push_d = 1'b0;
    e_push_addr_d = '0;

    pending_push = 1'b0;
    pending_push_addr = '0;
    pending_push_carry = '0;
    pending_push_owned = 1'b0;
    pending_push_line = '0;
    pending_push_frame = '0;
    pending_push_drain = 1'b0;

    // age of the oldest unwritten increment
    for (int line = 0; line < HistLines; line++) begin
      if (!dirty_q[line]) begin
        age_d[line] = '0;
      end else if (age_q[line] != AgeMax) begin
        age_d[line] = age_q[line] + 1'b1;
      end else begin
        age_d[line] = age_q[line];
      end
    end

    // drained lines leave once clean and idle
    for (int line = 0; line < HistLines; line++) begin
      if (drain_q[line] && valid_q[line] && !filling_q[line] && !write_busy_q[line] &&
          !dirty_q[line]) begin
        valid_d[line] = 1'b0;
        drain_d[line] = 1'b0;
        frame_d[line] = '0;
      end
    end
    if (draining_q && drain_q == '0 && !pending_any_drain) begin
      draining_d   = 1'b0;
      frame_done_d = 1'b1;
      released_d   = 1'b1;
    end

    if (r_valid) begin
      // fill return
      take_r = 1'b1;
      fill_count_d = fill_count_q - 1'b1;
      if (r_data.resp[1]) begin
        error_d = '{
            valid: 1'b1,
            addr: {tag_q[r_data.id[HistLineW-1:0]], 5'b0},
            id: r_data.id,
            resp: r_data.resp,
            read: 1'b1
        };
        lost_d = unwritten_q[r_data.id[HistLineW-1:0]];
        valid_d[r_data.id[HistLineW-1:0]] = 1'b0;
        filling_d[r_data.id[HistLineW-1:0]] = 1'b0;
        drain_d[r_data.id[HistLineW-1:0]] = 1'b0;
        frame_d[r_data.id[HistLineW-1:0]] = '0;
        unwritten_d[r_data.id[HistLineW-1:0]] = '0;
        dirty_d[r_data.id[HistLineW-1:0]] = 1'b0;
      end else begin
        filling_d[r_data.id[HistLineW-1:0]] = 1'b0;
        e_valid_d = 1'b1;
        e_merge_d = 1'b1;
        e_line_d = r_data.id[HistLineW-1:0];
      end
    end else if (b_valid) begin
      // write response, in issue order
      take_b = 1'b1;
      if (b_data.resp[1]) begin
        error_d = '{
            valid: 1'b1,
            addr: {pending_head_addr, 5'b0},
            id: b_data.id,
            resp: b_data.resp,
            read: 1'b0
        };
        lost_d = pending_head_carry;
        if (pending_head_owned) begin
          // the line holds the failed increments, so it is dropped and counted with them
          lost_line_d = unwritten_q[pending_head_line];
          valid_d[pending_head_line] = 1'b0;
          write_busy_d[pending_head_line] = 1'b0;
          drain_d[pending_head_line] = 1'b0;
          frame_d[pending_head_line] = '0;
          unwritten_d[pending_head_line] = '0;
          dirty_d[pending_head_line] = 1'b0;
        end
      end else if (pending_head_owned) begin
        write_busy_d[pending_head_line] = 1'b0;
      end
    end else if (write_found && write_room) begin
      // age or drain write-back
      pending_push = 1'b1;
      pending_push_addr = tag_q[write_line];
      pending_push_carry = unwritten_q[write_line];
      pending_push_owned = 1'b1;
      pending_push_line = write_line;
      pending_push_frame = frame_q[write_line];
      pending_push_drain = drain_q[write_line];
      unwritten_d[write_line] = '0;
      dirty_d[write_line] = 1'b0;
      age_d[write_line] = '0;
      write_busy_d[write_line] = 1'b1;
      e_valid_d = 1'b1;
      e_line_d = write_line;
      e_push_d = 1'b1;
      e_push_addr_d = tag_q[write_line];
    end else if (d_valid_q) begin
      if (d_kind_q == ItemToken) begin
        // a token waits for the drain before it
        if (!draining_q) begin
          d_done = 1'b1;
          pending_close = 1'b1;
          if (d_new_frame_q) begin
            draining_d = 1'b1;
            for (int line = 0; line < HistLines; line++) begin
              if (valid_q[line] && frame_q[line][d_epoch_q]) begin
                drain_d[line] = 1'b1;
              end
            end
          end else begin
            released_d = 1'b1;
            for (int line = 0; line < HistLines; line++) begin
              if (frame_q[line][d_epoch_q]) begin
                frame_d[line][!d_epoch_q] = 1'b1;
                frame_d[line][d_epoch_q]  = 1'b0;
              end
            end
          end
        end
      end else if (any_hit) begin
        // a line being drained takes no increment until it is invalidated
        if ((hit & drain_q) == '0) begin
          d_done = 1'b1;
          incr_taken = 1'b1;
          for (int line = 0; line < HistLines; line++) begin
            if (hit[line]) begin
              if (unwritten_q[line] != UnwrittenMax) begin
                unwritten_d[line] = unwritten_q[line] + 1'b1;
              end
              dirty_d[line] = 1'b1;
              frame_d[line][d_epoch_q] = 1'b1;
            end
          end
          e_valid_d = 1'b1;
          e_incr_d  = 1'b1;
          e_line_d  = hit_line;
          e_slot_d  = d_slot_q;
        end
      end else if (victim_found && fill_count_q < FillCountW'(MaxFills) &&
                   (!valid_q[victim] || !dirty_q[victim] || write_room)) begin
        // miss
        d_done = 1'b1;
        incr_taken = 1'b1;
        alloc = 1'b1;
        if (valid_q[victim]) begin
          victim_pointer_d = victim + 1'b1;
        end
        pending_disown = write_busy_q[victim];
        if (valid_q[victim] && dirty_q[victim]) begin
          pending_push = 1'b1;
          pending_push_addr = tag_q[victim];
          pending_push_carry = unwritten_q[victim];
          pending_push_owned = 1'b0;
          pending_push_line = victim;
          pending_push_frame = frame_q[victim];
          pending_push_drain = 1'b0;
          e_push_d = 1'b1;
          e_push_addr_d = tag_q[victim];
        end
        valid_d[victim] = 1'b1;
        filling_d[victim] = 1'b1;
        write_busy_d[victim] = 1'b0;
        drain_d[victim] = 1'b0;
        frame_d[victim] = '0;
        frame_d[victim][d_epoch_q] = 1'b1;
        tag_d[victim] = d_line_addr_q;
        unwritten_d[victim] = UnwrittenW'(1);
        dirty_d[victim] = 1'b1;
        age_d[victim] = '0;
        fill_count_d = fill_count_q + 1'b1;
        fill_push = 1'b1;
        e_valid_d = 1'b1;
        e_alloc_d = 1'b1;
        e_line_d = victim;
        e_slot_d = d_slot_q;
      end
    end
  end

  assign c_ready = !d_valid_q || d_done;

  // control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
      due_q <= '0;
      filling_q <= '0;
      write_busy_q <= '0;
      drain_q <= '0;
      victim_pointer_q <= '0;
      fill_count_q <= '0;
      draining_q <= 1'b0;
      for (int line = 0; line < HistLines; line++) begin
        frame_q[line] <= '0;
        tag_q[line] <= '0;
        unwritten_q[line] <= '0;
        age_q[line] <= '0;
      end
      d_valid_q <= 1'b0;
      d_alloc_valid_q <= 1'b0;
      e_push_q <= 1'b0;
      released_o <= 1'b0;
      frame_done_o <= 1'b0;
      error_o <= '0;
      lost_q <= '0;
      lost_line_q <= '0;
      lost_amount_o <= '0;
      count_incr_o <= '0;
    end else begin
      valid_q <= valid_d;
      dirty_q <= dirty_d;
      for (int line = 0; line < HistLines; line++) begin
        due_q[line] <= age_q[line] >= age_limit;
      end
      filling_q <= filling_d;
      write_busy_q <= write_busy_d;
      drain_q <= drain_d;
      victim_pointer_q <= victim_pointer_d;
      fill_count_q <= fill_count_d;
      draining_q <= draining_d;
      frame_q <= frame_d;
      tag_q <= tag_d;
      unwritten_q <= unwritten_d;
      age_q <= age_d;
      if (c_ready) begin
        d_valid_q <= c_valid;
        d_alloc_valid_q <= c_valid && alloc;
      end
      e_push_q <= e_push_d;
      released_o <= released_d;
      frame_done_o <= frame_done_d;
      error_o <= error_d;
      lost_q <= lost_d;
      lost_line_q <= lost_line_d;
      lost_amount_o <= lost_q + lost_line_q;
      count_incr_o <= count_step_t'(incr_taken);
    end
  end

  // stage payloads
  always_ff @(posedge clk_i) begin
    if (c_ready && c_valid) begin
      d_kind_q <= c_kind;
      d_epoch_q <= c_epoch;
      d_new_frame_q <= c_new_frame;
      d_line_addr_q <= c_line_addr;
      d_slot_q <= c_slot;
      d_hit_q <= c_hit;
      d_alloc_line_q <= victim;
      d_same_q <= c_line_addr == d_line_addr_q;
    end
    e_push_addr_q <= e_push_addr_d;
  end

  fc_hist_exec u_exec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .op_valid_i (e_valid_d),
      .op_incr_i  (e_incr_d),
      .op_alloc_i (e_alloc_d),
      .op_merge_i (e_merge_d),
      .op_line_i  (e_line_d),
      .op_slot_i  (e_slot_d),
      .op_fill_i  (r_data.data),
      .line_o     (e_line_data),
      .count_sat_o(count_sat_o)
  );

  // write queue, address and data leave together so W follows AW
  assign queue_in_valid = e_push_q;
  assign queue_in = '{addr: e_push_addr_q, data: e_line_data};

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
  assign aw_o = '{id: HistWriteId, addr: {queue_out.addr, 5'b0}, len: '0};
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

  fc_hist_pending #(
      .Depth(PendingDepth)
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
      .pop_i            (take_b),
      .head_valid_o     (pending_head_valid),
      .head_addr_o      (pending_head_addr),
      .head_carry_o     (pending_head_carry),
      .head_owned_o     (pending_head_owned),
      .head_line_o      (pending_head_line),
      .disown_i         (pending_disown),
      .disown_line_i    (victim),
      .close_i          (pending_close),
      .close_new_frame_i(d_new_frame_q),
      .close_epoch_i    (d_epoch_q),
      .any_drain_o      (pending_any_drain),
      .lookup_addr_i    (tag_q[fill_head]),
      .lookup_match_o   (pending_match),
      .count_o          (pending_count)
  );

  // fill requests wait while a write of their address is outstanding
  fc_fifo #(
      .T    (line_t),
      .Depth(HistLines)
  ) u_fills (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fill_push),
      .in_ready_o (fill_in_ready),
      .in_data_i  (victim),
      .out_valid_o(fill_head_valid),
      .out_ready_i(fill_head_ready),
      .out_data_o (fill_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // the fill level is not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fill_blocked = pending_match;
  assign fill_head_ready = fill_head_valid && !fill_blocked && (!ar_valid_q || ar_ready_i);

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
      ar_q <= '{id: AxiIdW'(fill_head), addr: {tag_q[fill_head], 5'b0}, len: '0};
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;

  // channels
  `FC_ASSERT_HANDSHAKE(hist_aw, aw_valid_o, aw_ready_i, aw_o)
  `FC_ASSERT_HANDSHAKE(hist_w, w_valid_o, w_ready_i, w_o)
  `FC_ASSERT_HANDSHAKE(hist_ar, ar_valid_o, ar_ready_i, ar_o)

  // protocol
  `FC_ASSERT(hist_r_room, r_valid_i |-> r_buffer_ready)
  `FC_ASSERT(hist_b_room, b_valid_i |-> b_buffer_ready)
  `FC_ASSERT(hist_fill_expected,
             r_valid |-> valid_q[r_data.id[HistLineW-1:0]] && filling_q[r_data.id[HistLineW-1:0]])
  `FC_ASSERT(hist_fill_id, r_valid |-> r_data.id < AxiIdW'(HistLines) && r_data.last)
  `FC_ASSERT(hist_response_expected, b_valid |-> pending_head_valid && b_data.id == HistWriteId)
  `FC_ASSERT(
      hist_owner_busy,
      b_valid && pending_head_owned |-> write_busy_q[pending_head_line] && valid_q[pending_head_line] && tag_q[pending_head_line] == pending_head_addr)

  // ownership and counts
  `FC_ASSERT(hist_one_hit, $onehot0(hit))
  `FC_ASSERT(hist_hit_tag,
             d_valid_q && d_kind_q == ItemSingle && any_hit |-> tag_q[hit_line] == d_line_addr_q)
  `FC_ASSERT(hist_fill_limit, fill_count_q <= FillCountW'(MaxFills))
  `FC_ASSERT(hist_fill_count, fill_count_q == FillCountW'($countones(valid_q & filling_q)))
  `FC_ASSERT(hist_queue_room, queue_in_valid |-> queue_in_ready)
  `FC_ASSERT(hist_fill_room, fill_push |-> fill_in_ready)
  `FC_ASSERT(hist_busy_resident, (write_busy_q & ~(valid_q & ~filling_q)) == '0)
  `FC_ASSERT(hist_victim_clean, alloc && write_busy_q[victim] |-> !dirty_q[victim])


  // flags kept beside the counts
  for (genvar line = 0; line < HistLines; line++) begin : g_line
    `FC_ASSERT(hist_dirty_flag, dirty_q[line] == (unwritten_q[line] != '0))
  end

  // tags of valid lines differ
  for (genvar first = 0; first < HistLines; first++) begin : g_unique
    for (genvar second = first + 1; second < HistLines; second++) begin : g_pair
      `FC_ASSERT(hist_unique_tag,
                 valid_q[first] && valid_q[second] |-> tag_q[first] != tag_q[second])
    end
  end

endmodule
