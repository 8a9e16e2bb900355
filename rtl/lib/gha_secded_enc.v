// SECDED check bits of one snoop filter entry
`include "gha_defs.vh"

module gha_secded_enc #(
    parameter DATA_W = 52
) (
    input  wire [   DATA_W-1:0] data,
    output wire [`GHA_ECC_W-1:0] check
);

  `include "gha_secded.vh"

  // data bits covered by check bit CHECK_BIT
  function [DATA_W-1:0] check_mask;
    input [2:0] check_bit;
    integer data_bit;
    reg [6:0] column;
    begin
      check_mask = {DATA_W{1'b0}};
      for (data_bit = 0; data_bit < DATA_W; data_bit = data_bit + 1) begin
        column = gha_secded_column(data_bit);
        check_mask[data_bit] = column[check_bit];
      end
    end
  endfunction

  genvar check_index;
  generate
    for (check_index = 0; check_index < `GHA_ECC_W; check_index = check_index + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(check_index);
      assign check[check_index] = ^(data & MASK);
    end
  endgenerate

endmodule
