module fc_csr_table
  import fc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // register side
    input  logic       setup_read_i,
    input  logic       access_read_i,
    input  logic       write_i,
    input  logic       select_active_i,
    input  crystal_t   index_i,
    input  cal_entry_t data_i,
    input  logic       active_table_i,
    output logic       pending_o,
    output logic       done_o,

    // calibration table port
    output table_notice_t notice_o,
    output logic          request_o,
    output logic          write_o,
    output logic          bank_o,
    output crystal_t      addr_o,
    output cal_entry_t    data_o,
    input  logic          valid_i
);

  `include "fc_assert.svh"

  typedef struct packed {
    logic       valid;
    logic       write;
    logic       bank;
    crystal_t   addr;
    cal_entry_t data;
  } access_t;

  logic    pending_q;
  logic    issue_read;
  logic    issue;
  access_t notice_q;
  access_t request_q;

  // a read leaves in its setup phase, or in the access phase when a refusal in the setup phase or a
  // reset held it back
  assign issue_read = !pending_q && (setup_read_i || access_read_i);
  assign issue = issue_read || write_i;
  assign done_o = pending_q && valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (issue_read) begin
      pending_q <= 1'b1;
    end else if (done_o) begin
      pending_q <= 1'b0;
    end
  end

  // The calibration stage sees each access one cycle ahead as a notice, so that it can keep the
  // bank free by holding back one single.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_q  <= '0;
      request_q <= '0;
    end else begin
      notice_q.valid <= issue;
      notice_q.write <= write_i;
      if (issue) begin
        notice_q.bank <= active_table_i ^ !select_active_i;
        notice_q.addr <= index_i;
        notice_q.data <= data_i;
      end
      request_q <= notice_q;
    end
  end

  assign pending_o = pending_q;
  assign notice_o.valid = notice_q.valid;
  assign notice_o.write = notice_q.write;
  assign notice_o.bank = notice_q.bank;
  assign request_o = request_q.valid;
  assign write_o = request_q.write;
  assign bank_o = request_q.bank;
  assign addr_o = request_q.addr;
  assign data_o = request_q.data;

  `FC_ASSERT(table_one_read, pending_q |-> !issue_read)
  `FC_ASSERT(table_read_or_write, !(issue_read && write_i))
  `FC_ASSERT(table_bank_free, request_o && !write_o |-> pending_q)

endmodule
