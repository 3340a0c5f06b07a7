// observes the merged and calibrated streams inside fc_cdu for the testbench checkers
module fc_probe
  import fc_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        merged_valid,
  input logic        merged_ready,
  input raw_single_t merged_single,
  input logic        cal_valid,
  input logic        cal_ready,
  input cal_item_t   cal_item
);

  import "DPI-C" function void fc_probe_merged(
    input longint unsigned raw_time,
    input int unsigned crystal
  );
  import "DPI-C" function void fc_probe_cal(
    input int unsigned     kind,
    input int unsigned     epoch,
    input longint unsigned cal_time,
    input int unsigned     crystal,
    input int unsigned     energy
  );

  always_ff @(posedge clk_i) begin
    if (rst_ni && merged_valid && merged_ready) begin
      fc_probe_merged(64'(merged_single.raw_time), 32'(merged_single.crystal));
    end
    if (rst_ni && cal_valid && cal_ready) begin
      fc_probe_cal(32'(cal_item.kind), 32'(cal_item.epoch), 64'(cal_item.cal_time),
                   32'(cal_item.crystal), 32'(cal_item.energy));
    end
  end

endmodule

bind fc_cdu fc_probe u_probe (
  .clk_i        (clk_i),
  .rst_ni       (rst_n),
  .merged_valid (merged_valid),
  .merged_ready (merged_ready),
  .merged_single(merged_single),
  .cal_valid    (cal_valid),
  .cal_ready    (cal_ready),
  .cal_item     (cal_item)
);
