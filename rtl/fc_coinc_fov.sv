module fc_coinc_fov
  import fc_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned TableModules = Modules
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic   [Lanes-1:0] in_valid_i,
    input  event_t [Lanes-1:0] in_i,
    output logic   [Lanes-1:0] in_ready_o,
    output logic   [Lanes-1:0] out_valid_o,
    output event_t [Lanes-1:0] out_o,
    input  logic   [Lanes-1:0] out_ready_i,
    output logic   [Lanes-1:0] reject_o,

    // table access from the register block
    /* verilator lint_off UNUSEDSIGNAL */
    // the upper index bits only address the span table
    input  table_bus_t                table_bus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bank_copy_t                table_copy_i,
    output logic       [ApbDataW-1:0] table_read_o
);

  `include "fc_assert.svh"

  localparam int unsigned ModuleW = $clog2(Modules);
  localparam int unsigned TableIndexW = $clog2(TableModules);
  localparam int unsigned FovIndexW = 2 * ModuleW;

  typedef logic [TableModules-1:0] row_t;

  // two banks of module-pair rows, row the lower module
  row_t [            1:0][TableModules-1:0] table_q;

  logic [    ModuleW-1:0]                   bus_module;
  logic [TableIndexW-1:0]                   bus_row;
  logic                                     bus_in_table;
  logic                                     bus_write;

  assign bus_module = table_bus_i.index[ModuleW-1:0];
  assign bus_row = TableIndexW'(bus_module);
  assign bus_in_table = {1'b0, bus_module} < (ModuleW + 1)'(TableModules);
  assign bus_write = table_bus_i.write && table_bus_i.target == BankTableFov;

  // A bus write wins over the copy for its own row, so that a write accepted in the cycle of the
  // copy is kept.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar row = 0; row < TableModules; row++) begin : g_row
      logic                written;
      logic                copied;
      /* verilator lint_off UNUSEDSIGNAL */
      // a table of fewer modules keeps only their columns
      logic [ApbDataW-1:0] merged;
      /* verilator lint_on UNUSEDSIGNAL */

      assign written = bus_write && bus_in_table && table_bus_i.bank == 1'(bank) &&
          bus_row == TableIndexW'(row);
      assign copied = table_copy_i.valid && table_copy_i.source != 1'(bank);
      assign merged = strobe_merge(
          ApbDataW'(table_q[bank][row]), table_bus_i.data, table_bus_i.strb
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          table_q[bank][row] <= '1;
        end else if (written) begin
          table_q[bank][row] <= merged[TableModules-1:0];
        end else if (copied) begin
          table_q[bank][row] <= table_q[1-bank][row];
        end
      end
    end
  end

  assign table_read_o = bus_in_table ? ApbDataW'(table_q[table_bus_i.bank][bus_row]) : '0;

  // lookup lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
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
    /* verilator lint_off UNUSEDSIGNAL */
    // the row is never above the column, so the column alone is range checked
    logic   [  ModuleW-1:0] row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic   [  ModuleW-1:0] column;
    logic                   in_table;

    assign module_a = in_i[lane].crystal_a[CrystalW-1-:ModuleW];
    assign module_b = in_i[lane].crystal_b[CrystalW-1-:ModuleW];

    assign out_free = !out_valid_q || out_ready_i[lane];
    assign index_ready = !index_valid_q || out_free;
    assign in_ready_o[lane] = index_ready;

    // row is the lower module, column the higher
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        index_valid_q <= 1'b0;
        index_q <= '0;
      end else if (index_ready) begin
        index_valid_q <= in_valid_i[lane];
        index_q <= (module_a < module_b) ? {module_a, module_b} : {module_b, module_a};
      end
    end

    always_ff @(posedge clk_i) begin
      if (index_ready) begin
        index_event_q <= in_i[lane];
      end
    end

    assign row = index_q[FovIndexW-1:ModuleW];
    assign column = index_q[ModuleW-1:0];
    assign in_table = {1'b0, column} < (ModuleW + 1)'(TableModules);
    assign accepted = (index_event_q.kind == ItemToken) ||
        (in_table && table_q[index_event_q.epoch][TableIndexW'(row)][TableIndexW'(column)]);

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

    assign out_valid_o[lane] = out_valid_q;
    assign out_o[lane] = out_q;
    assign reject_o[lane] = index_valid_q && out_free && !accepted;

    `FC_ASSERT_HANDSHAKE(fov_out, out_valid_o[lane], out_ready_i[lane], out_o[lane])
  end

  `FC_ASSERT(fov_write_row, bus_write |-> table_bus_i.index < TableWordW'(Modules))
  `FC_ASSERT_INIT(
      fov_table_modules,
      TableModules >= 2 && TableModules <= Modules && (TableModules & (TableModules - 1)) == 0)

endmodule
