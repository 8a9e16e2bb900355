// Snoop filter walk pick at S4
//
// A walk op names an exiting requester and a starting way. At S4 we take the first way from there
// on that shows the requester's bit, or that is a wildcard, and register its stored tag for S5
// together with whether a later way also qualifies. The line is rebuilt from the tag at S5, which
// keeps the XOR fold off the S4 path behind the correction. Disabled ways are walked like any
// other, because lines stay in them until they leave.
`include "gha_defs.vh"

module gha_sf_walk #(
    parameter N_REQ   = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // op at S4
    input wire s4_walk,
    input wire [$clog2(N_REQ)-1:0] s4_req,
    input wire [$clog2(SF_WAYS)-1:0] s4_cursor,
    input wire [$clog2(SF_SETS)-1:0] s4_set,
    input wire [SF_WAYS*(`GHA_LINE_W-$clog2(
SF_SETS
)+N_REQ+$clog2(
N_REQ
)+2+`GHA_ECC_W)+SF_WAYS-2:0] s4_fixed_row,
    input wire [SF_WAYS-1:0] s4_way_valid,
    input wire [SF_WAYS-1:0] s4_way_uncorr,

    // S5 record
    output reg s5_walk_found,
    output reg s5_walk_wild,
    output reg s5_walk_more,
    output reg [$clog2(SF_WAYS)-1:0] s5_walk_way,
    output wire [`GHA_LINE_W-1:0] s5_walk_line
);

  localparam REQ_W = $clog2(N_REQ);
  localparam SET_W = $clog2(SF_SETS);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam TAG_W = `GHA_LINE_W - SET_W;
  localparam ECC_W = `GHA_ECC_W;

  localparam F_TAG = 1;
  localparam F_PRESENCE = F_TAG + TAG_W;
  localparam F_OWNER_VALID = F_PRESENCE + N_REQ;
  localparam F_OWNER = F_OWNER_VALID + 1;
  localparam EN_W = F_OWNER + REQ_W;
  localparam CW = EN_W + ECC_W;

  // ways from the cursor on that hold the requester or may hide it
  reg [SF_WAYS-1:0] eligible;
  reg [  N_REQ-1:0] presence;
  integer way;
  always @(*) begin
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      presence = s4_fixed_row[way*CW+F_PRESENCE+:N_REQ];
      eligible[way] = (way[WAY_W-1:0] >= s4_cursor) &&
          ((s4_way_valid[way] && presence[s4_req]) || s4_way_uncorr[way]);
    end
  end

  wire [SF_WAYS-1:0] first = eligible & ~(eligible - {{(SF_WAYS - 1) {1'b0}}, 1'b1});
  wire found = |eligible;
  wire more = |(eligible & ~first);

  // fields of the first way
  reg [WAY_W-1:0] first_way;
  reg [TAG_W-1:0] first_tag;
  reg first_wild;
  always @(*) begin
    first_way  = {WAY_W{1'b0}};
    first_tag  = {TAG_W{1'b0}};
    first_wild = 1'b0;
    for (way = 0; way < SF_WAYS; way = way + 1) begin
      if (first[way]) begin
        first_way  = first_way | way[WAY_W-1:0];
        first_tag  = first_tag | s4_fixed_row[way*CW+F_TAG+:TAG_W];
        first_wild = first_wild | s4_way_uncorr[way];
      end
    end
  end

  reg [SET_W-1:0] s5_set_reg;
  reg [TAG_W-1:0] s5_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_walk_found <= 1'b0;
    end else begin
      s5_walk_found <= s4_walk && found;
    end
    s5_walk_wild <= first_wild;
    s5_walk_more <= more;
    s5_walk_way  <= first_way;
    s5_set_reg   <= s4_set;
    s5_tag_reg   <= first_tag;
  end

  // line of the picked way
  wire [SET_W-1:0] set_unused;
  wire [TAG_W-1:0] tag_unused;

  gha_set_index #(
      .SF_SETS(SF_SETS)
  ) u_rebuild (
      .line        ({`GHA_LINE_W{1'b0}}),
      .set         (set_unused),
      .tag         (tag_unused),
      .rebuild_set (s5_set_reg),
      .rebuild_tag (s5_tag_reg),
      .rebuild_line(s5_walk_line)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Only the rebuild half of the index is used.
  wire unused_ok = &{1'b0, set_unused, tag_unused};
  // verilator lint_on UNUSEDSIGNAL

endmodule
