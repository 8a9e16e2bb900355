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
  // Pushes and pops come late in the cycle, after the issue grant, so the
  // sums and the write decodes are formed first and only selected by them.
  wire do_pop = pop && (count_reg != {CNT_W{1'b0}});
  wire [PTR_W-1:0] wr_ptr_plus1 = wr_ptr_reg + 1'b1;
  wire [PTR_W-1:0] wr_ptr_plus2 = wr_ptr_reg + {{(PTR_W - 2) {1'b0}}, 2'd2};
  wire [CNT_W-1:0] count_minus1 = count_reg - 1'b1;
  wire [CNT_W-1:0] count_plus1 = count_reg + 1'b1;
  wire [CNT_W-1:0] count_plus2 = count_reg + {{(CNT_W - 2) {1'b0}}, 2'd2};

  reg [PTR_W-1:0] wr_ptr_next;
  reg [CNT_W-1:0] count_next;
  always @(*) begin
    case ({push_a, push_b})
      2'b00: wr_ptr_next = wr_ptr_reg;
      2'b11: wr_ptr_next = wr_ptr_plus2;
      default: wr_ptr_next = wr_ptr_plus1;
    endcase
    case ({push_a, push_b, do_pop})
      3'b001: count_next = count_minus1;
      3'b100, 3'b010, 3'b111: count_next = count_plus1;
      3'b110: count_next = count_plus2;
      default: count_next = count_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      if (do_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      count_reg <= count_next;
    end
  end

  // storage, not reset
  // The second port writes behind the first when both push.
  wire [DEPTH-1:0] write_a;
  wire [DEPTH-1:0] write_b;
  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_store
      wire at_ptr = (wr_ptr_reg == i[PTR_W-1:0]);
      wire at_ptr_plus1 = (wr_ptr_plus1 == i[PTR_W-1:0]);
      assign write_a[i] = push_a && at_ptr;
      assign write_b[i] = push_b && (push_a ? at_ptr_plus1 : at_ptr);

      always @(posedge clk) begin
        if (write_b[i]) begin
          store_reg[i] <= push_b_data;
        end else if (write_a[i]) begin
          store_reg[i] <= push_a_data;
        end
      end
    end
  endgenerate

  assign pop_data = store_reg[rd_ptr_reg];
  assign empty = (count_reg == {CNT_W{1'b0}});
  assign count = count_reg;

endmodule
