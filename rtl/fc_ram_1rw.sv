module fc_ram_1rw #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             request_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] write_data_i,
    output logic [Width-1:0] read_data_o
);

`ifdef FC_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned MacroDepth = 2048;
    localparam int unsigned MacroWidth = 39;
    localparam int unsigned MacroAddrW = 11;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [           Rows-1:0][Cols*MacroWidth-1:0] row_data;
    logic [Cols*MacroWidth-1:0]                      write_wide;
    logic [           RowW-1:0]                      row;
    logic [           RowW-1:0]                      read_row_q;

    assign write_wide = (Cols * MacroWidth)'(write_data_i);
    if (Rows > 1) begin : g_rows
      assign row = addr_i[AddrW-1-:RowW];
    end else begin : g_one_row
      assign row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (request_i && !write_i) begin
        read_row_q <= row;
      end
    end

    for (genvar index = 0; index < Rows; index++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (request_i && (row == RowW'(index))),
            .we_in  (write_i),
            .addr_in(MacroAddrW'(addr_i)),
            .wd_in  (write_wide[col*MacroWidth+:MacroWidth]),
            .rd_out (row_data[index][col*MacroWidth+:MacroWidth])
        );
      end
    end

    assign read_data_o = Width'(row_data[read_row_q]);
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (request_i) begin
        if (write_i) begin
          mem_q[addr_i] <= write_data_i;
        end else begin
          read_data_o <= mem_q[addr_i];
        end
      end
    end
  end

endmodule
