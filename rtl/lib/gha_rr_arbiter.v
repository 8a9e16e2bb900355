// Round-robin arbiter
module gha_rr_arbiter #(
    parameter N = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] request,
    input wire advance,
    output reg [N-1:0] grant
);

  // inputs above the last winner go first
  reg [N-1:0] priority_reg;
  reg [N-1:0] priority_next;
  reg [N-1:0] masked;
  reg found_masked;
  reg found_any;
  integer index;

  always @(*) begin
    masked = request & priority_reg;
    grant = {N{1'b0}};
    found_masked = 1'b0;
    found_any = 1'b0;
    for (index = 0; index < N; index = index + 1) begin
      if (masked[index] && !found_masked) begin
        grant = {N{1'b0}};
        grant[index] = 1'b1;
        found_masked = 1'b1;
      end
    end
    for (index = 0; index < N; index = index + 1) begin
      if (request[index] && !found_any && !found_masked) begin
        grant[index] = 1'b1;
        found_any = 1'b1;
      end
    end
  end

  // winner and below drop to the back
  always @(*) begin
    priority_next = {N{1'b0}};
    for (index = 1; index < N; index = index + 1) begin
      priority_next[index] = priority_next[index-1] | grant[index-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      priority_reg <= {N{1'b1}};
    end else if (advance && (|grant)) begin
      priority_reg <= priority_next;
    end
  end

endmodule
