// Coherence decision at S5
//
// The op at S5 brings the line's entry from the snoop filter and its trackers' fields. We first
// drop offline requesters from the entry, and for HANDOFF and FINAL work out the head's final
// entry from its opcode and gathered snoop answers. The decision table then runs once, on the
// fresh entry or, for a HANDOFF, on the head's final entry for the successor. That handoff chain
// is the longest path, about 22 cells from s5_hit to the row write and the tracker update.
`include "gha_defs.vh"

module gha_dec #(
    parameter N_REQ   = 16,
    parameter N_TRK   = 128,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // S5 record of the snoop filter
    input wire s5_valid,
    input wire [`GHA_OP_TYPE_W-1:0] s5_type,
    input wire [$clog2(N_TRK)-1:0] s5_trk,
    input wire [$clog2(N_TRK)-1:0] s5_trk2,
    input wire [`GHA_LINE_W-1:0] s5_line,
    input wire [$clog2(SF_SETS)-1:0] s5_set,
    input wire s5_hit,
    input wire [$clog2(SF_WAYS)-1:0] s5_hit_way,
    input wire [N_REQ-1:0] s5_presence,
    input wire s5_owner_valid,
    input wire [$clog2(N_REQ)-1:0] s5_owner,
    input wire s5_wildcard,
    input wire s5_no_good_way,
    input wire s5_way_valid,
    input wire [$clog2(SF_WAYS)-1:0] s5_way,
    input wire s5_way_free,
    input wire [`GHA_LINE_W-1:0] s5_victim_line,
    input wire [N_REQ-1:0] s5_victim_presence,
    input wire s5_victim_owner_valid,
    input wire [$clog2(N_REQ)-1:0] s5_victim_owner,
    input wire s5_victim_busy,
    input wire s5_walk_found,
    input wire [$clog2(SF_WAYS)-1:0] s5_walk_way,
    input wire [`GHA_LINE_W-1:0] s5_walk_line,

    // S5 fields of the op's trackers
    input wire s5_a_kind_recall,
    input wire [`GHA_REQ_OP_W-1:0] s5_a_opcode,
    input wire [$clog2(N_REQ)-1:0] s5_a_src,
    input wire [`GHA_TXN_W-1:0] s5_a_txn_id,
    input wire s5_a_way_valid,
    input wire [$clog2(SF_WAYS)-1:0] s5_a_way,
    input wire s5_a_from_buf,
    input wire s5_a_pass_dirty,
    input wire s5_a_rd_issued,
    input wire s5_a_wildcard_done,
    input wire s5_a_malformed,
    input wire s5_a_stash,
    input wire [`GHA_NODE_W-1:0] s5_a_stash_tgt,
    input wire s5_a_stash_live,
    input wire s5_a_stash_pulled,
    input wire s5_a_stash_grant_e,
    // verilator lint_off UNUSEDSIGNAL
    // a FILL names both trackers in s5_trk and s5_trk2, so the cross links are not needed here
    input wire [$clog2(N_TRK)-1:0] s5_a_miss_trk,
    input wire [$clog2(N_TRK)-1:0] s5_a_recall_trk,
    // verilator lint_on UNUSEDSIGNAL
    input wire s5_b_kind_recall,
    input wire [`GHA_REQ_OP_W-1:0] s5_b_opcode,
    input wire [$clog2(N_REQ)-1:0] s5_b_src,
    input wire [`GHA_TXN_W-1:0] s5_b_txn_id,
    input wire [$clog2(SF_WAYS)-1:0] s5_b_way,
    input wire s5_b_rd_issued,
    input wire s5_b_wildcard_done,
    input wire s5_b_stash,
    input wire [`GHA_NODE_W-1:0] s5_b_stash_tgt,
    input wire s5_set_retry_wait,

    input wire rc_avail,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire [N_REQ-1:0] online,
    input wire [N_REQ-1:0] exiting,
    input wire force_bcast,
    input wire stash_en,

    // row write
    output wire wr_en,
    output wire [$clog2(SF_WAYS)-1:0] wr_way,
    output wire wr_valid,
    output wire [N_REQ-1:0] wr_presence,
    output wire wr_owner_valid,
    output wire [$clog2(N_REQ)-1:0] wr_owner,

    // tracker update
    output wire upd_valid,
    output wire [$clog2(N_TRK)-1:0] upd_trk,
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
    output wire upd_stash_go,
    output wire upd_stash_grant_e,
    output wire head_done_valid,
    output wire [$clog2(N_TRK)-1:0] head_done_trk,

    // recall start and fill
    output wire rc_alloc,
    output wire [`GHA_LINE_W-1:0] rc_line,
    output wire [$clog2(SF_SETS)-1:0] rc_set,
    output wire [$clog2(SF_WAYS)-1:0] rc_way,
    output wire [$clog2(N_TRK)-1:0] rc_miss_trk,
    output wire rc_snp_sent,
    output wire rc_chain,
    output wire rc_walk,
    output wire [$clog2(N_REQ)-1:0] rc_walk_src,
    output wire fill_done_valid,
    output wire [$clog2(N_TRK)-1:0] fill_miss_trk,
    output wire [$clog2(N_TRK)-1:0] fill_recall_trk,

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

    // stash snoop
    output wire ss_valid,
    output wire [$clog2(N_TRK)-1:0] ss_trk,
    output wire [`GHA_LINE_W-1:0] ss_line,
    output wire [$clog2(N_REQ)-1:0] ss_tgt,
    output wire [`GHA_SNP_OP_W-1:0] ss_opcode,
    output wire ss_after_job,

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

    // error log and event
    output wire err_valid,
    output wire [`GHA_ERRC_W-1:0] err_class,
    output wire [$clog2(N_REQ)-1:0] err_src,
    output wire [`GHA_LINE_W-1:0] err_line,
    output wire evt_stash_drop
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam COUNT_W = 5;

  // op types
  wire op_handoff = s5_valid && (s5_type == `GHA_OP_HANDOFF);
  wire op_final = s5_valid && (s5_type == `GHA_OP_FINAL);
  wire op_fill = s5_valid && (s5_type == `GHA_OP_FILL);
  wire op_recall = (s5_type == `GHA_OP_RECALL);
  wire op_walk = s5_valid && (s5_type == `GHA_OP_WALK);
  wire op_decide = s5_valid && ((s5_type == `GHA_OP_NEW) || (s5_type == `GHA_OP_WAKE)
      || (s5_type == `GHA_OP_RETRY) || op_recall || (s5_type == `GHA_OP_HANDOFF));

  // fresh entry without offline requesters
  wire [N_REQ-1:0] fresh_presence = s5_hit ? (s5_presence & online) : {N_REQ{1'b0}};
  wire fresh_owner_valid = s5_hit && s5_owner_valid && fresh_presence[s5_owner];
  wire [N_REQ-1:0] fresh_owner_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << s5_owner;

  // head's final entry
  wire [N_REQ-1:0] head_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << s5_a_src;
  wire head_rs = (s5_a_opcode == `GHA_REQ_READ_SHARED);
  wire head_unique = (s5_a_opcode == `GHA_REQ_READ_UNIQUE) || (s5_a_opcode == `GHA_REQ_UPGRADE);
  wire head_atomic = (s5_a_opcode >= `GHA_REQ_ATOMIC_STORE)
      && (s5_a_opcode <= `GHA_REQ_ATOMIC_COMPARE);
  wire head_free = (s5_a_opcode == `GHA_REQ_WRITE_UNIQUE_FULL)
      || (s5_a_opcode == `GHA_REQ_WRITE_UNIQUE_PTL) || (s5_a_opcode == `GHA_REQ_CLEAN_INVALID)
      || head_atomic;
  wire head_cs = (s5_a_opcode == `GHA_REQ_CLEAN_SHARED);
  wire head_leave = (s5_a_opcode == `GHA_REQ_WRITE_BACK) || (s5_a_opcode == `GHA_REQ_EVICT)
      || (s5_a_opcode == `GHA_REQ_DOMAIN_EXIT);
  wire head_owner_other = fresh_owner_valid && (s5_owner != s5_a_src);

  // a forwarding owner that answered from its buffer has left the line
  wire head_rs_moved = head_rs && head_owner_other && s5_a_from_buf;
  wire head_cs_owned = head_cs && fresh_owner_valid;

  reg [N_REQ-1:0] final_presence;
  reg final_owner_valid;
  reg [REQ_W-1:0] final_owner;
  always @(*) begin
    final_presence = fresh_presence;
    final_owner_valid = fresh_owner_valid;
    final_owner = s5_owner;
    if (head_rs_moved) begin
      final_presence = (fresh_presence & ~fresh_owner_bit) | head_bit;
      final_owner_valid = s5_a_pass_dirty;
      final_owner = s5_a_src;
    end else if (head_unique) begin
      final_presence = head_bit;
      final_owner_valid = 1'b1;
      final_owner = s5_a_src;
    end else if (head_free) begin
      final_presence = {N_REQ{1'b0}};
      final_owner_valid = 1'b0;
    end else if (head_cs_owned) begin
      final_presence = s5_a_from_buf ? (fresh_presence & ~fresh_owner_bit) : fresh_presence;
      final_owner_valid = 1'b0;
    end else if (head_leave) begin
      final_presence = fresh_presence & ~head_bit;
      final_owner_valid = head_owner_other;
    end
  end

  // Entry sizes for the table's counts, made beside the entry logic: a popcount of the fresh entry
  // and a small correction for the head's final entry.
  reg [COUNT_W-1:0] fresh_count;
  integer req;
  always @(*) begin
    fresh_count = {COUNT_W{1'b0}};
    for (req = 0; req < N_REQ; req = req + 1) begin
      fresh_count = fresh_count + {{(COUNT_W - 1) {1'b0}}, fresh_presence[req]};
    end
  end

  wire head_in_fresh = fresh_presence[s5_a_src];
  reg [COUNT_W-1:0] final_count;
  always @(*) begin
    if (head_rs_moved) begin
      final_count = fresh_count - {{(COUNT_W - 1) {1'b0}}, head_in_fresh};
    end else if (head_unique) begin
      final_count = {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (head_free) begin
      final_count = {COUNT_W{1'b0}};
    end else if (head_cs_owned) begin
      final_count = fresh_count - {{(COUNT_W - 1) {1'b0}}, s5_a_from_buf};
    end else if (head_leave) begin
      final_count = fresh_count - {{(COUNT_W - 1) {1'b0}}, head_in_fresh};
    end else begin
      final_count = fresh_count;
    end
  end

  // With no entry in a way the head has nothing to finish, and the successor decides on the miss.
  wire [N_REQ-1:0] head_presence = s5_hit ? final_presence : {N_REQ{1'b0}};
  wire head_owner_valid = s5_hit && final_owner_valid;

  // entry and tracker fields for the table
  wire [N_REQ-1:0] ent_presence = op_handoff ? head_presence : fresh_presence;
  wire ent_owner_valid = op_handoff ? head_owner_valid : fresh_owner_valid;
  wire [REQ_W-1:0] ent_owner = op_handoff ? final_owner : s5_owner;
  wire [COUNT_W-1:0] ent_count = op_handoff ? (s5_hit ? final_count : {COUNT_W{1'b0}}) : fresh_count;

  wire [TRK_W-1:0] dec_trk = op_handoff ? s5_trk2 : s5_trk;
  wire dec_recall = op_handoff ? s5_b_kind_recall : (s5_a_kind_recall || op_recall);
  wire [`GHA_REQ_OP_W-1:0] dec_opcode = op_handoff ? s5_b_opcode : s5_a_opcode;
  wire dec_first = (s5_type == `GHA_OP_NEW);
  wire dec_malformed = !op_handoff && s5_a_malformed;
  wire [REQ_W-1:0] dec_req = op_handoff ? s5_b_src : s5_a_src;
  wire [`GHA_TXN_W-1:0] dec_txn = op_handoff ? s5_b_txn_id : s5_a_txn_id;
  wire dec_rd_issued = op_handoff ? s5_b_rd_issued : s5_a_rd_issued;
  wire dec_wildcard_done = op_handoff ? s5_b_wildcard_done : s5_a_wildcard_done;
  wire dec_way_valid = op_handoff || s5_a_way_valid;
  wire [WAY_W-1:0] dec_way = op_handoff ? s5_b_way : s5_a_way;
  wire dec_stash = op_handoff ? s5_b_stash : s5_a_stash;
  wire [`GHA_NODE_W-1:0] dec_stash_tgt = op_handoff ? s5_b_stash_tgt : s5_a_stash_tgt;
  wire dec_stash_live = !op_handoff && s5_a_stash_live;

  // A miss other than the retry leaves a new way to the older misses of its set that wait for one.
  wire dec_yield = s5_set_retry_wait && (s5_type != `GHA_OP_RETRY);

  wire table_wr_en;
  wire [WAY_W-1:0] table_wr_way;
  wire table_wr_valid;
  wire [N_REQ-1:0] table_wr_presence;
  wire table_wr_owner_valid;
  wire [REQ_W-1:0] table_wr_owner;
  wire table_rc_alloc;
  wire [`GHA_LINE_W-1:0] table_rc_line;
  wire [WAY_W-1:0] table_rc_way;
  wire table_rc_snp_sent;
  wire table_rc_chain;
  wire table_sj_valid;
  wire table_ar_valid;
  wire table_egr1_valid;
  wire table_err_valid;
  wire [`GHA_ERRC_W-1:0] table_err_class;
  wire table_stash_go;
  wire table_ss_valid;
  wire table_stash_drop;
  wire table_stash_target_err;
  // verilator lint_off UNUSEDSIGNAL
  // The refusal acts through the drop and the go. The decision unit testbench reads it and checks
  // each reason against its reference.
  wire table_stash_refused;
  // verilator lint_on UNUSEDSIGNAL

  gha_dec_table #(
      .N_REQ  (N_REQ),
      .N_TRK  (N_TRK),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) u_table (
      .online(online),
      .exiting(exiting),
      .force_bcast(force_bcast),
      .stash_en(stash_en),
      .dec_trk(dec_trk),
      .dec_recall(dec_recall),
      .dec_first(dec_first),
      .dec_opcode(dec_opcode),
      .dec_malformed(dec_malformed),
      .dec_req(dec_req),
      .dec_txn(dec_txn),
      .dec_rd_issued(dec_rd_issued),
      .dec_wildcard_done(dec_wildcard_done),
      .dec_way_valid(dec_way_valid),
      .dec_way(dec_way),
      .dec_yield(dec_yield),
      .dec_stash(dec_stash),
      .dec_stash_tgt(dec_stash_tgt),
      .dec_stash_live(dec_stash_live),
      .ent_valid(|ent_presence),
      .ent_presence(ent_presence),
      .ent_owner_valid(ent_owner_valid),
      .ent_owner(ent_owner),
      .ent_count(ent_count),
      .line(s5_line),
      .set(s5_set),
      .in_way(s5_hit),
      .hit_way(s5_hit_way),
      .uncorrectable(s5_wildcard),
      .no_good_way(s5_no_good_way),
      .way_valid(s5_way_valid),
      .way(s5_way),
      .way_free(s5_way_free),
      .victim_line(s5_victim_line),
      .victim_presence(s5_victim_presence),
      .victim_owner_valid(s5_victim_owner_valid),
      .victim_owner(s5_victim_owner),
      .victim_busy(s5_victim_busy),
      .rc_avail(rc_avail),
      .rc_trk(rc_trk),
      .wr_en(table_wr_en),
      .wr_way(table_wr_way),
      .wr_valid(table_wr_valid),
      .wr_presence(table_wr_presence),
      .wr_owner_valid(table_wr_owner_valid),
      .wr_owner(table_wr_owner),
      .upd_way_valid(upd_way_valid),
      .upd_way(upd_way),
      .upd_ack_pend(upd_ack_pend),
      .upd_wrdata_pend(upd_wrdata_pend),
      .upd_rd_issued(upd_rd_issued),
      .upd_snp_pend(upd_snp_pend),
      .upd_final_pend(upd_final_pend),
      .upd_fill_pend(upd_fill_pend),
      .upd_retry_pend(upd_retry_pend),
      .upd_wildcard(upd_wildcard),
      .upd_comp_deferred(upd_comp_deferred),
      .upd_compdata(upd_compdata),
      .upd_dat_state(upd_dat_state),
      .upd_ack_cnt(upd_ack_cnt),
      .upd_err(upd_err),
      .upd_fwd(upd_fwd),
      .upd_rsp_now(upd_rsp_now),
      .upd_done_now(upd_done_now),
      .rc_alloc(table_rc_alloc),
      .rc_line(table_rc_line),
      .rc_set(rc_set),
      .rc_way(table_rc_way),
      .rc_miss_trk(rc_miss_trk),
      .rc_snp_sent(table_rc_snp_sent),
      .rc_chain(table_rc_chain),
      .sj_valid(table_sj_valid),
      .sj_trk(sj_trk),
      .sj_line(sj_line),
      .sj_req(sj_req),
      .sj_req_txn(sj_req_txn),
      .sj_fwd_valid(sj_fwd_valid),
      .sj_fwd_opcode(sj_fwd_opcode),
      .sj_fwd_tgt(sj_fwd_tgt),
      .sj_inv_mask(sj_inv_mask),
      .sj_inv_opcode(sj_inv_opcode),
      .sj_ack_to_req(sj_ack_to_req),
      .sj_home_cnt(sj_home_cnt),
      .ar_valid(table_ar_valid),
      .ar_trk(ar_trk),
      .ar_line(ar_line),
      .egr1_valid(table_egr1_valid),
      .egr1_kind(egr1_kind),
      .egr1_trk(egr1_trk),
      .egr1_tgt(egr1_tgt),
      .egr1_txn_id(egr1_txn_id),
      .egr1_state(egr1_state),
      .egr1_ack_cnt(egr1_ack_cnt),
      .egr1_fwd(egr1_fwd),
      .egr1_err(egr1_err),
      .stash_go(table_stash_go),
      .stash_grant_e(upd_stash_grant_e),
      .ss_valid(table_ss_valid),
      .ss_tgt(ss_tgt),
      .ss_opcode(ss_opcode),
      .ss_after_job(ss_after_job),
      .stash_drop(table_stash_drop),
      .stash_refused(table_stash_refused),
      .stash_target_err(table_stash_target_err),
      .err_valid(table_err_valid),
      .err_class(table_err_class)
  );

  // A walk recall is always linked through the chain, which wakes it at once when its line is idle,
  // so it decides in a later op like a recall of a busy victim.
  wire walk_alloc = op_walk && s5_walk_found && rc_avail;
  assign rc_walk = op_walk;
  assign rc_walk_src = s5_trk[REQ_W-1:0];
  assign rc_line = op_walk ? s5_walk_line : table_rc_line;
  assign rc_way = op_walk ? s5_walk_way : table_rc_way;
  assign rc_snp_sent = !op_walk && table_rc_snp_sent;
  assign rc_chain = op_walk || table_rc_chain;

  // decisions
  assign upd_valid = op_decide;
  assign upd_trk = dec_trk;
  assign rc_alloc = (op_decide && table_rc_alloc) || walk_alloc;
  assign sj_valid = op_decide && table_sj_valid;
  assign ar_valid = op_decide && table_ar_valid;
  assign egr1_valid = op_decide && table_egr1_valid;

  // head finished, fill written
  assign head_done_valid = op_handoff || op_final;
  assign head_done_trk = s5_trk;
  assign fill_done_valid = op_fill;
  assign fill_miss_trk = s5_trk;
  assign fill_recall_trk = s5_trk2;

  // Final entry of a live stash, from T's answer. A pull with E leaves T alone as owner, a pull
  // with S the entry as read. After a decline T's bit leaves the head's own final entry, which for
  // a StashOnceUnique is empty because its sharers were invalidated.
  wire [REQ_W-1:0] stash_tgt = s5_a_stash_tgt[REQ_W-1:0];
  wire [N_REQ-1:0] stash_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << stash_tgt;
  wire stash_final = op_final && s5_a_stash_live;
  wire head_sou = (s5_a_opcode == `GHA_REQ_STASH_ONCE_UNIQUE);
  reg [N_REQ-1:0] stash_presence;
  reg stash_owner_valid;
  always @(*) begin
    if (s5_a_stash_pulled && s5_a_stash_grant_e) begin
      stash_presence = stash_bit;
      stash_owner_valid = 1'b1;
    end else if (s5_a_stash_pulled) begin
      stash_presence = fresh_presence;
      stash_owner_valid = 1'b0;
    end else begin
      stash_presence = head_sou ? {N_REQ{1'b0}} : (final_presence & ~stash_bit);
      stash_owner_valid = !head_sou && final_owner_valid && (final_owner != stash_tgt);
    end
  end
  wire [REQ_W-1:0] stash_owner = (s5_a_stash_pulled && s5_a_stash_grant_e) ? stash_tgt
      : final_owner;

  // Row write. A HANDOFF writes the successor's entry when its decision writes one and the head's
  // final entry otherwise, and a FILL writes the miss's new entry into its reserved way. The fill
  // of a live stash writes T's entry.
  wire head_write = (op_final || (op_handoff && !table_wr_en)) && s5_hit;
  wire [REQ_W-1:0] fill_node = s5_a_stash_live ? stash_tgt : s5_a_src;
  wire [N_REQ-1:0] fill_bit = {{(N_REQ - 1) {1'b0}}, 1'b1} << fill_node;
  wire [N_REQ-1:0] head_write_presence = stash_final ? stash_presence : head_presence;
  wire head_write_owner_valid = stash_final ? stash_owner_valid : head_owner_valid;
  wire [REQ_W-1:0] head_write_owner = stash_final ? stash_owner : final_owner;

  assign wr_en = (op_decide && table_wr_en) || head_write || op_fill;
  assign wr_way = op_fill ? s5_a_way : (head_write ? s5_hit_way : table_wr_way);
  assign wr_valid = op_fill || (head_write ? (|head_write_presence) : table_wr_valid);
  assign wr_presence = op_fill ? fill_bit : (head_write ? head_write_presence : table_wr_presence);
  assign wr_owner_valid = op_fill || (head_write ? head_write_owner_valid : table_wr_owner_valid);
  assign wr_owner = (op_fill || head_write) ? (op_fill ? fill_node : head_write_owner)
      : table_wr_owner;

  // stash service and drop
  assign upd_stash_go = op_decide && table_stash_go;
  assign ss_valid = op_decide && table_ss_valid;
  assign ss_trk = dec_trk;
  assign ss_line = s5_line;
  assign evt_stash_drop = op_decide && table_stash_drop;

  // Error log, one cycle late. A stash is carried only by requests that have no protocol error of
  // their own, so the two classes never meet in one decision.
  wire dec_err = table_err_valid || table_stash_target_err;
  wire [`GHA_ERRC_W-1:0] dec_err_class = table_err_valid ? table_err_class : `GHA_ERRC_STASH_TARGET;
  reg err_valid_reg;
  reg [`GHA_ERRC_W-1:0] err_class_reg;
  reg [REQ_W-1:0] err_src_reg;
  reg [`GHA_LINE_W-1:0] err_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= op_decide && dec_err;
    end
  end

  always @(posedge clk) begin
    if (op_decide && dec_err) begin
      err_class_reg <= dec_err_class;
      err_src_reg   <= dec_req;
      err_line_reg  <= s5_line;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_class = err_class_reg;
  assign err_src   = err_src_reg;
  assign err_line  = err_line_reg;

endmodule
