module fc_coinc_fov
  import fc_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            in_valid_i,
    input  event_t          in_i,
    output logic            in_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fov tables of the banks are read here
    input  bank_cfg_t [1:0] bank_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            out_valid_o,
    output event_t          out_o,
    input  logic            out_ready_i,
    output logic            reject_o
);

  `include "fc_assert.svh"

  localparam int unsigned ModuleW = $clog2(Modules);
  localparam int unsigned FovIndexW = 2 * ModuleW;

  logic                   index_valid_q;
  event_t                 index_event_q;
  logic   [FovIndexW-1:0] index_q;
  logic                   out_valid_q;
  event_t                 out_q;
  logic   [  ModuleW-1:0] module_a;
  logic   [  ModuleW-1:0] module_b;
  logic                   index_ready;
  logic                   out_free;
  logic                   accepted;

  assign module_a = in_i.crystal_a[CrystalW-1-:ModuleW];
  assign module_b = in_i.crystal_b[CrystalW-1-:ModuleW];

  assign out_free = !out_valid_q || out_ready_i;
  assign index_ready = !index_valid_q || out_free;
  assign in_ready_o = index_ready;

  // row is the lower module, column the higher
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_valid_q <= 1'b0;
      index_q <= '0;
    end else if (index_ready) begin
      index_valid_q <= in_valid_i;
      index_q <= (module_a < module_b) ? {module_a, module_b} : {module_b, module_a};
    end
  end

  always_ff @(posedge clk_i) begin
    if (index_ready) begin
      index_event_q <= in_i;
    end
  end

  // table lookup
  assign accepted = (index_event_q.kind == ItemToken) || bank_i[index_event_q.epoch].fov[index_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= index_valid_q && accepted;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_q <= index_event_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;
  assign reject_o = index_valid_q && out_free && !accepted;

  `FC_ASSERT_HANDSHAKE(fov_out, out_valid_o, out_ready_i, out_o)

endmodule
