module fc_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] write_addr_i,
    input  logic [Width-1:0] write_data_i,
    input  logic             read_i,
    input  logic [AddrW-1:0] read_addr_i,
    output logic [Width-1:0] read_data_o
);

  // a read of the address written in the same cycle returns the old word
`ifdef FC_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
    localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [           Rows-1:0][Cols*MacroWidth-1:0] row_data;
    logic [Cols*MacroWidth-1:0]                      write_wide;
    logic [           RowW-1:0]                      write_row;
    logic [           RowW-1:0]                      read_row;
    logic [           RowW-1:0]                      read_row_q;

    assign write_wide = (Cols * MacroWidth)'(write_data_i);
    if (Rows > 1) begin : g_rows
      assign write_row = write_addr_i[AddrW-1-:RowW];
      assign read_row  = read_addr_i[AddrW-1-:RowW];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic                  row_write;
        logic                  row_read;
        logic [MacroAddrW-1:0] write_addr;
        logic [MacroAddrW-1:0] read_addr;

        assign row_write  = write_i && (write_row == RowW'(row));
        assign row_read   = read_i && (read_row == RowW'(row));
        assign write_addr = MacroAddrW'(write_addr_i);
        assign read_addr  = MacroAddrW'(read_addr_i);

        if (MacroDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_read),
              .raddr_in (read_addr),
              .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
              .wen_in   (row_write),
              .waddr_in (write_addr),
              .wdata_in (write_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (MacroDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_read),
              .raddr_in (read_addr),
              .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
              .wen_in   (row_write),
              .waddr_in (write_addr),
              .wdata_in (write_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_read),
              .raddr_in (read_addr),
              .rdata_out(row_data[row][col*MacroWidth+:MacroWidth]),
              .wen_in   (row_write),
              .waddr_in (write_addr),
              .wdata_in (write_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    assign read_data_o = Width'(row_data[read_row_q]);
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[write_addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_o <= mem_q[read_addr_i];
      end
    end
  end

endmodule
