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

  // Syndromes that name one bit, as a table indexed by the syndrome. The
  // flags then come from the seven syndrome bits alone rather than from an
  // OR over every column compare.
  localparam SYNDROMES = 1 << `GHA_ECC_W;

  function [SYNDROMES-1:0] single_table;
    input integer width;
    integer index;
    reg [`GHA_ECC_W-1:0] column;
    begin
      single_table = {SYNDROMES{1'b0}};
      for (index = 0; index < width; index = index + 1) begin
        column = gha_secded_column(index);
        single_table[column] = 1'b1;
      end
      for (index = 0; index < `GHA_ECC_W; index = index + 1) begin
        single_table[1<<index] = 1'b1;
      end
    end
  endfunction

  localparam [SYNDROMES-1:0] SINGLE = single_table(DATA_W);

  assign data_fixed = data ^ data_flip;
  assign check_fixed = check ^ check_flip;
  assign corrected = SINGLE[syndrome];
  assign uncorrectable = (|syndrome) & ~corrected;

endmodule
