// Age matrix with oldest-request pick
module gha_age_matrix #(
    parameter N = 8
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] arrive,
    input wire [N-1:0] request,
    output wire [N-1:0] grant,
    output wire [N*N-1:0] older
);

  // Only the upper triangle is stored. Bit (i, j) with i < j is set when i arrived before j, and
  // (j, i) is its complement, so an entry arriving alone becomes younger than every other entry.
  genvar row;
  genvar col;
  generate
    for (row = 0; row < N; row = row + 1) begin : g_row
      assign older[row*N+row] = 1'b0;
      for (col = row + 1; col < N; col = col + 1) begin : g_col
        reg order_reg;
        always @(posedge clk) begin
          if (!rst_n) begin
            order_reg <= 1'b0;
          end else if (arrive[row]) begin
            order_reg <= 1'b0;
          end else if (arrive[col]) begin
            order_reg <= 1'b1;
          end
        end
        assign older[row*N+col] = order_reg;
        assign older[col*N+row] = ~order_reg;
      end
    end
  endgenerate

  // oldest requester wins
  genvar pick;
  generate
    for (pick = 0; pick < N; pick = pick + 1) begin : g_pick
      assign grant[pick] = request[pick] && (&(~request | older[pick*N+:N] | ({{(N - 1) {1'b0}}, 1'b1} << pick)));
    end
  endgenerate

endmodule
