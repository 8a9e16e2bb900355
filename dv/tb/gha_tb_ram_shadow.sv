// Copy of every row written into a single-port RAM wrapper
module gha_tb_ram_shadow #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64
) (
    input logic clk,
    input logic ce,
    input logic we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [WIDTH-1:0] wdata
);
  logic [WIDTH-1:0] rows[DEPTH];
  // set for one cycle after a row write, with the row written
  logic written;
  logic [$clog2(DEPTH)-1:0] written_addr;

  initial written = 1'b0;

  always @(posedge clk) begin
    written <= ce && we;
    written_addr <= addr;
    if (ce && we) rows[addr] <= wdata;
  end

endmodule
