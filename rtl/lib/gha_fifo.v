// Synchronous FIFO in flops
module gha_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire [WIDTH-1:0] push_data,
    input wire pop,
    output wire [WIDTH-1:0] pop_data,
    output wire empty,
    output wire full,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);

  reg [WIDTH-1:0] store_reg[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [CNT_W-1:0] count_reg;

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  // pointers and fill level
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (do_pop && !do_push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // storage, not reset
  always @(posedge clk) begin
    if (do_push) begin
      store_reg[wr_ptr_reg] <= push_data;
    end
  end

  assign pop_data = store_reg[rd_ptr_reg];
  assign empty = (count_reg == {CNT_W{1'b0}});
  assign full = (count_reg == DEPTH[CNT_W-1:0]);
  assign count = count_reg;

endmodule
