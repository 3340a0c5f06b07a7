module fc_ram_1rw #(
  parameter int unsigned Depth = 2048,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             request_i,
  input  logic             write_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] write_data_i,
  output logic [Width-1:0] read_data_o
);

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

endmodule
