// Coherence decision table for one tracker
//
// Given the request (or recall) of one tracker and the directory entry it is to see, the table
// picks the flow and produces the S5 row write, the tracker update, the snoop job, the memory read
// and the immediate message. Every flow term is a flat AND of opcode and entry terms, the snoop
// targets of all flows come from one mask expression, and their counts come from entry sizes that
// are ready early, so no popcount follows the flow logic.
`include "gha_defs.vh"

module gha_dec_table #(
    parameter N_REQ   = 16,
    parameter N_TRK   = 128,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire [N_REQ-1:0] online,
    input wire [N_REQ-1:0] exiting,
    input wire force_bcast,
    input wire stash_en,

    // tracker to decide for
    input wire [$clog2(N_TRK)-1:0] dec_trk,
    input wire dec_recall,
    input wire dec_first,
    input wire [`GHA_REQ_OP_W-1:0] dec_opcode,
    input wire dec_malformed,
    input wire [$clog2(N_REQ)-1:0] dec_req,
    input wire [`GHA_TXN_W-1:0] dec_txn,
    input wire dec_rd_issued,
    input wire dec_wildcard_done,
    input wire dec_way_valid,
    input wire [$clog2(SF_WAYS)-1:0] dec_way,
    input wire dec_yield,
    input wire dec_stash,
    input wire [`GHA_NODE_W-1:0] dec_stash_tgt,
    input wire dec_stash_live,

    // entry it sees, offline requesters already removed
    input wire ent_valid,
    input wire [N_REQ-1:0] ent_presence,
    input wire ent_owner_valid,
    input wire [$clog2(N_REQ)-1:0] ent_owner,
    input wire [4:0] ent_count,

    // the line and its set
    input wire [`GHA_LINE_W-1:0] line,
    input wire [$clog2(SF_SETS)-1:0] set,
    input wire in_way,
    input wire [$clog2(SF_WAYS)-1:0] hit_way,
    input wire uncorrectable,
    input wire no_good_way,
    input wire way_valid,
    input wire [$clog2(SF_WAYS)-1:0] way,
    input wire way_free,
    input wire [`GHA_LINE_W-1:0] victim_line,
    input wire [N_REQ-1:0] victim_presence,
    input wire victim_owner_valid,
    input wire [$clog2(N_REQ)-1:0] victim_owner,
    input wire victim_busy,
    input wire rc_avail,
    input wire [$clog2(N_TRK)-1:0] rc_trk,

    // row write
    output wire wr_en,
    output wire [$clog2(SF_WAYS)-1:0] wr_way,
    output wire wr_valid,
    output wire [N_REQ-1:0] wr_presence,
    output wire wr_owner_valid,
    output wire [$clog2(N_REQ)-1:0] wr_owner,

    // tracker update
    output wire upd_way_valid,
    output wire [$clog2(SF_WAYS)-1:0] upd_way,
    output wire upd_ack_pend,
    output wire upd_wrdata_pend,
    output wire upd_rd_issued,
    output wire upd_snp_pend,
    output wire upd_final_pend,
    output wire upd_fill_pend,
    output wire upd_retry_pend,
    output wire upd_wildcard,
    output wire upd_comp_deferred,
    output wire upd_compdata,
    output wire [`GHA_STATE_W-1:0] upd_dat_state,
    output wire [`GHA_ACKCNT_W-1:0] upd_ack_cnt,
    output wire [`GHA_ERR_W-1:0] upd_err,
    output wire upd_fwd,
    output wire upd_rsp_now,
    output wire upd_done_now,

    // recall start
    output wire rc_alloc,
    output wire [`GHA_LINE_W-1:0] rc_line,
    output wire [$clog2(SF_SETS)-1:0] rc_set,
    output wire [$clog2(SF_WAYS)-1:0] rc_way,
    output wire [$clog2(N_TRK)-1:0] rc_miss_trk,
    output wire rc_snp_sent,
    output wire rc_chain,

    // snoop job
    output wire sj_valid,
    output wire [$clog2(N_TRK)-1:0] sj_trk,
    output wire [`GHA_LINE_W-1:0] sj_line,
    output wire [$clog2(N_REQ)-1:0] sj_req,
    output wire [`GHA_TXN_W-1:0] sj_req_txn,
    output wire sj_fwd_valid,
    output wire [`GHA_SNP_OP_W-1:0] sj_fwd_opcode,
    output wire [$clog2(N_REQ)-1:0] sj_fwd_tgt,
    output wire [N_REQ-1:0] sj_inv_mask,
    output wire [`GHA_SNP_OP_W-1:0] sj_inv_opcode,
    output wire sj_ack_to_req,
    output wire [4:0] sj_home_cnt,

    // memory read
    output wire ar_valid,
    output wire [$clog2(N_TRK)-1:0] ar_trk,
    output wire [`GHA_LINE_W-1:0] ar_line,

    // immediate message
    output wire egr1_valid,
    output wire [`GHA_EGR_KIND_W-1:0] egr1_kind,
    output wire [$clog2(N_TRK)-1:0] egr1_trk,
    output wire [$clog2(N_REQ)-1:0] egr1_tgt,
    output wire [`GHA_TXN_W-1:0] egr1_txn_id,
    output wire [`GHA_STATE_W-1:0] egr1_state,
    output wire [`GHA_ACKCNT_W-1:0] egr1_ack_cnt,
    output wire egr1_fwd,
    output wire [`GHA_ERR_W-1:0] egr1_err,

    // stash service and drop
    output wire stash_go,
    output wire stash_grant_e,
    output wire ss_valid,
    output wire [$clog2(N_REQ)-1:0] ss_tgt,
    output wire [`GHA_SNP_OP_W-1:0] ss_opcode,
    output wire ss_after_job,
    output wire stash_drop,
    output wire stash_refused,
    output wire stash_target_err,

    // protocol error for the log
    output wire err_valid,
    output wire [`GHA_ERRC_W-1:0] err_class
);

  localparam REQ_W = $clog2(N_REQ);
  localparam HOME_CNT_W = 5;

  // requester and owner terms
  wire [N_REQ-1:0] req_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << dec_req;
  wire present = ent_presence[dec_req];
  wire owner_is_req = ent_owner_valid && (ent_owner == dec_req);
  wire owner_other = ent_owner_valid && (ent_owner != dec_req);
  wire [N_REQ-1:0] without_req = ent_presence & ~req_bit;

  // opcode terms
  wire op_rs = (dec_opcode == `GHA_REQ_READ_SHARED);
  wire op_ru = (dec_opcode == `GHA_REQ_READ_UNIQUE);
  wire op_upg = (dec_opcode == `GHA_REQ_UPGRADE);
  wire op_wb = (dec_opcode == `GHA_REQ_WRITE_BACK);
  wire op_ev = (dec_opcode == `GHA_REQ_EVICT);
  wire op_wuf = (dec_opcode == `GHA_REQ_WRITE_UNIQUE_FULL);
  wire op_wup = (dec_opcode == `GHA_REQ_WRITE_UNIQUE_PTL);
  wire op_cs = (dec_opcode == `GHA_REQ_CLEAN_SHARED);
  wire op_ci = (dec_opcode == `GHA_REQ_CLEAN_INVALID);
  wire op_exit = (dec_opcode == `GHA_REQ_DOMAIN_EXIT);
  wire op_store = (dec_opcode == `GHA_REQ_ATOMIC_STORE);
  wire op_atomic = op_store || (dec_opcode == `GHA_REQ_ATOMIC_LOAD)
      || (dec_opcode == `GHA_REQ_ATOMIC_SWAP) || (dec_opcode == `GHA_REQ_ATOMIC_COMPARE);
  wire op_sos = (dec_opcode == `GHA_REQ_STASH_ONCE_SHARED);
  wire op_sou = (dec_opcode == `GHA_REQ_STASH_ONCE_UNIQUE);
  wire op_stash_once = op_sos || op_sou;
  wire op_illegal = (dec_opcode > `GHA_REQ_STASH_ONCE_UNIQUE);
  wire op_malformed = op_atomic && dec_malformed;
  wire op_bad = op_illegal || op_malformed;

  // an Upgrade that lost its copy is served as ReadUnique
  wire read_unique = op_ru || (op_upg && !present);
  wire read_any = op_rs || read_unique;

  // Flows. A recall of the exit walk carries the DomainExit opcode and the exiting requester, and
  // it meets a wildcard like a request does. The DomainExit request itself only waits for its walk,
  // and a StashOnce in a wildcard set drops its stash and sends no broadcast.
  //
  // A retry of a live stash only looks for the target's way: its own row was decided with the
  // stash, so it sends nothing again.
  wire recall_flow = dec_recall;
  wire walk_flow = dec_recall && op_exit;
  wire bad_flow = !dec_recall && op_bad;
  wire live_retry = !dec_recall && dec_stash_live;
  wire wild_kind = dec_recall ? op_exit : !(op_exit || op_stash_once || dec_stash_live);
  wire wild_flow = wild_kind && !op_bad && !in_way && uncorrectable && !dec_wildcard_done
      && (|online);
  wire request = !dec_recall && !op_bad && !wild_flow && !dec_stash_live;
  wire f_exit = request && op_exit;

  wire f_err_owner = request && read_any && owner_is_req;
  wire f_miss = request && read_any && !ent_valid;
  wire f_fwd = request && read_any && owner_other;
  wire f_rs_mem = request && op_rs && ent_valid && !ent_owner_valid;
  wire f_ru_mem = request && read_unique && ent_valid && !ent_owner_valid;
  wire f_upg = request && op_upg && present;
  wire f_wb_own = request && op_wb && owner_is_req;
  wire f_wb_stale = request && op_wb && !owner_is_req;
  wire f_ev = request && op_ev;
  wire f_wu = request && (op_wuf || op_wup);
  wire f_cs_snp = request && op_cs && ent_owner_valid;
  wire f_cs_now = request && op_cs && !ent_owner_valid;
  wire f_ci_snp = request && op_ci && ent_valid;
  wire f_ci_now = request && op_ci && !ent_valid;
  wire f_stash_once = request && op_stash_once;

  // Stash, in the decision of the request's own row. A stash that none of the reasons below
  // refuses is served, and the rest are dropped. Only a target at or above N_REQ is logged. A set
  // with no good way has no room for the target's entry, so its stashes are dropped too.
  wire [REQ_W-1:0] target = dec_stash_tgt[REQ_W-1:0];
  wire [N_REQ-1:0] target_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << target;
  wire target_high;
  generate
    if (`GHA_NODE_W > REQ_W) begin : g_target_high
      assign target_high = |dec_stash_tgt[`GHA_NODE_W-1:REQ_W];
    end else begin : g_target_full
      assign target_high = 1'b0;
    end
  endgenerate
  wire target_self = !target_high && (dec_stash_tgt[REQ_W-1:0] == dec_req);
  wire target_away = !(|(target_bit & online & ~exiting));
  wire once_wild = op_stash_once && uncorrectable && !in_way;
  wire once_held = op_stash_once && (ent_owner_valid || ent_presence[target]);
  wire refused_early = target_high || target_self || target_away || !stash_en || once_wild;
  wire stash_decided = request && dec_stash;
  assign stash_refused = refused_early || once_held || no_good_way;
  assign stash_drop = stash_decided && stash_refused;
  assign stash_target_err = stash_decided && target_high;

  // The go is built apart from the request term so that the tracker fields, the enable and the
  // target's online bit settle first and only the entry's own terms come late. A stash is never
  // decided in a recall, a live retry or a bad request, and the wildcard terms of the write and of
  // the StashOnce are merged into one.
  wire stash_base = dec_stash && !dec_recall && !dec_stash_live && !op_bad && !target_high
      && !target_self && !target_away && stash_en;
  wire stash_wild = !in_way && uncorrectable
      && (no_good_way || op_stash_once || (!op_exit && !dec_wildcard_done && (|online)));
  assign stash_go = stash_base && !stash_wild && !once_held;

  // The target's entry: its bit added to the line's entry, or a new entry taken like a read miss
  // from the target. A retry of a live stash comes back here alone. With no entry a StashOnce has
  // no holder to refuse it for, so the new entry leaves out the entry's refusal terms and keeps
  // the way choice as short as a read miss's. A set with no good way is left out for the same
  // reason, and the miss terms below take no way there.
  wire stash_wu = op_wuf || op_wup;
  wire target_add = (stash_go || live_retry) && ent_valid;
  wire target_new = ((request && dec_stash && !refused_early) || live_retry) && !ent_valid;

  // StashOnceShared grants S beside other sharers, every other stash E
  assign stash_grant_e = !(op_sos && ent_valid);

  // The write's own snoops reach T when T holds the line or under the forced broadcast; the stash
  // snoop then waits for T's answer. A StashOnceUnique's SnpInv is widened the same way.
  wire stash_job = stash_go && ent_valid && (stash_wu || op_sou);
  assign ss_valid = stash_go;
  assign ss_tgt = target;
  assign ss_opcode = op_sos ? `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE;
  assign ss_after_job = stash_job && (ent_presence[target] || force_bcast);
  wire sou_inv = stash_go && op_sou && ent_valid;
  wire stash_read = stash_go && (op_stash_once || op_wup);

  // Atomics read memory in every row and take the line away from every cache. The owner, the
  // requester included, is cleaned to home because E and M look alike here. The entry is freed by
  // the FINAL op after the answers, or left alone when there is none.
  wire atomic = request && op_atomic;
  wire f_at_shared = atomic && ent_valid && !ent_owner_valid;
  wire f_at_owned = atomic && ent_owner_valid;
  wire at_snoop = f_at_shared || f_at_owned;
  wire wild_atomic = wild_flow && op_atomic;
  wire recall_holds = recall_flow && !op_exit && in_way && (hit_way == dec_way) && ent_valid;
  wire walk_holds = walk_flow && !wild_flow && in_way && present;

  // Victim recall from a miss. A miss that yields to an older waiting miss of its set takes no new
  // way and waits for a retry behind it; its line's own way is never contended. A stash target's
  // new entry takes its way the same way.
  //
  // When every way of the set is a wildcard there is no way to wait for. The wildcards already hold
  // every bit, so the miss is served from memory without an entry and never retries.
  wire take_way = way_valid && !(dec_yield && !in_way);
  wire miss_way_here = in_way || (take_way && way_free);
  wire miss_any = (f_miss || target_new) && !no_good_way;
  wire miss_recall = miss_any && !miss_way_here && take_way && rc_avail;
  wire miss_retry = miss_any && !miss_way_here && !(take_way && rc_avail);
  wire [N_REQ-1:0] victim_seen = victim_presence & online;
  wire victim_owner_seen = victim_owner_valid && victim_seen[victim_owner];
  wire victim_snoop = miss_recall && !victim_busy && (|victim_seen);

  // entry whose holders are snooped: the victim's for a recall started here, else the line's
  wire [N_REQ-1:0] snoop_presence = victim_snoop ? victim_seen : ent_presence;
  wire snoop_owner_valid = victim_snoop ? victim_owner_seen : ent_owner_valid;
  wire [REQ_W-1:0] snoop_owner = victim_snoop ? victim_owner : ent_owner;
  wire [N_REQ-1:0] snoop_owner_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << snoop_owner;

  // First snoop: a forward to the owner, or the owner's clean snoop. Rows that invalidate with
  // SnpInv take the holders less the requester of a read and less the owner of the first snoop,
  // or, under the forced broadcast, every online requester less the same two.
  wire rs_fwd = f_fwd && op_rs;
  wire ru_fwd = f_fwd && read_unique;
  wire ack_to_req = f_fwd || f_ru_mem || f_upg;
  wire first_valid = (f_fwd || f_cs_snp || f_at_owned
      || (((f_wu && op_wup) || f_ci_snp || recall_holds || victim_snoop) && snoop_owner_valid));
  wire inv_row = ru_fwd || f_ru_mem || f_upg || (f_wu && ent_valid) || f_ci_snp || recall_holds
      || victim_snoop || at_snoop || sou_inv;
  wire [N_REQ-1:0] exclude = (ack_to_req ? req_bit : {N_REQ{1'b0}})
      | (first_valid ? snoop_owner_bit : {N_REQ{1'b0}});
  wire [N_REQ-1:0] target_pool = force_bcast ? online : snoop_presence;
  wire [N_REQ-1:0] inv_mask = wild_flow ? online : (walk_holds ? req_bit
      : (inv_row ? (target_pool & ~exclude) : {N_REQ{1'b0}}));

  // Whether any SnpInv is left is found from the pools, which are ready before the flow terms, with
  // each of the four exclusions taken ahead. The flow terms then only pick one, and the job's valid
  // stays off the mask.
  wire [N_REQ-1:0] ent_pool = force_bcast ? online : ent_presence;
  wire [N_REQ-1:0] victim_pool = force_bcast ? online : victim_seen;
  wire [N_REQ-1:0] ent_owner_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << ent_owner;
  wire [N_REQ-1:0] victim_owner_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << victim_owner;
  wire [3:0] ent_left = {
    |(ent_pool & ~req_bit & ~ent_owner_bit),
    |(ent_pool & ~req_bit),
    |(ent_pool & ~ent_owner_bit),
    |ent_pool
  };
  wire [3:0] victim_left = {
    |(victim_pool & ~req_bit & ~victim_owner_bit),
    |(victim_pool & ~req_bit),
    |(victim_pool & ~victim_owner_bit),
    |victim_pool
  };
  wire [1:0] left_pick = {ack_to_req, first_valid};
  wire pool_left = victim_snoop ? victim_left[left_pick] : ent_left[left_pick];
  wire inv_any = wild_flow ? (|online) : (walk_holds || (inv_row && pool_left));

  // Counts. The owner of a first snoop is always in the pool, so a row answered at home expects
  // exactly the pool's size, and the AckCnt of a read is the pool less the requester and less the
  // forwarding owner. Pool sizes come from counts made beside the entry logic, not from inv_mask.
  reg [HOME_CNT_W-1:0] online_count;
  reg [HOME_CNT_W-1:0] victim_count;
  integer req;
  always @(*) begin
    online_count = {HOME_CNT_W{1'b0}};
    victim_count = {HOME_CNT_W{1'b0}};
    for (req = 0; req < N_REQ; req = req + 1) begin
      online_count = online_count + {{(HOME_CNT_W - 1) {1'b0}}, online[req]};
      victim_count = victim_count + {{(HOME_CNT_W - 1) {1'b0}}, victim_seen[req]};
    end
  end

  wire [HOME_CNT_W-1:0] pool_count = force_bcast ? online_count
      : (victim_snoop ? victim_count : ent_count);
  wire pool_has_req = force_bcast ? online[dec_req] : present;
  wire read_inv = ru_fwd || f_ru_mem || f_upg;
  // verilator lint_off UNUSEDSIGNAL
  // at most 15: the pool holds the requester, or it has at most N_REQ - 1 others
  wire [HOME_CNT_W-1:0] read_inv_count = pool_count
      - {{(HOME_CNT_W - 1) {1'b0}}, pool_has_req}
      - {{(HOME_CNT_W - 1) {1'b0}}, ru_fwd};
  // verilator lint_on UNUSEDSIGNAL
  wire [`GHA_ACKCNT_W-1:0] ack_count = read_inv ? read_inv_count[`GHA_ACKCNT_W-1:0]
      : {`GHA_ACKCNT_W{1'b0}};

  reg [HOME_CNT_W-1:0] home_count;
  always @(*) begin
    if (wild_flow) begin
      home_count = online_count;
    end else if (walk_holds) begin
      home_count = {{(HOME_CNT_W - 1) {1'b0}}, 1'b1};
    end else if (ack_to_req || f_cs_snp) begin
      home_count = {{(HOME_CNT_W - 1) {1'b0}}, first_valid};
    end else if (inv_row) begin
      home_count = pool_count;
    end else begin
      home_count = {HOME_CNT_W{1'b0}};
    end
  end

  reg [`GHA_SNP_OP_W-1:0] first_opcode;
  always @(*) begin
    if (rs_fwd) begin
      first_opcode = `GHA_SNP_FWD_SHARED;
    end else if (f_fwd) begin
      first_opcode = `GHA_SNP_FWD_UNIQUE;
    end else if (f_cs_snp) begin
      first_opcode = `GHA_SNP_CLEAN_SHARED;
    end else begin
      first_opcode = `GHA_SNP_CLEAN_INV;
    end
  end

  assign sj_valid = first_valid || inv_any;
  assign sj_trk = victim_snoop ? rc_trk : dec_trk;
  assign sj_line = victim_snoop ? victim_line : line;
  assign sj_req = dec_req;
  assign sj_req_txn = dec_txn;
  assign sj_fwd_valid = first_valid;
  assign sj_fwd_opcode = first_opcode;
  assign sj_fwd_tgt = snoop_owner;
  assign sj_inv_mask = inv_mask;
  assign sj_inv_opcode = (wild_flow || walk_holds) ? `GHA_SNP_CLEAN_INV : `GHA_SNP_INV;
  assign sj_ack_to_req = ack_to_req;
  assign sj_home_cnt = home_count;

  // Row write. Snooping flows only add the requester's bit; flows with no snoop write the final
  // entry. A miss writes its new entry into a free way, or into the line's own way when the entry
  // there holds nobody.
  //
  // A ReadUnique from memory or an Upgrade invalidates exactly the pool less the requester, so
  // whether it snoops is known from the entry without waiting for the snoop mask.
  wire [N_REQ-1:0] read_inv_pool = (force_bcast ? online : ent_presence) & ~req_bit;
  wire read_inv_any = |read_inv_pool;
  wire unique_final = (f_ru_mem || f_upg) && !read_inv_any;
  wire add_req = f_fwd || f_rs_mem || ((f_ru_mem || f_upg) && read_inv_any);
  //
  // The stash target's bit is added, or its new entry written, through the requester's entry terms.
  // The node is chosen by the tracker's stash flags, which are early: the rows that write the
  // requester's own bit never carry a stash.
  wire own_target = target_new && miss_way_here;
  wire own_req = unique_final || (f_miss && miss_way_here) || own_target;
  wire drop_req = f_wb_own || ((f_wb_stale || f_ev) && present);
  wire free_way = ((f_wu && !ent_valid) || f_ci_now) && in_way;
  wire write_row = f_fwd || f_rs_mem || f_ru_mem || f_upg || (f_miss && miss_way_here) || drop_req
      || free_way || own_target || target_add;
  wire node_target = dec_stash || dec_stash_live;
  wire [REQ_W-1:0] node = node_target ? target : dec_req;
  wire [N_REQ-1:0] node_bit = node_target ? target_bit : req_bit;

  reg [N_REQ-1:0] write_presence;
  reg write_owner_valid;
  reg [REQ_W-1:0] write_owner;
  always @(*) begin
    if (own_req) begin
      write_presence = node_bit;
      write_owner_valid = 1'b1;
      write_owner = node;
    end else if (drop_req) begin
      write_presence = without_req;
      write_owner_valid = ent_owner_valid && !owner_is_req;
      write_owner = ent_owner;
    end else if (add_req || target_add) begin
      write_presence = ent_presence | node_bit;
      write_owner_valid = ent_owner_valid;
      write_owner = ent_owner;
    end else begin
      write_presence = {N_REQ{1'b0}};
      write_owner_valid = 1'b0;
      write_owner = ent_owner;
    end
  end

  assign wr_en = write_row;
  assign wr_way = (miss_any && !in_way) ? way : hit_way;
  assign wr_valid = |write_presence;
  assign wr_presence = write_presence;
  assign wr_owner_valid = write_owner_valid;
  assign wr_owner = write_owner;

  // recall start
  assign rc_alloc = miss_recall;
  assign rc_line = victim_line;
  assign rc_set = set;
  assign rc_way = way;
  assign rc_miss_trk = dec_trk;
  assign rc_snp_sent = victim_snoop;
  assign rc_chain = victim_busy;

  // memory read
  wire read_flow = f_miss || f_rs_mem || f_ru_mem;
  wire at_read = atomic || wild_atomic;
  assign ar_valid = (read_flow || at_read || stash_read) && !dec_rd_issued;
  assign ar_trk   = dec_trk;
  assign ar_line  = line;

  // immediate message
  wire error_flow = bad_flow || f_err_owner;
  // An appended atomic got its DBIDResp from the tracker at its append, so only a first pass sends one.
  wire at_dbid = at_read && dec_first;
  wire dbid = f_wb_own || f_wu || at_dbid;
  assign egr1_valid = error_flow || f_fwd || f_upg || f_wb_own || f_wb_stale || f_ev || f_wu
      || f_cs_now || f_ci_now || f_stash_once || at_dbid;
  assign egr1_kind = dbid ? `GHA_EGR_DBID : (f_wb_stale ? `GHA_EGR_COMP_STALE : `GHA_EGR_COMP);
  assign egr1_trk = dec_trk;
  assign egr1_tgt = dec_req;
  assign egr1_txn_id = dec_txn;

  // the dataless Comp of an Upgrade grants M: an invalidated O owner's data may live on only there
  assign egr1_state = f_upg ? `GHA_ST_M : `GHA_ST_I;
  assign egr1_ack_cnt = (f_fwd || f_upg) ? ack_count : {`GHA_ACKCNT_W{1'b0}};
  assign egr1_fwd = f_fwd;
  assign egr1_err = error_flow ? `GHA_ERR_PROTOCOL : `GHA_ERR_OK;

  assign err_valid = error_flow;
  wire [`GHA_ERRC_W-1:0] bad_class;
  assign bad_class = op_malformed ? `GHA_ERRC_ATOMIC_MALFORMED : `GHA_ERRC_ILLEGAL_OPCODE;
  assign err_class = bad_flow ? bad_class : `GHA_ERRC_READ_FROM_OWNER;

  // Tracker update. A request holds the way its line sits in, or the way its miss takes, so that
  // the victim choice sees the line as busy until the tracker is freed.
  wire miss_way_kept = miss_any && (miss_way_here || miss_recall);
  assign upd_way_valid = recall_flow ? dec_way_valid : (in_way || miss_way_kept);
  assign upd_way = recall_flow ? dec_way : (in_way ? hit_way : way);
  assign upd_ack_pend = f_miss || f_fwd || f_rs_mem || f_ru_mem || f_upg;
  assign upd_wrdata_pend = dbid;
  assign upd_rd_issued = ar_valid;
  assign upd_snp_pend = f_fwd || (f_wu && ent_valid) || f_cs_snp || f_ci_snp || wild_flow
      || recall_holds || walk_holds || at_snoop || sou_inv;
  assign upd_final_pend = f_fwd || ((f_ru_mem || f_upg) && read_inv_any) || (f_wu && ent_valid)
      || f_cs_snp || f_ci_snp || walk_holds || at_snoop || stash_go || live_retry;
  assign upd_fill_pend = miss_recall;
  assign upd_retry_pend = miss_retry;
  assign upd_wildcard = wild_flow && !op_atomic;
  assign upd_comp_deferred = f_wu || f_cs_snp || f_ci_snp || f_exit || (at_read && op_store);
  assign upd_compdata = read_flow || (at_read && !op_store);
  assign upd_dat_state = f_rs_mem ? `GHA_ST_S : ((f_exit || at_read) ? `GHA_ST_I : `GHA_ST_E);
  assign upd_ack_cnt = f_ru_mem ? ack_count : {`GHA_ACKCNT_W{1'b0}};
  assign upd_err = egr1_err;
  assign upd_fwd = f_fwd;
  assign upd_rsp_now = egr1_valid;
  assign upd_done_now = !(upd_ack_pend || upd_wrdata_pend || upd_rd_issued || upd_snp_pend
      || upd_final_pend || upd_fill_pend || upd_retry_pend || upd_wildcard || upd_comp_deferred
      || upd_compdata);

endmodule
