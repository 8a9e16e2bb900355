// Address compare of a new request at S2, registered for the S3 append
`include "gha_defs.vh"

module gha_trk_match #(
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,

    input wire s2_valid,
    input wire [`GHA_OP_TYPE_W-1:0] s2_type,
    input wire [`GHA_LINE_W-1:0] s2_line,
    input wire [$clog2(N_TRK)-1:0] new_trk,
    input wire [N_TRK-1:0] match_en,
    input wire [N_TRK*`GHA_LINE_W-1:0] line_flat,

    output reg s3_new,
    output reg [$clog2(N_TRK)-1:0] s3_trk,
    output reg [N_TRK-1:0] s3_match
);

  localparam TRK_W = $clog2(N_TRK);
  localparam LINE_W = `GHA_LINE_W;

  // every live entry that is not closing
  wire s2_new = s2_valid && (s2_type == `GHA_OP_NEW);
  reg [N_TRK-1:0] match_next;
  integer i;
  always @(*) begin
    for (i = 0; i < N_TRK; i = i + 1) begin
      match_next[i] = match_en[i] && (line_flat[i*LINE_W+:LINE_W] == s2_line);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_new   <= 1'b0;
      s3_trk   <= {TRK_W{1'b0}};
      s3_match <= {N_TRK{1'b0}};
    end else begin
      s3_new   <= s2_new;
      s3_trk   <= new_trk;
      s3_match <= s2_new ? match_next : {N_TRK{1'b0}};
    end
  end

endmodule
