module fc_hist_lines
  import fc_pkg::*;
#(
    parameter int unsigned Lines = HistLines,
    parameter int unsigned MaxFills = 24,
    parameter int unsigned PendingDepth = 32,
    parameter int unsigned LineAddrW = AddrW - 5,
    localparam int unsigned LineW = $clog2(Lines),
    localparam int unsigned SlotW = 4,
    localparam int unsigned PendingCountW = $clog2(PendingDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // compare stage, the last register of the address pipeline
    input  logic                       c_valid_i,
    output logic                       c_ready_o,
    input  item_kind_e                 c_kind_i,
    input  logic                       c_epoch_i,
    input  logic                       c_new_frame_i,
    input  logic       [LineAddrW-1:0] c_line_addr_i,
    input  logic       [    SlotW-1:0] c_slot_i,
    input  logic       [     AgeW-1:0] age_cycles_i,

    // responses from their buffers
    input  logic                    r_valid_i,
    input  logic       [AxiIdW-1:0] r_id_i,
    input  logic       [       1:0] r_resp_i,
    input  logic                    r_last_i,
    output logic                    r_take_o,
    input  logic                    b_valid_i,
    input  axi_bresp_t              b_i,
    output logic                    b_take_o,

    // execute stage
    output logic             op_valid_o,
    output logic             op_incr_o,
    output logic             op_alloc_o,
    output logic             op_merge_o,
    output logic [LineW-1:0] op_line_o,
    output logic [SlotW-1:0] op_slot_o,

    // write queue and fill queue
    output logic                 write_push_o,
    output logic [LineAddrW-1:0] write_addr_o,
    input  logic                 write_queue_room_i,
    output logic                 fill_push_o,
    output logic [    LineW-1:0] fill_line_o,
    input  logic [    LineW-1:0] fill_head_i,
    output logic [LineAddrW-1:0] fill_addr_o,

    // pending-write list
    output logic                     pending_push_o,
    output logic [    LineAddrW-1:0] pending_push_addr_o,
    output logic [        StatW-1:0] pending_push_carry_o,
    output logic                     pending_push_owned_o,
    output logic [        LineW-1:0] pending_push_line_o,
    output logic [              1:0] pending_push_frame_o,
    output logic                     pending_push_drain_o,
    input  logic                     pending_head_valid_i,
    input  logic [    LineAddrW-1:0] pending_head_addr_i,
    input  logic [        StatW-1:0] pending_head_carry_i,
    input  logic                     pending_head_owned_i,
    input  logic [        LineW-1:0] pending_head_line_i,
    output logic                     pending_disown_o,
    output logic                     pending_close_o,
    output logic                     pending_close_new_frame_o,
    output logic                     pending_close_epoch_o,
    input  logic                     pending_any_drain_i,
    input  logic [PendingCountW-1:0] pending_count_i,

    // status
    output logic                    released_o,
    output logic                    frame_done_o,
    output axi_error_t              error_o,
    output count_step_t             count_incr_o,
    output logic        [StatW-1:0] lost_amount_o
);

  `include "fc_assert.svh"

  localparam int unsigned UnwrittenW = StatW;
  localparam int unsigned FillCountW = $clog2(Lines + 1);
  localparam logic [UnwrittenW-1:0] UnwrittenMax = '1;
  localparam logic [AgeW-1:0] AgeMax = '1;

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [SlotW-1:0] slot_t;

  logic       [     Lines-1:0] c_hit;
  line_t                       r_line;

  // decide stage
  logic                        d_valid_q;
  item_kind_e                  d_kind_q;
  logic                        d_epoch_q;
  logic                        d_new_frame_q;
  line_addr_t                  d_line_addr_q;
  slot_t                       d_slot_q;
  logic       [     Lines-1:0] d_hit_q;
  logic                        d_alloc_valid_q;
  line_t                       d_alloc_line_q;
  logic                        d_same_q;
  logic                        d_done;
  logic       [     Lines-1:0] hit;
  logic                        any_hit;
  line_t                       hit_line;

  // line table
  logic       [     Lines-1:0] valid_q;
  logic       [     Lines-1:0] valid_d;
  logic       [     Lines-1:0] filling_q;
  logic       [     Lines-1:0] filling_d;
  logic       [     Lines-1:0] write_busy_q;
  logic       [     Lines-1:0] write_busy_d;
  logic       [     Lines-1:0] drain_q;
  logic       [     Lines-1:0] drain_d;
  logic       [           1:0] frame_q           [Lines];
  logic       [           1:0] frame_d           [Lines];
  line_addr_t                  tag_q             [Lines];
  line_addr_t                  tag_d             [Lines];
  logic       [UnwrittenW-1:0] unwritten_q       [Lines];
  logic       [UnwrittenW-1:0] unwritten_d       [Lines];
  logic       [      AgeW-1:0] age_q             [Lines];
  logic       [      AgeW-1:0] age_d             [Lines];
  logic       [     Lines-1:0] dirty_q;
  logic       [     Lines-1:0] dirty_d;
  logic       [     Lines-1:0] due_q;
  logic       [     Lines-1:0] write_candidate;
  logic       [     Lines-1:0] spare;
  logic       [     Lines-1:0] clean;
  logic       [     Lines-1:0] idle;
  logic       [     Lines-1:0] waiting;
  logic                        write_next_found;
  line_t                       write_next;
  logic                        write_found_q;
  line_t                       write_line_q;
  logic                        victim_next_found;
  line_t                       first_next;
  logic                        victim_found_q;
  line_t                       first_q;
  logic                        first_usable;
  line_t                       second_next;
  line_t                       second_q;
  logic       [      AgeW-1:0] age_limit;
  logic       [     Lines-1:0] invalid;
  logic                        write_found;
  line_t                       write_line;
  logic                        victim_found;
  line_t                       victim;
  line_t                       victim_pointer_q;
  line_t                       victim_pointer_d;
  logic       [FillCountW-1:0] fill_count_q;
  logic       [FillCountW-1:0] fill_count_d;
  logic                        draining_q;
  logic                        draining_d;

  // operation chosen this cycle
  logic                        alloc;
  logic                        write_room;
  logic                        incr_taken;
  logic                        released_d;
  logic                        frame_done_d;
  axi_error_t                  error_d;
  logic       [     StatW-1:0] lost_d;
  logic       [     StatW-1:0] lost_line_d;
  logic       [     StatW-1:0] lost_q;
  logic       [     StatW-1:0] lost_line_q;


  assign r_line = r_id_i[LineW-1:0];
  assign fill_line_o = victim;
  assign fill_addr_o = tag_q[fill_head_i];
  assign pending_close_new_frame_o = d_new_frame_q;
  assign pending_close_epoch_o = d_epoch_q;

  // tag compare
  always_comb begin
    for (int line = 0; line < Lines; line++) begin
      c_hit[line] = valid_q[line] && (tag_q[line] == c_line_addr_i);
    end
  end

  // a limit of zero is taken as one
  assign age_limit = (age_cycles_i == '0) ? AgeW'(1) : age_cycles_i;

  // line flags
  always_comb begin
    for (int line = 0; line < Lines; line++) begin
      write_candidate[line] = valid_q[line] && !filling_q[line] && !write_busy_q[line] &&
          dirty_q[line] && (due_q[line] || drain_q[line]);
      spare[line] = valid_q[line] && !filling_q[line] && !drain_q[line] &&
          (!write_busy_q[line] || !dirty_q[line]);
      clean[line] = spare[line] && !write_busy_q[line] && !dirty_q[line];
      idle[line] = spare[line] && !write_busy_q[line] && dirty_q[line];
      waiting[line] = spare[line] && write_busy_q[line];
      invalid[line] = !valid_q[line];
    end
  end

  // first line of a set at or after the pointer, wrapping
  function automatic line_t next_from(input logic [Lines-1:0] lines, input line_t pointer);
    line_t found;
    found = '0;
    for (int line = Lines - 1; line >= 0; line--) begin
      if (lines[line]) begin
        found = line_t'(line);
      end
    end
    for (int line = Lines - 1; line >= 0; line--) begin
      if (lines[line] && line_t'(line) >= pointer) begin
        found = line_t'(line);
      end
    end
    return found;
  endfunction

  // last line of a set before the pointer, wrapping
  function automatic line_t last_before(input logic [Lines-1:0] lines, input line_t pointer);
    line_t found;
    found = '0;
    for (int line = 0; line < Lines; line++) begin
      if (lines[line]) begin
        found = line_t'(line);
      end
    end
    for (int line = 0; line < Lines; line++) begin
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
    for (int line = Lines - 1; line >= 0; line--) begin
      if (write_candidate[line]) begin
        write_next = line_t'(line);
      end
    end

    // an invalid line, else the next clean resident line from the pointer, else a dirty one, else
    // a clean line still waiting for its write response. A dirty or waiting victim leaves a write
    // of its address outstanding, and a later miss to it waits for the response before its fill,
    // so those lines are taken last. The second choice comes from the other end so that it
    // differs whenever two lines qualify.
    victim_next_found = 1'b1;
    if (invalid != '0) begin
      first_next  = next_from(invalid, '0);
      second_next = last_before(invalid, '0);
    end else if (clean != '0) begin
      first_next  = next_from(clean, victim_pointer_q);
      second_next = last_before(clean, victim_pointer_q);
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
    for (int line = 0; line < Lines; line++) begin
      if (hit[line]) begin
        hit_line = line_t'(line);
      end
    end
  end

  assign write_room = pending_count_i < PendingCountW'(PendingDepth) && write_queue_room_i;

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
    r_take_o = 1'b0;
    b_take_o = 1'b0;
    d_done = 1'b0;
    released_d = 1'b0;
    frame_done_d = 1'b0;
    error_d = '0;
    lost_d = '0;
    lost_line_d = '0;
    fill_push_o = 1'b0;
    pending_close_o = 1'b0;
    pending_disown_o = 1'b0;

    op_valid_o = 1'b0;
    op_incr_o = 1'b0;
    op_alloc_o = 1'b0;
    op_merge_o = 1'b0;
    op_line_o = '0;
    op_slot_o = '0;
    write_push_o = 1'b0;
    write_addr_o = '0;

    pending_push_o = 1'b0;
    pending_push_addr_o = '0;
    pending_push_carry_o = '0;
    pending_push_owned_o = 1'b0;
    pending_push_line_o = '0;
    pending_push_frame_o = '0;
    pending_push_drain_o = 1'b0;

    // age of the oldest unwritten increment
    for (int line = 0; line < Lines; line++) begin
      if (!dirty_q[line]) begin
        age_d[line] = '0;
      end else if (age_q[line] != AgeMax) begin
        age_d[line] = age_q[line] + 1'b1;
      end else begin
        age_d[line] = age_q[line];
      end
    end

    // drained lines leave once clean and idle
    for (int line = 0; line < Lines; line++) begin
      if (drain_q[line] && valid_q[line] && !filling_q[line] && !write_busy_q[line] &&
          !dirty_q[line]) begin
        valid_d[line] = 1'b0;
        drain_d[line] = 1'b0;
        frame_d[line] = '0;
      end
    end
    if (draining_q && drain_q == '0 && !pending_any_drain_i) begin
      draining_d   = 1'b0;
      frame_done_d = 1'b1;
      released_d   = 1'b1;
    end

    if (r_valid_i) begin
      // fill return
      r_take_o = 1'b1;
      fill_count_d = fill_count_q - 1'b1;
      if (r_resp_i[1]) begin
        error_d = '{
            valid: 1'b1,
            addr: AddrW'({tag_q[r_line], 5'b0}),
            id: r_id_i,
            resp: r_resp_i,
            read: 1'b1
        };
        lost_d = unwritten_q[r_line];
        valid_d[r_line] = 1'b0;
        filling_d[r_line] = 1'b0;
        drain_d[r_line] = 1'b0;
        frame_d[r_line] = '0;
        unwritten_d[r_line] = '0;
        dirty_d[r_line] = 1'b0;
      end else begin
        filling_d[r_line] = 1'b0;
        op_valid_o = 1'b1;
        op_merge_o = 1'b1;
        op_line_o = r_line;

        // a line already due is written back with its merged data in the same cycle, so the
        // fill return does not wait for the write-back choice of a later cycle
        if ((due_q[r_line] || drain_q[r_line]) && write_room) begin
          pending_push_o = 1'b1;
          pending_push_addr_o = tag_q[r_line];
          pending_push_carry_o = unwritten_q[r_line];
          pending_push_owned_o = 1'b1;
          pending_push_line_o = r_line;
          pending_push_frame_o = frame_q[r_line];
          pending_push_drain_o = drain_q[r_line];
          unwritten_d[r_line] = '0;
          dirty_d[r_line] = 1'b0;
          age_d[r_line] = '0;
          write_busy_d[r_line] = 1'b1;
          write_push_o = 1'b1;
          write_addr_o = tag_q[r_line];
        end
      end
    end else if (b_valid_i) begin
      // write response, in issue order
      b_take_o = 1'b1;
      if (b_i.resp[1]) begin
        error_d = '{
            valid: 1'b1,
            addr: AddrW'({pending_head_addr_i, 5'b0}),
            id: b_i.id,
            resp: b_i.resp,
            read: 1'b0
        };
        lost_d = pending_head_carry_i;
        if (pending_head_owned_i) begin
          // the line holds the failed increments, so it is dropped and counted with them
          lost_line_d = unwritten_q[pending_head_line_i];
          valid_d[pending_head_line_i] = 1'b0;
          write_busy_d[pending_head_line_i] = 1'b0;
          drain_d[pending_head_line_i] = 1'b0;
          frame_d[pending_head_line_i] = '0;
          unwritten_d[pending_head_line_i] = '0;
          dirty_d[pending_head_line_i] = 1'b0;
        end
      end else if (pending_head_owned_i) begin
        write_busy_d[pending_head_line_i] = 1'b0;
      end
    end else if (write_found && write_room) begin
      // age or drain write-back
      pending_push_o = 1'b1;
      pending_push_addr_o = tag_q[write_line];
      pending_push_carry_o = unwritten_q[write_line];
      pending_push_owned_o = 1'b1;
      pending_push_line_o = write_line;
      pending_push_frame_o = frame_q[write_line];
      pending_push_drain_o = drain_q[write_line];
      unwritten_d[write_line] = '0;
      dirty_d[write_line] = 1'b0;
      age_d[write_line] = '0;
      write_busy_d[write_line] = 1'b1;
      op_valid_o = 1'b1;
      op_line_o = write_line;
      write_push_o = 1'b1;
      write_addr_o = tag_q[write_line];
    end else if (d_valid_q) begin
      if (d_kind_q == ItemToken) begin
        // a token waits for the drain before it
        if (!draining_q) begin
          d_done = 1'b1;
          pending_close_o = 1'b1;
          if (d_new_frame_q) begin
            draining_d = 1'b1;
            for (int line = 0; line < Lines; line++) begin
              if (valid_q[line] && frame_q[line][d_epoch_q]) begin
                drain_d[line] = 1'b1;
              end
            end
          end else begin
            released_d = 1'b1;
            for (int line = 0; line < Lines; line++) begin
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
          for (int line = 0; line < Lines; line++) begin
            if (hit[line]) begin
              if (unwritten_q[line] != UnwrittenMax) begin
                unwritten_d[line] = unwritten_q[line] + 1'b1;
              end
              dirty_d[line] = 1'b1;
              frame_d[line][d_epoch_q] = 1'b1;
            end
          end
          op_valid_o = 1'b1;
          op_incr_o  = 1'b1;
          op_line_o  = hit_line;
          op_slot_o  = d_slot_q;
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
        pending_disown_o = write_busy_q[victim];
        if (valid_q[victim] && dirty_q[victim]) begin
          pending_push_o = 1'b1;
          pending_push_addr_o = tag_q[victim];
          pending_push_carry_o = unwritten_q[victim];
          pending_push_owned_o = 1'b0;
          pending_push_line_o = victim;
          pending_push_frame_o = frame_q[victim];
          pending_push_drain_o = 1'b0;
          write_push_o = 1'b1;
          write_addr_o = tag_q[victim];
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
        fill_push_o = 1'b1;
        op_valid_o = 1'b1;
        op_alloc_o = 1'b1;
        op_line_o = victim;
        op_slot_o = d_slot_q;
      end
    end
  end

  assign c_ready_o = !d_valid_q || d_done;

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
      for (int line = 0; line < Lines; line++) begin
        frame_q[line] <= '0;
        tag_q[line] <= '0;
        unwritten_q[line] <= '0;
        age_q[line] <= '0;
      end
      d_valid_q <= 1'b0;
      d_alloc_valid_q <= 1'b0;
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
      for (int line = 0; line < Lines; line++) begin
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
      if (c_ready_o) begin
        d_valid_q <= c_valid_i;
        d_alloc_valid_q <= c_valid_i && alloc;
      end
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
    if (c_ready_o && c_valid_i) begin
      d_kind_q <= c_kind_i;
      d_epoch_q <= c_epoch_i;
      d_new_frame_q <= c_new_frame_i;
      d_line_addr_q <= c_line_addr_i;
      d_slot_q <= c_slot_i;
      d_hit_q <= c_hit;
      d_alloc_line_q <= victim;
      d_same_q <= c_line_addr_i == d_line_addr_q;
    end
  end

  // protocol
  `FC_ASSERT(hist_fill_expected, r_valid_i |-> valid_q[r_line] && filling_q[r_line])
  `FC_ASSERT(hist_fill_id, r_valid_i |-> r_id_i < AxiIdW'(Lines) && r_last_i)
  `FC_ASSERT(hist_response_expected, b_valid_i |-> pending_head_valid_i && b_i.id == HistWriteId)
  `FC_ASSERT(
      hist_owner_busy,
      b_valid_i && pending_head_owned_i |-> write_busy_q[pending_head_line_i] && valid_q[pending_head_line_i] && tag_q[pending_head_line_i] == pending_head_addr_i)

  // ownership and counts
  `FC_ASSERT(hist_one_hit, $onehot0(hit))
  `FC_ASSERT(hist_hit_tag,
             d_valid_q && d_kind_q == ItemSingle && any_hit |-> tag_q[hit_line] == d_line_addr_q)
  `FC_ASSERT(hist_fill_limit, fill_count_q <= FillCountW'(MaxFills))
  `FC_ASSERT(hist_fill_count, fill_count_q == FillCountW'($countones(valid_q & filling_q)))
  `FC_ASSERT(hist_busy_resident, (write_busy_q & ~(valid_q & ~filling_q)) == '0)
  `FC_ASSERT(hist_victim_clean, alloc && write_busy_q[victim] |-> !dirty_q[victim])

  // flags kept beside the counts
  for (genvar line = 0; line < Lines; line++) begin : g_line
    `FC_ASSERT(hist_dirty_flag, dirty_q[line] == (unwritten_q[line] != '0))
  end

  // one line per address
  `FC_ASSERT(hist_filling_valid, (filling_q & ~valid_q) == '0)

  for (genvar first = 0; first < Lines; first++) begin : g_unique
    for (genvar second = first + 1; second < Lines; second++) begin : g_pair
      `FC_ASSERT(hist_unique_tag,
                 valid_q[first] && valid_q[second] |-> tag_q[first] != tag_q[second])
    end
  end

  // the corrected hit vector is the exact compare, and no write is queued for an address that
  // another line is filling
  for (genvar line = 0; line < Lines; line++) begin : g_exact
    `FC_ASSERT(hist_hit_exact,
               d_valid_q && d_kind_q == ItemSingle |->
               hit[line] == (valid_q[line] && tag_q[line] == d_line_addr_q))
    `FC_ASSERT(hist_write_not_filling,
               pending_push_o && pending_push_line_o != line_t'(line) |->
               !(filling_q[line] && tag_q[line] == pending_push_addr_o))
  end

  // cases the tests must reach
  `FC_COVER(cov_incr_in_flight, incr_taken && (hit & filling_q) != '0)
  `FC_COVER(cov_pending_full, pending_count_i == PendingCountW'(PendingDepth))
  `FC_COVER(cov_fills_max, fill_count_q == FillCountW'(MaxFills))
  `FC_COVER(cov_fill_error, r_valid_i && r_resp_i[1])
  `FC_COVER(cov_writeback_error, b_valid_i && b_i.resp[1])
  `FC_COVER(cov_drain_old_frame, pending_close_o && d_new_frame_q && drain_d != drain_q)
  `FC_COVER(cov_merge_write, r_take_o && op_merge_o && write_push_o)
  `FC_COVER(cov_dirty_victim, alloc && valid_q[victim] && dirty_q[victim])

endmodule
