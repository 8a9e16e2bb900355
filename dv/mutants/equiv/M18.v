// report_first feeds only the error report, which is read only with ecc_corr or ecc_uncorr.
// The proof compares that report, masked outside them.
`include "gha_defs.vh"

module equiv_m18 #(
    parameter N_REQ   = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire [SF_WAYS*(`GHA_LINE_W-$clog2(
SF_SETS
)+N_REQ+$clog2(
N_REQ
)+2+`GHA_ECC_W)+SF_WAYS-2:0] row,
    input wire [SF_WAYS*`GHA_ECC_W-1:0] syndrome,
    input wire [SF_WAYS-1:0] way_fixed,
    input wire [SF_WAYS-1:0] way_uncorr,
    input wire [`GHA_LINE_W-$clog2(SF_SETS)-1:0] tag,
    output wire [$clog2(SF_WAYS)-1:0] ecc_way,
    output wire [`GHA_ECC_W-1:0] ecc_syndrome
);

  // kept internal, so that the proof does not cut the mask at them
  wire ecc_corr;
  wire ecc_uncorr;
  wire [$clog2(SF_WAYS)-1:0] raw_way;
  wire [`GHA_ECC_W-1:0] raw_syndrome;
  wire reported = ecc_corr || ecc_uncorr;

  gha_sf_lookup #(
      .N_REQ  (N_REQ),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_lookup (
      .row            (row),
      .syndrome       (syndrome),
      .way_fixed      (way_fixed),
      .way_uncorr     (way_uncorr),
      .tag            (tag),
      .way_valid      (),
      .way_owner_valid(),
      .any_fixed      (),
      .hit            (),
      .hit_way        (),
      .hit_presence   (),
      .hit_owner_valid(),
      .hit_owner      (),
      .ecc_corr       (ecc_corr),
      .ecc_uncorr     (ecc_uncorr),
      .ecc_way        (raw_way),
      .ecc_syndrome   (raw_syndrome)
  );

  assign ecc_way = reported ? raw_way : {$clog2(SF_WAYS) {1'b0}};
  assign ecc_syndrome = reported ? raw_syndrome : {`GHA_ECC_W{1'b0}};

endmodule
