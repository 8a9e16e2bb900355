// Bound assertions for every gha_fifo

module gha_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire [WIDTH-1:0] push_data,
    input wire pop,
    input wire [WIDTH-1:0] pop_data,
    input wire empty,
    input wire full,
    input wire [$clog2(DEPTH+1)-1:0] count
);

  // our own copy of the contents, oldest at model_head
  logic [WIDTH-1:0] model_data[DEPTH];
  int model_head;
  int model_level;

  wire push_taken = push && (model_level < DEPTH);
  wire pop_taken = pop && (model_level != 0);
  wire [WIDTH-1:0] model_front = model_data[model_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_head  <= 0;
      model_level <= 0;
    end else begin
      if (push_taken) model_data[(model_head+model_level)%DEPTH] <= push_data;
      if (pop_taken) model_head <= (model_head + 1) % DEPTH;
      model_level <= model_level + int'(push_taken) - int'(pop_taken);
    end
  end

  // Every entry leaves once, in order, with its data. We compare with === because an entry may hold
  // bits that were never defined and that its reader ignores, such as W bytes under a low strobe.
  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop_taken |-> pop_data === model_front);

  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) == model_level && empty == (model_level == 0) && full == (model_level == DEPTH));

  // A push into a full FIFO is dropped, even with a pop in the same cycle.
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

endmodule

bind gha_fifo gha_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .pop(pop),
    .pop_data(pop_data),
    .empty(empty),
    .full(full),
    .count(count)
);
