// Lowest request bit of a vector, as one-hot and index
module gha_trk_pick #(
    parameter N = 128
) (
    input wire [N-1:0] req,
    output wire valid,
    output wire [N-1:0] onehot,
    output reg [$clog2(N)-1:0] index
);

  localparam W = $clog2(N);

  assign onehot = req & ~(req -{{(N - 1) {1'b0}}, 1'b1});
  assign valid  = |req;

  integer i;
  always @(*) begin
    index = {W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (onehot[i]) begin
        index = index | i[W-1:0];
      end
    end
  end

endmodule
