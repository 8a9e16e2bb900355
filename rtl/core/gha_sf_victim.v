// Snoop filter S4 victim choice
`include "gha_defs.vh"

// Candidates are the good, enabled ways that no waiting miss has reserved.
// We take a free way first, then a line with no live tracker and no owner,
// then one with no live tracker, and only then a line whose tracker is still
// live. Pseudo-LRU picks inside the first class that has a candidate. The
// disable mask is dropped for a set whose every good way is disabled.
module gha_sf_victim #(
    parameter N_REQ   = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire [SF_WAYS*(`GHA_LINE_W-$clog2(
SF_SETS
)+N_REQ+$clog2(
N_REQ
)+2+`GHA_ECC_W)+SF_WAYS-2:0] fixed_row,
    input wire [SF_WAYS-1:0] way_valid,
    input wire [SF_WAYS-1:0] way_owner_valid,
    input wire [SF_WAYS-1:0] way_uncorr,
    input wire [SF_WAYS-1:0] busy_ways,
    input wire [SF_WAYS-1:0] reserved_ways,
    input wire [SF_WAYS-1:0] way_disable,
    input wire [$clog2(SF_SETS)-1:0] set,

    output wire                       victim_valid,
    output reg  [$clog2(SF_WAYS)-1:0] victim_way,
    output wire                       victim_free,
    output wire                       victim_busy,
    output wire [    `GHA_LINE_W-1:0] victim_line,
    output wire [          N_REQ-1:0] victim_presence,
    output wire                       victim_owner_valid,
    output wire [  $clog2(N_REQ)-1:0] victim_owner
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

  // candidate classes
  wire [SF_WAYS-1:0] good = ~way_uncorr;
  wire [SF_WAYS-1:0] enabled = (|(good & ~way_disable)) ? ~way_disable : {SF_WAYS{1'b1}};
  wire [SF_WAYS-1:0] candidate = good & enabled & ~reserved_ways;
  wire [SF_WAYS-1:0] free_ways = candidate & ~way_valid;
  wire [SF_WAYS-1:0] idle_ways = candidate & way_valid & ~busy_ways;
  wire [SF_WAYS-1:0] clean_ways = idle_ways & ~way_owner_valid;
  wire [SF_WAYS-1:0] live_ways = candidate & way_valid & busy_ways;

  wire any_free = |free_ways;
  wire any_clean = |clean_ways;
  wire any_idle = |idle_ways;

  // One pick a class, all four in parallel, so that the class order only
  // chooses between finished picks. A free way carries no line, so only the
  // three held classes feed the field select below, and its fields read as
  // zero when a free way or nothing is picked.
  wire [SF_WAYS-1:0] free_pick;
  wire [SF_WAYS-1:0] clean_pick;
  wire [SF_WAYS-1:0] idle_pick;
  wire [SF_WAYS-1:0] live_pick;
  wire any_live;
  wire [4*(SF_WAYS-1)-1:0] touch_unused;
  wire [2:0] pick_valid_unused;

  gha_plru #(
      .WAYS(SF_WAYS)
  ) u_free_plru (
      .tree        (fixed_row[SF_WAYS*CW+:SF_WAYS-1]),
      .candidates  (free_ways),
      .victim      (free_pick),
      .victim_valid(pick_valid_unused[0]),
      .touch_way   ({WAY_W{1'b0}}),
      .touch_tree  (touch_unused[0*(SF_WAYS-1)+:SF_WAYS-1])
  );

  gha_plru #(
      .WAYS(SF_WAYS)
  ) u_clean_plru (
      .tree        (fixed_row[SF_WAYS*CW+:SF_WAYS-1]),
      .candidates  (clean_ways),
      .victim      (clean_pick),
      .victim_valid(pick_valid_unused[1]),
      .touch_way   ({WAY_W{1'b0}}),
      .touch_tree  (touch_unused[1*(SF_WAYS-1)+:SF_WAYS-1])
  );

  gha_plru #(
      .WAYS(SF_WAYS)
  ) u_idle_plru (
      .tree        (fixed_row[SF_WAYS*CW+:SF_WAYS-1]),
      .candidates  (idle_ways),
      .victim      (idle_pick),
      .victim_valid(pick_valid_unused[2]),
      .touch_way   ({WAY_W{1'b0}}),
      .touch_tree  (touch_unused[2*(SF_WAYS-1)+:SF_WAYS-1])
  );

  gha_plru #(
      .WAYS(SF_WAYS)
  ) u_live_plru (
      .tree        (fixed_row[SF_WAYS*CW+:SF_WAYS-1]),
      .candidates  (live_ways),
      .victim      (live_pick),
      .victim_valid(any_live),
      .touch_way   ({WAY_W{1'b0}}),
      .touch_tree  (touch_unused[3*(SF_WAYS-1)+:SF_WAYS-1])
  );

  wire use_clean = !any_free && any_clean;
  wire use_idle = !any_free && !any_clean && any_idle;
  wire use_live = !any_free && !any_idle;

  wire [SF_WAYS-1:0] held_pick = (clean_pick & {SF_WAYS{use_clean}}) |
      (idle_pick & {SF_WAYS{use_idle}}) | (live_pick & {SF_WAYS{use_live}});
  wire [SF_WAYS-1:0] victim = free_pick | held_pick;

  assign victim_valid = any_free || any_idle || any_live;
  assign victim_free  = any_free;
  assign victim_busy  = victim_valid && !any_free && !any_idle;

  // Each way's line is rebuilt beside the pick, so the pick only has to select it.
  wire [SF_WAYS*`GHA_LINE_W-1:0] way_line;
  wire [SF_WAYS*SET_W-1:0] set_unused;
  wire [SF_WAYS*TAG_W-1:0] tag_unused;

  genvar way;
  generate
    for (way = 0; way < SF_WAYS; way = way + 1) begin : g_rebuild
      gha_set_index #(
          .SF_SETS(SF_SETS)
      ) u_rebuild (
          .line        ({`GHA_LINE_W{1'b0}}),
          .set         (set_unused[way*SET_W+:SET_W]),
          .tag         (tag_unused[way*TAG_W+:TAG_W]),
          .rebuild_set (set),
          .rebuild_tag (fixed_row[way*CW+F_TAG+:TAG_W]),
          .rebuild_line(way_line[way*`GHA_LINE_W+:`GHA_LINE_W])
      );
    end
  endgenerate

  // victim fields
  reg     [`GHA_LINE_W-1:0] line;
  reg     [      N_REQ-1:0] presence;
  reg                       owner_valid;
  reg     [      REQ_W-1:0] owner;
  integer                   index;
  always @(*) begin
    victim_way = {WAY_W{1'b0}};
    for (index = 0; index < SF_WAYS; index = index + 1) begin
      if (victim[index]) begin
        victim_way = victim_way | index[WAY_W-1:0];
      end
    end
  end

  always @(*) begin
    line = {`GHA_LINE_W{1'b0}};
    presence = {N_REQ{1'b0}};
    owner_valid = 1'b0;
    owner = {REQ_W{1'b0}};
    for (index = 0; index < SF_WAYS; index = index + 1) begin
      if (held_pick[index]) begin
        line = line | way_line[index*`GHA_LINE_W+:`GHA_LINE_W];
        presence = presence | fixed_row[index*CW+F_PRESENCE+:N_REQ];
        owner_valid = owner_valid | fixed_row[index*CW+F_OWNER_VALID];
        owner = owner | fixed_row[index*CW+F_OWNER+:REQ_W];
      end
    end
  end

  assign victim_line = line;
  assign victim_presence = presence;
  assign victim_owner_valid = owner_valid;
  assign victim_owner = owner;

  // verilator lint_off UNUSEDSIGNAL
  // The touch half of the PLRU and the forward half of the index are not used here.
  wire unused_ok = &{1'b0, touch_unused, pick_valid_unused, set_unused, tag_unused};
  // verilator lint_on UNUSEDSIGNAL

endmodule
