// Index queue with one push port, its tail slot written ahead of the push, and an early lead push
module gha_trk_queue #(
    parameter WIDTH = 7,
    parameter DEPTH = 128
) (
    input wire clk,
    input wire rst_n,
    input wire lead_push,
    input wire [WIDTH-1:0] lead_data,
    input wire write,
    input wire push,
    input wire [WIDTH-1:0] push_data,
    input wire pop,
    output wire [WIDTH-1:0] pop_data,
    output wire empty,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);

  reg [WIDTH-1:0] store_reg[0:DEPTH-1];
  reg [PTR_W:0] rd_ptr_reg;
  reg [PTR_W:0] wr_ptr_reg;

  // The depth is a power of two here, so the pointers wrap by themselves,
  // and their top bits tell a full queue from an empty one. Pushes and pops
  // come late in the cycle, after the issue grant, so they only enable the
  // pointer flops. The tail slot is free, so the caller writes it whenever
  // it may push.
  //
  // A lead push comes from registers. It takes the tail slot, and the
  // other write of its cycle goes to the slot after it. A pop in a lead
  // push's cycle with the queue empty takes the lead entry, which the
  // caller reads from its own register.
  wire [PTR_W:0] fill = wr_ptr_reg - rd_ptr_reg;
  wire do_pop = pop && (!empty || lead_push);
  wire [PTR_W:0] wr_ptr_one = wr_ptr_reg + 1'b1;
  wire [PTR_W:0] wr_ptr_two = wr_ptr_reg + {{(PTR_W - 1) {1'b0}}, 2'd2};

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {(PTR_W + 1) {1'b0}};
      wr_ptr_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (lead_push) begin
        wr_ptr_reg <= push ? wr_ptr_two : wr_ptr_one;
      end else if (push) begin
        wr_ptr_reg <= wr_ptr_one;
      end
      if (do_pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  // storage, not reset
  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_store
      wire tail_here = wr_ptr_reg[PTR_W-1:0] == i[PTR_W-1:0];
      wire after_tail = wr_ptr_one[PTR_W-1:0] == i[PTR_W-1:0];
      wire lead_here = lead_push && tail_here;
      wire write_here = write && (lead_push ? after_tail : tail_here);

      always @(posedge clk) begin
        if (write_here) begin
          store_reg[i] <= push_data;
        end else if (lead_here) begin
          store_reg[i] <= lead_data;
        end
      end
    end
  endgenerate

  assign pop_data = store_reg[rd_ptr_reg[PTR_W-1:0]];
  assign empty = (wr_ptr_reg == rd_ptr_reg);
  assign count = fill[CNT_W-1:0];

endmodule
