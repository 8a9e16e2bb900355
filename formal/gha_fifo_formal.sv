// Formal harness for gha_fifo
`default_nettype none

module gha_fifo_formal #(
    parameter WIDTH = 4,
    parameter DEPTH = 3
) (
    input wire clk,
    input wire rst_n,
    input wire push,
    input wire [WIDTH-1:0] push_data,
    input wire pop,
    input wire [WIDTH-1:0] token_pick
);

  localparam CNT_W = $clog2(DEPTH + 1);

  wire [WIDTH-1:0] pop_data;
  wire empty;
  wire full;
  wire [CNT_W-1:0] count;

  gha_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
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

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // The token is one data value that enters the FIFO at most once. We track how many entries sit
  // ahead of it, so it must leave on exactly that pop and never otherwise.
  reg [WIDTH-1:0] token;
  always @(posedge clk) if (!started) token <= token_pick;

  reg [CNT_W-1:0] level;
  reg token_used;
  reg token_inside;
  reg [CNT_W-1:0] token_ahead;

  wire push_ok = push && (level < DEPTH || pop);
  wire pop_ok = pop && (level != 0);
  wire token_push = push && (push_data == token);

  // The user never pushes into a full FIFO. A pop of an empty one is ignored.
  always @(*) begin
    if (rst_n) begin
      assume (!push || level < DEPTH);
      assume (!token_push || !token_used);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      level <= 0;
      token_used <= 1'b0;
      token_inside <= 1'b0;
      token_ahead <= 0;
    end else begin
      level <= level + push_ok - pop_ok;
      if (token_push) begin
        token_used <= 1'b1;
        token_inside <= 1'b1;
        token_ahead <= level - pop_ok;
      end else if (token_inside && pop_ok) begin
        if (token_ahead == 0) begin
          token_inside <= 1'b0;
        end else begin
          token_ahead <= token_ahead - 1'b1;
        end
      end
    end
  end

  // fill level
  a_level :
  assert property (@(posedge clk) !rst_n || (count == level && empty == (level == 0) &&
      full == (level == DEPTH)));

  // the token leaves exactly once, in its place
  a_token_out :
  assert property (@(posedge clk) !rst_n || !pop_ok || ((pop_data == token) == (token_inside &&
      token_ahead == 0)));

  a_token_place :
  assert property (@(posedge clk) !rst_n || !token_inside || token_ahead < level);

endmodule
