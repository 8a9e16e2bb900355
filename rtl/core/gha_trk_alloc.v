// Tracker pools: busy vector, registered picks, allocation guarantees
`include "gha_defs.vh"

module gha_trk_alloc #(
    parameter N_REQ = 16,
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,

    input wire new_alloc,
    input wire [$clog2(N_REQ)-1:0] new_src,
    output wire [$clog2(N_TRK)-1:0] new_trk,

    input wire rc_alloc,
    output wire rc_avail,
    output wire [$clog2(N_TRK)-1:0] rc_trk,

    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,

    output wire [N_TRK-1:0] busy,
    output wire [N_REQ-1:0] trk_can_alloc,
    output wire shared_full,
    output wire [$clog2(N_TRK):0] occupancy
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam CNT_W = TRK_W + 1;
  localparam RC_NUM = 4;
  localparam SH_BASE = N_REQ + RC_NUM;
  localparam SH_NUM = N_TRK - SH_BASE;

  reg [N_TRK-1:0] busy_reg;
  reg [N_TRK-1:0] new_pick_reg;
  reg new_pick_valid_reg;
  reg [N_TRK-1:0] rc_pick_reg;
  reg rc_pick_valid_reg;
  reg rc_pick_shared_reg;
  reg [CNT_W-1:0] sh_free_reg;
  reg [CNT_W-1:0] occ_reg;

  // pool masks
  wire [N_TRK-1:0] shared_mask = {{SH_NUM{1'b1}}, {SH_BASE{1'b0}}};
  wire [N_TRK-1:0] recall_mask = {{SH_NUM{1'b0}}, {RC_NUM{1'b1}}, {N_REQ{1'b0}}};

  // allocations this cycle
  wire new_shared = new_alloc && new_pick_valid_reg;
  wire [N_TRK-1:0] reserved_onehot = {{(N_TRK - 1) {1'b0}}, 1'b1} << new_src;
  wire [N_TRK-1:0] new_onehot = new_shared ? new_pick_reg : (new_alloc ? reserved_onehot : {N_TRK{1'b0}});
  wire [N_TRK-1:0] rc_onehot = rc_alloc ? rc_pick_reg : {N_TRK{1'b0}};
  wire [N_TRK-1:0] free_onehot = free_valid ? ({{(N_TRK - 1) {1'b0}}, 1'b1} << free_trk) : {N_TRK{1'b0}};
  wire rc_shared = rc_alloc && |(rc_pick_reg & shared_mask);
  wire free_shared = free_valid && (free_trk >= SH_BASE[TRK_W-1:0]);

  // The shared picks leave out the current recall pick whether or not it
  // was taken. This keeps the late recall grant out of the wide pick logic
  // at the cost of hiding that entry for one cycle. The recall pool is only
  // four entries, so its pick sees the grant itself. The new request's own
  // grant arrives late too, so both shared picks are made for either case
  // and chosen at the end.
  wire [N_TRK-1:0] free_now = ~busy_reg & ~rc_pick_reg;
  wire [N_TRK-1:0] shared_free = free_now & shared_mask;
  wire [N_TRK-1:0] shared_free_taken = shared_free & ~new_pick_reg;
  wire [N_TRK-1:0] rc_pool_cand = ~busy_reg & recall_mask & ~rc_onehot;

  // lowest shared entry for requests, with and without this cycle's grant
  wire [N_TRK-1:0] new_next_kept;
  wire [N_TRK-1:0] new_next_taken;
  // verilator lint_off UNUSEDSIGNAL
  // The picks are kept one-hot, and valid comes from the free count.
  wire new_kept_any;
  wire new_taken_any;
  wire rc_kept_any;
  wire rc_taken_any;
  wire [TRK_W-1:0] new_kept_index;
  wire [TRK_W-1:0] new_taken_index;
  wire [TRK_W-1:0] rc_kept_index;
  wire [TRK_W-1:0] rc_taken_index;
  wire [N_TRK-1:0] new_kept_above;
  wire [N_TRK-1:0] new_taken_above;
  wire [N_TRK-1:0] rc_kept_above;
  wire [N_TRK-1:0] rc_taken_above;
  // verilator lint_on UNUSEDSIGNAL

  gha_trk_pick #(
      .N(N_TRK)
  ) u_new_pick_kept (
      .req(shared_free),
      .valid(new_kept_any),
      .onehot(new_next_kept),
      .above(new_kept_above),
      .index(new_kept_index)
  );

  gha_trk_pick #(
      .N(N_TRK)
  ) u_new_pick_taken (
      .req(shared_free_taken),
      .valid(new_taken_any),
      .onehot(new_next_taken),
      .above(new_taken_above),
      .index(new_taken_index)
  );

  wire [N_TRK-1:0] new_next = new_shared ? new_next_taken : new_next_kept;

  // recall pool first, else the highest shared entry
  wire [N_TRK-1:0] rc_pool_next = rc_pool_cand & ~(rc_pool_cand -{{(N_TRK - 1) {1'b0}}, 1'b1});
  wire [N_TRK-1:0] rc_sh_rev_kept;
  wire [N_TRK-1:0] rc_sh_rev_taken;
  wire [N_TRK-1:0] rc_sh_next_kept;
  wire [N_TRK-1:0] rc_sh_next_taken;
  wire [N_TRK-1:0] rc_sh_low_kept;
  wire [N_TRK-1:0] rc_sh_low_taken;

  gha_trk_pick #(
      .N(N_TRK)
  ) u_rc_pick_kept (
      .req(rc_sh_rev_kept),
      .valid(rc_kept_any),
      .onehot(rc_sh_low_kept),
      .above(rc_kept_above),
      .index(rc_kept_index)
  );

  gha_trk_pick #(
      .N(N_TRK)
  ) u_rc_pick_taken (
      .req(rc_sh_rev_taken),
      .valid(rc_taken_any),
      .onehot(rc_sh_low_taken),
      .above(rc_taken_above),
      .index(rc_taken_index)
  );

  genvar b;
  generate
    for (b = 0; b < N_TRK; b = b + 1) begin : g_reverse
      assign rc_sh_rev_kept[b]   = shared_free[N_TRK-1-b];
      assign rc_sh_rev_taken[b]  = shared_free_taken[N_TRK-1-b];
      assign rc_sh_next_kept[b]  = rc_sh_low_kept[N_TRK-1-b];
      assign rc_sh_next_taken[b] = rc_sh_low_taken[N_TRK-1-b];
    end
  endgenerate
  // The highest free shared entry differs from the lowest exactly when two
  // or more are free, which the free count tells without comparing picks.
  // The count leaves out a shared recall pick, and the request pick is one
  // of those counted.
  wire [CNT_W-1:0] sh_pickable = sh_free_reg - {{(CNT_W - 1) {1'b0}}, rc_pick_shared_reg};
  wire rc_sh_ok_kept = (sh_pickable >= {{(CNT_W - 2) {1'b0}}, 2'd2});
  wire rc_sh_ok_taken = (sh_pickable >= {{(CNT_W - 2) {1'b0}}, 2'd3});
  wire [N_TRK-1:0] rc_sh_next = new_shared ? rc_sh_next_taken : rc_sh_next_kept;
  wire rc_sh_ok = new_shared ? rc_sh_ok_taken : rc_sh_ok_kept;
  wire rc_pool_ok = |rc_pool_next;
  wire [N_TRK-1:0] rc_next = rc_pool_ok ? rc_pool_next : (rc_sh_ok ? rc_sh_next : {N_TRK{1'b0}});

  // counters
  wire [1:0] alloc_count = {1'b0, new_alloc} + {1'b0, rc_alloc};
  wire [1:0] sh_alloc_count = {1'b0, new_shared} + {1'b0, rc_shared};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {N_TRK{1'b0}};
      new_pick_reg <= {N_TRK{1'b0}};
      new_pick_valid_reg <= 1'b0;
      rc_pick_reg <= {N_TRK{1'b0}};
      rc_pick_valid_reg <= 1'b0;
      rc_pick_shared_reg <= 1'b0;
      sh_free_reg <= SH_NUM[CNT_W-1:0];
      occ_reg <= {CNT_W{1'b0}};
    end else begin
      busy_reg <= (busy_reg | new_onehot | rc_onehot) & ~free_onehot;
      new_pick_reg <= new_next;
      new_pick_valid_reg <= |new_next;
      rc_pick_reg <= rc_next;
      rc_pick_valid_reg <= |rc_next;
      rc_pick_shared_reg <= !rc_pool_ok && rc_sh_ok;
      sh_free_reg <= sh_free_reg + {{(CNT_W - 1) {1'b0}}, free_shared} - {{(CNT_W - 2) {1'b0}}, sh_alloc_count};
      occ_reg <= occ_reg + {{(CNT_W - 2) {1'b0}}, alloc_count} - {{(CNT_W - 1) {1'b0}}, free_valid};
    end
  end

  // one-hot to index
  reg [TRK_W-1:0] new_pick_index;
  reg [TRK_W-1:0] rc_pick_index;
  integer k;
  always @(*) begin
    new_pick_index = {TRK_W{1'b0}};
    rc_pick_index  = {TRK_W{1'b0}};
    for (k = 0; k < N_TRK; k = k + 1) begin
      if (new_pick_reg[k]) begin
        new_pick_index = new_pick_index | k[TRK_W-1:0];
      end
      if (rc_pick_reg[k]) begin
        rc_pick_index = rc_pick_index | k[TRK_W-1:0];
      end
    end
  end

  assign new_trk = new_pick_valid_reg ? new_pick_index : {{(TRK_W - REQ_W) {1'b0}}, new_src};
  assign rc_avail = rc_pick_valid_reg;
  assign rc_trk = rc_pick_index;
  assign busy = busy_reg;
  assign shared_full = (sh_free_reg == {CNT_W{1'b0}});
  assign occupancy = occ_reg;

  // An op issued now is at S2 next cycle and takes the shared pick made in
  // this cycle. That pick leaves out the entry taken by the op now at S2 and
  // a shared recall pick, so a shared entry must remain beyond those two.
  // Otherwise the requester's own entry must be idle and not taken now.
  wire [1:0] sh_promised = {1'b0, new_shared} + {1'b0, rc_pick_shared_reg};
  wire shared_ok = (sh_free_reg > {{(CNT_W - 2) {1'b0}}, sh_promised});
  genvar r;
  generate
    for (r = 0; r < N_REQ; r = r + 1) begin : g_can_alloc
      wire own_taken = new_alloc && !new_pick_valid_reg && (new_src == r[REQ_W-1:0]);
      assign trk_can_alloc[r] = shared_ok || (!busy_reg[r] && !own_taken);
    end
  endgenerate

endmodule
