// Lowest request bit of a vector, as one-hot and index, and the bits above it
module gha_trk_pick #(
    parameter N = 128
) (
    input wire [N-1:0] req,
    output wire valid,
    output wire [N-1:0] onehot,
    output wire [N-1:0] above,
    output reg [$clog2(N)-1:0] index
);

  localparam W = $clog2(N);

  // Requests at or below each bit, by a prefix OR of log depth. The borrow
  // chain of req - 1 came out of synthesis as a ripple through every bit.
  wire [N-1:0] below[0:W];
  assign below[0] = req;
  genvar level;
  generate
    for (level = 0; level < W; level = level + 1) begin : g_prefix
      assign below[level+1] = below[level] | (below[level] << (1 << level));
    end
  endgenerate

  assign above  = below[W] << 1;
  assign onehot = req & ~above;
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
