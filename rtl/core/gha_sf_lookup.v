// Snoop filter S4 lookup: tag match and error report
`include "gha_defs.vh"

// The row arrives corrected from S3 with a corrected and an uncorrectable
// flag for each way. Ways with an uncorrectable syndrome keep their stored
// bits, never match and are reported as wildcards. The error report names the
// lowest uncorrectable way, or failing that the lowest corrected way.
module gha_sf_lookup #(
    parameter N_REQ   = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    // verilator lint_off UNUSEDSIGNAL
    // The check bits and the tree bits of the row are not read here.
    input wire [SF_WAYS*(`GHA_LINE_W-$clog2(
SF_SETS
)+N_REQ+$clog2(
N_REQ
)+2+`GHA_ECC_W)+SF_WAYS-2:0] row,
    // verilator lint_on UNUSEDSIGNAL
    input wire [SF_WAYS*`GHA_ECC_W-1:0] syndrome,
    input wire [SF_WAYS-1:0] way_fixed,
    input wire [SF_WAYS-1:0] way_uncorr,
    input wire [`GHA_LINE_W-$clog2(SF_SETS)-1:0] tag,

    output wire [SF_WAYS-1:0] way_valid,
    output wire [SF_WAYS-1:0] way_owner_valid,
    output wire any_fixed,

    output wire                       hit,
    output reg  [$clog2(SF_WAYS)-1:0] hit_way,
    output reg  [          N_REQ-1:0] hit_presence,
    output reg                        hit_owner_valid,
    output reg  [  $clog2(N_REQ)-1:0] hit_owner,

    output wire                       ecc_corr,
    output wire                       ecc_uncorr,
    output reg  [$clog2(SF_WAYS)-1:0] ecc_way,
    output reg  [     `GHA_ECC_W-1:0] ecc_syndrome
);

  localparam REQ_W = $clog2(N_REQ);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam TAG_W = `GHA_LINE_W - SET_W;
  localparam ECC_W = `GHA_ECC_W;

  // entry fields, bit 0 first
  localparam F_VALID = 0;
  localparam F_TAG = 1;
  localparam F_PRESENCE = F_TAG + TAG_W;
  localparam F_OWNER_VALID = F_PRESENCE + N_REQ;
  localparam F_OWNER = F_OWNER_VALID + 1;
  localparam EN_W = F_OWNER + REQ_W;
  localparam CW = EN_W + ECC_W;

  wire [SF_WAYS-1:0] way_match;

  genvar way;
  generate
    for (way = 0; way < SF_WAYS; way = way + 1) begin : g_way
      assign way_valid[way] = row[way*CW+F_VALID] && !way_uncorr[way];
      assign way_owner_valid[way] = row[way*CW+F_OWNER_VALID];
      assign way_match[way] = way_valid[way] && (row[way*CW+F_TAG+:TAG_W] == tag);
    end
  endgenerate

  assign any_fixed = |way_fixed;
  assign hit = |way_match;

  // hit fields; a line sits in one way at most
  integer index;
  always @(*) begin
    hit_way = {WAY_W{1'b0}};
    hit_presence = {N_REQ{1'b0}};
    hit_owner_valid = 1'b0;
    hit_owner = {REQ_W{1'b0}};
    for (index = 0; index < SF_WAYS; index = index + 1) begin
      if (way_match[index]) begin
        hit_way = hit_way | index[WAY_W-1:0];
        hit_presence = hit_presence | row[index*CW+F_PRESENCE+:N_REQ];
        hit_owner_valid = hit_owner_valid | row[index*CW+F_OWNER_VALID];
        hit_owner = hit_owner | row[index*CW+F_OWNER+:REQ_W];
      end
    end
  end

  // error report
  wire [SF_WAYS-1:0] report_ways = (|way_uncorr) ? way_uncorr : way_fixed;
  reg  [SF_WAYS-1:0] report_first;
  always @(*) begin
    report_first = {SF_WAYS{1'b0}};
    for (index = SF_WAYS - 1; index >= 0; index = index - 1) begin
      if (report_ways[index]) begin
        report_first = {SF_WAYS{1'b0}};
        report_first[index] = 1'b1;
      end
    end
  end

  always @(*) begin
    ecc_way = {WAY_W{1'b0}};
    ecc_syndrome = {ECC_W{1'b0}};
    for (index = 0; index < SF_WAYS; index = index + 1) begin
      if (report_first[index]) begin
        ecc_way = ecc_way | index[WAY_W-1:0];
        ecc_syndrome = ecc_syndrome | syndrome[index*ECC_W+:ECC_W];
      end
    end
  end

  assign ecc_uncorr = |way_uncorr;
  assign ecc_corr   = !ecc_uncorr && (|way_fixed);

endmodule
