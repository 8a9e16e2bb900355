// SECDED correction of one snoop filter entry
`include "gha_defs.vh"

// The syndrome comes in as the stored check bits XOR the
// check bits that gha_secded_enc computes from the stored data. Here we only
// decode it: a syndrome equal to a data column flips that data bit, a
// weight-one syndrome flips its check bit, and any other nonzero syndrome is
// uncorrectable and leaves the word as it was read.
module gha_secded_dec #(
    parameter DATA_W = 52
) (
    input  wire [    DATA_W-1:0] data,
    input  wire [`GHA_ECC_W-1:0] check,
    input  wire [`GHA_ECC_W-1:0] syndrome,
    output wire [    DATA_W-1:0] data_fixed,
    output wire [`GHA_ECC_W-1:0] check_fixed,
    output wire                  corrected,
    output wire                  uncorrectable
);

  `include "gha_secded.vh"

  wire [    DATA_W-1:0] data_flip;
  wire [`GHA_ECC_W-1:0] check_flip;

  genvar data_index;
  generate
    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_data
      localparam [`GHA_ECC_W-1:0] COLUMN = gha_secded_column(data_index);
      assign data_flip[data_index] = (syndrome == COLUMN);
    end
  endgenerate

  genvar check_index;
  generate
    for (check_index = 0; check_index < `GHA_ECC_W; check_index = check_index + 1) begin : g_check
      localparam [`GHA_ECC_W-1:0] UNIT = 1 << check_index;
      assign check_flip[check_index] = (syndrome == UNIT);
    end
  endgenerate

  assign data_fixed = data ^ data_flip;
  assign check_fixed = check ^ check_flip;
  assign corrected = (|data_flip) | (|check_flip);
  assign uncorrectable = (|syndrome) & ~corrected;

endmodule
