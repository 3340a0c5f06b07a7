module fc_hist_pending_check
  import fc_pkg::*;
#(
    parameter int unsigned Depth = 2,
    parameter int unsigned KeyW = 2,
    localparam int unsigned LineAddrW = AddrW - 5,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 push_i,
    input logic [     KeyW-1:0] push_key_i,
    input logic [     KeyW-1:0] push_carry_key_i,
    input logic                 push_owned_i,
    input logic [HistLineW-1:0] push_line_i,
    input logic [          1:0] push_frame_i,
    input logic                 push_drain_i,
    input logic                 pop_i,
    input logic                 disown_i,
    input logic [HistLineW-1:0] disown_line_i,
    input logic                 close_i,
    input logic                 close_new_frame_i,
    input logic                 close_epoch_i,
    input logic [     KeyW-1:0] lookup_key_i,
    input logic [     KeyW-1:0] watched_key_i,
    input logic                 tag_i
);

  // the list only tests addresses for equality, so a few address values stand for all of them
  logic [LineAddrW-1:0] push_addr_i;
  logic [   StatW-1:0] push_carry_i;
  logic [LineAddrW-1:0] lookup_addr_i;
  logic [LineAddrW-1:0] watched_addr_i;

  assign push_addr_i = {{(LineAddrW - KeyW) {1'b1}}, push_key_i};
  assign push_carry_i = StatW'(push_carry_key_i);
  assign lookup_addr_i = {{(LineAddrW - KeyW) {1'b1}}, lookup_key_i};
  assign watched_addr_i = {{(LineAddrW - KeyW) {1'b1}}, watched_key_i};

  logic                 head_valid;
  logic [LineAddrW-1:0] head_addr;
  logic [    StatW-1:0] head_carry;
  logic                 head_owned;
  logic [HistLineW-1:0] head_line;
  logic                 any_drain;
  logic                 lookup_match;
  logic [   CountW-1:0] count;

  fc_hist_pending #(
      .Depth(Depth)
  ) u_pending (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push_i),
      .push_addr_i      (push_addr_i),
      .push_carry_i     (push_carry_i),
      .push_owned_i     (push_owned_i),
      .push_line_i      (push_line_i),
      .push_frame_i     (push_frame_i),
      .push_drain_i     (push_drain_i),
      .pop_i            (pop_i),
      .head_valid_o     (head_valid),
      .head_addr_o      (head_addr),
      .head_carry_o     (head_carry),
      .head_owned_o     (head_owned),
      .head_line_o      (head_line),
      .disown_i         (disown_i),
      .disown_line_i    (disown_line_i),
      .close_i          (close_i),
      .close_new_frame_i(close_new_frame_i),
      .close_epoch_i    (close_epoch_i),
      .any_drain_o      (any_drain),
      .lookup_addr_i    (lookup_addr_i),
      .lookup_match_o   (lookup_match),
      .count_o          (count)
  );

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // the histogrammer pushes only with room and pops only a written entry
  logic [CountW-1:0] outstanding_q;

  always_comb begin
    if (rst_ni) begin
      if (push_i) assume (outstanding_q < CountW'(Depth) || pop_i);
      if (pop_i) assume (outstanding_q != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // writes outstanding to one arbitrary address
  logic [LineAddrW-1:0] watched_q;
  logic [LineAddrW-1:0] watched;
  logic [   CountW-1:0] watched_count_q;

  always_ff @(posedge clk_i) begin
    watched_q <= watched;
  end

  assign watched = started_q ? watched_q : watched_addr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_count_q <= '0;
    end else begin
      watched_count_q <= watched_count_q + CountW'(push_i && push_addr_i == watched) -
          CountW'(pop_i && head_addr == watched);
    end
  end

  // tracked entry
  logic                 tracked_q;
  logic                 left_q;
  logic [   CountW-1:0] ahead_q;
  logic [LineAddrW-1:0] tracked_addr_q;
  logic [    StatW-1:0] tracked_carry_q;
  logic [HistLineW-1:0] tracked_line_q;
  logic                 tracked_owned_q;
  logic                 tag_push;

  assign tag_push = push_i && tag_i && !tracked_q && !left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      left_q <= 1'b0;
      ahead_q <= '0;
      tracked_addr_q <= '0;
      tracked_carry_q <= '0;
      tracked_line_q <= '0;
      tracked_owned_q <= 1'b0;
    end else if (tag_push) begin
      tracked_q <= 1'b1;
      ahead_q <= outstanding_q - CountW'(pop_i);
      tracked_addr_q <= push_addr_i;
      tracked_carry_q <= push_carry_i;
      tracked_line_q <= push_line_i;
      tracked_owned_q <= push_owned_i;
    end else if (tracked_q) begin
      if (disown_i && disown_line_i == tracked_line_q) begin
        tracked_owned_q <= 1'b0;
      end
      if (pop_i) begin
        if (ahead_q == '0) begin
          tracked_q <= 1'b0;
          left_q <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (count == outstanding_q);
      assert (head_valid == (outstanding_q != '0));
      assert (watched_count_q <= outstanding_q);
      if (lookup_addr_i == watched) begin
        assert (lookup_match == (watched_count_q != '0));
      end
      if (tracked_q) begin
        assert (ahead_q < outstanding_q);
      end
      if (tracked_q && ahead_q == '0) begin
        assert (head_valid && head_addr == tracked_addr_q && head_carry == tracked_carry_q &&
                head_line == tracked_line_q && head_owned == tracked_owned_q);
      end
    end
  end

  // reachability of the checked cases
`ifdef COVER
  always_comb begin
    if (rst_ni) begin
      cover (left_q && watched_count_q == CountW'(Depth) && lookup_match);
      cover (tracked_q && ahead_q == '0 && !head_owned && outstanding_q == CountW'(Depth));
    end
  end
`endif

endmodule
