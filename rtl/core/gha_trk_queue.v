// Index queue with two push ports, first port ahead of the second
module gha_trk_queue #(
    parameter WIDTH = 7,
    parameter DEPTH = 128
) (
    input wire clk,
    input wire rst_n,
    input wire push_a,
    input wire [WIDTH-1:0] push_a_data,
    input wire push_b,
    input wire [WIDTH-1:0] push_b_data,
    input wire pop,
    output wire [WIDTH-1:0] pop_data,
    output wire empty,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);

  reg [WIDTH-1:0] store_reg[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [CNT_W-1:0] count_reg;

  // The depth is a power of two here, so the pointers wrap by themselves.
  wire do_pop = pop && (count_reg != {CNT_W{1'b0}});
  wire [PTR_W-1:0] wr_ptr_b = push_a ? wr_ptr_reg + 1'b1 : wr_ptr_reg;
  wire [1:0] push_count = {1'b0, push_a} + {1'b0, push_b};

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 2) {1'b0}}, push_count};
      if (do_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 2) {1'b0}}, push_count} - {{(CNT_W - 1) {1'b0}}, do_pop};
    end
  end

  // storage, not reset
  always @(posedge clk) begin
    if (push_a) begin
      store_reg[wr_ptr_reg] <= push_a_data;
    end
    if (push_b) begin
      store_reg[wr_ptr_b] <= push_b_data;
    end
  end

  assign pop_data = store_reg[rd_ptr_reg];
  assign empty = (count_reg == {CNT_W{1'b0}});
  assign count = count_reg;

endmodule
