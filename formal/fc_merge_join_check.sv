module fc_merge_join_check
  import fc_pkg::*;
#(
    parameter int unsigned NumLinks = 2,
    parameter int unsigned OffsetW = 4,
    parameter int unsigned JoinCycles = 8
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [NumLinks-1:0]              enable_i,
    input logic [NumLinks-1:0]              run_i,
    input logic [NumLinks-1:0]              arrive_i,
    input logic [NumLinks-1:0][OffsetW-1:0] arrive_offset_i,
    input logic [NumLinks-1:0]              leaf_valid_i,
    input logic [NumLinks-1:0][OffsetW-1:0] leaf_offset_i,
    input logic [NumLinks-1:0]              wmark_valid_i,
    input logic [NumLinks-1:0][OffsetW-1:0] wmark_offset_i,
    input logic                             out_ready_i
);

  localparam int unsigned HighW = TimeW - OffsetW;
  localparam int unsigned JoinW = $clog2(JoinCycles + 1);

  // every time shares one upper part, past 2^47, so the modulo compare is exact
  localparam logic [HighW-1:0] High = {1'b1, (HighW - 1)'(0)} | HighW'(5);

  typedef enum logic [1:0] {
    LinkOff,
    LinkJoin,
    LinkRun
  } link_state_e;

  typedef struct packed {
    logic               valid;
    logic [OffsetW-1:0] offset;
  } bound_t;

  link_state_e [NumLinks-1:0]              state_q;
  logic        [NumLinks-1:0][  JoinW-1:0] join_count_q;
  bound_t      [NumLinks-1:0]              arrival_q;
  bound_t      [NumLinks-1:0]              floor_q;
  bound_t      [NumLinks-1:0]              accepted_q;
  logic        [NumLinks-1:0]              held_q;
  logic        [NumLinks-1:0][OffsetW-1:0] held_offset_q;

  logic        [NumLinks-1:0]              joined;
  logic        [NumLinks-1:0]              running;
  logic        [NumLinks-1:0]              head_valid;
  raw_single_t [NumLinks-1:0]              leaf;
  wmark_t      [NumLinks-1:0]              leaf_wmark;
  wmark_t      [NumLinks-1:0]              last_arrival;
  logic        [NumLinks-1:0]              leaf_ready;
  logic                                    out_valid;
  raw_single_t                             out;
  wmark_t                                  out_wmark;
  wmark_t                                  latest;
  wmark_t                                  latest_q;
  wmark_t                                  latest_late_q;

  // reset in the first cycle only
  logic                                    started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // links as the ingress presents them: a join offers no watermark in its first cycle and then M,
  // for at least JoinCycles cycles before the link runs, and a disable drops the head
  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    assign joined[link] = state_q[link] != LinkOff;
    assign running[link] = state_q[link] == LinkRun;
    assign head_valid[link] = leaf_valid_i[link] && running[link];

    assign leaf[link].raw_time = {High, leaf_offset_i[link]};
    assign leaf[link].crystal = crystal_t'(link);
    assign leaf[link].energy = '0;
    assign leaf[link].pileup = 1'b0;

    always_comb begin
      leaf_wmark[link] = '0;
      if (state_q[link] == LinkJoin && join_count_q[link] != '0) begin
        leaf_wmark[link] = latest_late_q;
      end else if (running[link]) begin
        leaf_wmark[link] = '{valid: wmark_valid_i[link], value: {High, wmark_offset_i[link]}};
      end
    end

    assign last_arrival[link] = '{
            valid: joined[link] && arrival_q[link].valid,
            value: {High, arrival_q[link].offset}
        };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[link] <= LinkOff;
        join_count_q[link] <= '0;
        arrival_q[link] <= '0;
        floor_q[link] <= '0;
        accepted_q[link] <= '0;
        held_q[link] <= 1'b0;
        held_offset_q[link] <= '0;
      end else begin
        unique case (state_q[link])
          LinkOff: begin
            if (enable_i[link]) begin
              state_q[link] <= LinkJoin;
              join_count_q[link] <= '0;
            end
          end
          LinkJoin: begin
            if (!enable_i[link]) begin
              state_q[link] <= LinkOff;
            end else if (join_count_q[link] == JoinW'(JoinCycles - 1)) begin
              if (run_i[link]) state_q[link] <= LinkRun;
            end else begin
              join_count_q[link] <= join_count_q[link] + 1'b1;
            end
          end
          LinkRun: begin
            if (!enable_i[link]) begin
              state_q[link] <= LinkOff;
            end
          end
          default: state_q[link] <= LinkOff;
        endcase

        if (!joined[link]) begin
          arrival_q[link] <= '0;
        end else if (arrive_i[link]) begin
          arrival_q[link] <= '{valid: 1'b1, offset: arrive_offset_i[link]};
        end

        if (!joined[link]) begin
          floor_q[link] <= '0;
          accepted_q[link] <= '0;
        end else begin
          if (leaf_wmark[link].valid && (!floor_q[link].valid ||
                                         floor_q[link].offset < leaf_wmark[link].value[OffsetW-1:0])) begin
            floor_q[link] <= '{valid: 1'b1, offset: leaf_wmark[link].value[OffsetW-1:0]};
          end
          if (head_valid[link] && leaf_ready[link]) begin
            accepted_q[link] <= '{valid: 1'b1, offset: leaf_offset_i[link]};
          end
        end

        held_q[link] <= head_valid[link] && !leaf_ready[link] && enable_i[link];
        held_offset_q[link] <= leaf_offset_i[link];
      end
    end

    // arrivals rise, and heads are past arrivals never below a watermark already offered
    always_comb begin
      if (joined[link] && arrive_i[link] && arrival_q[link].valid) begin
        assume (arrive_offset_i[link] >= arrival_q[link].offset);
      end
      if (leaf_valid_i[link]) begin
        assume (running[link] && arrival_q[link].valid);
        assume (leaf_offset_i[link] <= arrival_q[link].offset);
        assume (wmark_valid_i[link] && wmark_offset_i[link] == leaf_offset_i[link]);
        if (floor_q[link].valid) assume (leaf_offset_i[link] >= floor_q[link].offset);
        if (accepted_q[link].valid) assume (leaf_offset_i[link] >= accepted_q[link].offset);
      end
      // an empty link offers at most its own arrival or M, as max(floor, P, M - S) is
      if (running[link] && !leaf_valid_i[link] && wmark_valid_i[link]) begin
        assume ((arrival_q[link].valid && wmark_offset_i[link] <= arrival_q[link].offset) ||
                (latest_q.valid && wmark_offset_i[link] <= latest_q.value[OffsetW-1:0]));
      end
      if (held_q[link] && running[link]) begin
        assume (leaf_valid_i[link] && leaf_offset_i[link] == held_offset_q[link]);
      end
    end
  end

  fc_merge #(
      .NumLinks(NumLinks)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .joined_i      (joined),
      .last_arrival_i(last_arrival),
      .blocked_i     ('0),
      .arrival_i     ('0),
      .latest_o      (latest),
      .leaf_valid_i  (head_valid),
      .leaf_i        (leaf),
      .leaf_ready_o  (leaf_ready),
      .leaf_wmark_i  (leaf_wmark),
      .out_valid_o   (out_valid),
      .out_o         (out),
      .out_ready_i   (out_ready_i),
      .out_wmark_o   (out_wmark)
  );

  // the ingress offers M two cycles late while it joins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latest_q <= '0;
      latest_late_q <= '0;
    end else begin
      latest_q <= latest;
      latest_late_q <= latest_q;
    end
  end

  // previous output, watermark and M
  bound_t last_out_q;
  bound_t last_wmark_q;
  bound_t last_latest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_out_q <= '0;
      last_wmark_q <= '0;
      last_latest_q <= '0;
    end else begin
      if (out_valid && out_ready_i) begin
        last_out_q <= '{valid: 1'b1, offset: out.raw_time[OffsetW-1:0]};
      end
      last_wmark_q  <= '{valid: out_wmark.valid, offset: out_wmark.value[OffsetW-1:0]};
      last_latest_q <= '{valid: latest.valid, offset: latest.value[OffsetW-1:0]};
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      if (out_valid) begin
        assert (out.raw_time[TimeW-1:OffsetW] == High);
      end
      if (latest.valid) begin
        assert (latest.value[TimeW-1:OffsetW] == High);
      end
      if (out_valid && out_ready_i && last_out_q.valid) begin
        assert (out.raw_time[OffsetW-1:0] >= last_out_q.offset);
      end
      if (out_valid && out_ready_i && out_wmark.valid) begin
        assert (!time_before(out.raw_time, out_wmark.value));
      end
      if (last_wmark_q.valid) begin
        assert (out_wmark.valid && out_wmark.value[OffsetW-1:0] >= last_wmark_q.offset);
      end
      if (last_latest_q.valid) begin
        assert (latest.valid && latest.value[OffsetW-1:0] >= last_latest_q.offset);
      end
    end
  end

  // reachability of a join and a disable under traffic
  logic [NumLinks-1:0] rejoined_q;
  logic [NumLinks-1:0] dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rejoined_q <= '0;
      dropped_q  <= '0;
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        if (state_q[link] == LinkJoin && last_out_q.valid) rejoined_q[link] <= 1'b1;
        if (running[link] && !enable_i[link] && accepted_q[link].valid) dropped_q[link] <= 1'b1;
      end
    end
  end

`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (rejoined_q[1] && running[1] && out_valid && out_ready_i && out.crystal[0]);
      cover (dropped_q[1] && running[0] && out_valid && out_ready_i && last_out_q.valid);
    end
  end
`endif

endmodule
