module fc_skid_check (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_valid_i,
    input logic [7:0] in_data_i,
    input logic       out_ready_i,
    input logic       tag_i
);

  // bit 7 marks the one tracked item
  typedef logic [7:0] item_t;

  logic        in_ready;
  logic        out_valid;
  item_t       out_data;
  logic        push;
  logic        pop;
  logic        tag_push;
  logic  [1:0] count_q;

  fc_skid #(
      .T(item_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 2'(push) - 2'(pop);
    end
  end

  // tracked item
  logic  tracked_q;
  logic  left_q;
  item_t tracked_data_q;
  logic  ahead_q;

  assign tag_push = push && tag_i && !tracked_q && !left_q;

  always_comb begin
    if (push) assume (in_data_i[7] == tag_push);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      left_q <= 1'b0;
      tracked_data_q <= '0;
      ahead_q <= 1'b0;
    end else if (tag_push) begin
      tracked_q <= 1'b1;
      tracked_data_q <= in_data_i;
      ahead_q <= (count_q - 2'(pop)) != 2'd0;
    end else if (tracked_q && pop) begin
      if (!ahead_q) begin
        tracked_q <= 1'b0;
        left_q <= 1'b1;
      end else begin
        ahead_q <= 1'b0;
      end
    end
  end

  // output held until taken
  logic  hold_q;
  item_t hold_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_data_q <= '0;
    end else begin
      hold_q <= out_valid && !out_ready_i;
      hold_data_q <= out_data;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (count_q <= 2'd2);
      assert (!push || count_q < 2'd2 || pop);
      assert (!in_ready || count_q < 2'd2);
      assert (!pop || count_q != 2'd0);
      assert (out_valid == (count_q != 2'd0));
      assert (!hold_q || (out_valid && out_data == hold_data_q));
      assert (!tracked_q || {1'b0, ahead_q} < count_q);
      assert (!(tracked_q && !ahead_q) || (out_valid && out_data == tracked_data_q));
      assert (!(out_valid && out_data[7]) || (tracked_q && !ahead_q));
    end
  end

endmodule
