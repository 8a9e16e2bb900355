// Unit testbench of the coherence decision
`include "gha_defs.vh"

module tb_dec;

`ifdef GHA_LARGE
  parameter N_REQ = 16;
  parameter N_TRK = 128;
  parameter SF_WAYS = 16;
  parameter SF_SETS = 4096;
  parameter RANDOM_VECTORS = 200000;
`else
  parameter N_REQ = 4;
  parameter N_TRK = 32;
  parameter SF_WAYS = 8;
  parameter SF_SETS = 1024;
  parameter RANDOM_VECTORS = 20000;
`endif

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam WAY_W = $clog2(SF_WAYS);
  localparam SET_W = $clog2(SF_SETS);

  `include "dec_model.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // inputs
  logic s5_valid;
  logic [`GHA_OP_TYPE_W-1:0] s5_type;
  logic [TRK_W-1:0] s5_trk;
  logic [TRK_W-1:0] s5_trk2;
  logic [`GHA_LINE_W-1:0] s5_line;
  logic [SET_W-1:0] s5_set;
  logic s5_hit;
  logic [WAY_W-1:0] s5_hit_way;
  logic [N_REQ-1:0] s5_presence;
  logic s5_owner_valid;
  logic [REQ_W-1:0] s5_owner;
  logic s5_wildcard;
  logic s5_no_good_way;
  logic s5_way_valid;
  logic [WAY_W-1:0] s5_way;
  logic s5_way_free;
  logic [`GHA_LINE_W-1:0] s5_victim_line;
  logic [N_REQ-1:0] s5_victim_presence;
  logic s5_victim_owner_valid;
  logic [REQ_W-1:0] s5_victim_owner;
  logic s5_victim_busy;
  logic s5_a_kind_recall;
  logic [`GHA_REQ_OP_W-1:0] s5_a_opcode;
  logic s5_a_malformed;
  logic s5_a_stash;
  logic [`GHA_NODE_W-1:0] s5_a_stash_tgt;
  logic s5_a_stash_live;
  logic s5_a_stash_pulled;
  logic s5_a_stash_grant_e;
  logic [REQ_W-1:0] s5_a_src;
  logic [`GHA_TXN_W-1:0] s5_a_txn_id;
  logic s5_a_way_valid;
  logic [WAY_W-1:0] s5_a_way;
  logic s5_a_from_buf;
  logic s5_a_pass_dirty;
  logic s5_a_rd_issued;
  logic s5_a_wildcard_done;
  logic [TRK_W-1:0] s5_a_miss_trk;
  logic [TRK_W-1:0] s5_a_recall_trk;
  logic s5_b_kind_recall;
  logic [`GHA_REQ_OP_W-1:0] s5_b_opcode;
  logic [REQ_W-1:0] s5_b_src;
  logic [`GHA_TXN_W-1:0] s5_b_txn_id;
  logic [WAY_W-1:0] s5_b_way;
  logic s5_b_rd_issued;
  logic s5_b_wildcard_done;
  logic s5_b_stash;
  logic [`GHA_NODE_W-1:0] s5_b_stash_tgt;
  logic s5_set_retry_wait;
  logic rc_avail;
  logic [TRK_W-1:0] rc_trk;
  logic [N_REQ-1:0] online;
  logic [N_REQ-1:0] exiting;
  logic force_bcast;
  logic stash_en;

  // outputs
  logic wr_en;
  logic [WAY_W-1:0] wr_way;
  logic wr_valid;
  logic [N_REQ-1:0] wr_presence;
  logic wr_owner_valid;
  logic [REQ_W-1:0] wr_owner;
  logic upd_valid;
  logic [TRK_W-1:0] upd_trk;
  logic upd_way_valid;
  logic [WAY_W-1:0] upd_way;
  logic upd_ack_pend;
  logic upd_wrdata_pend;
  logic upd_rd_issued;
  logic upd_snp_pend;
  logic upd_final_pend;
  logic upd_fill_pend;
  logic upd_retry_pend;
  logic upd_wildcard;
  logic upd_comp_deferred;
  logic upd_compdata;
  logic [`GHA_STATE_W-1:0] upd_dat_state;
  logic [`GHA_ACKCNT_W-1:0] upd_ack_cnt;
  logic [`GHA_ERR_W-1:0] upd_err;
  logic upd_fwd;
  logic upd_rsp_now;
  logic upd_done_now;
  logic head_done_valid;
  logic [TRK_W-1:0] head_done_trk;
  logic rc_alloc;
  logic [`GHA_LINE_W-1:0] rc_line;
  logic [SET_W-1:0] rc_set;
  logic [WAY_W-1:0] rc_way;
  logic [TRK_W-1:0] rc_miss_trk;
  logic rc_snp_sent;
  logic rc_chain;
  logic fill_done_valid;
  logic [TRK_W-1:0] fill_miss_trk;
  logic [TRK_W-1:0] fill_recall_trk;
  logic sj_valid;
  logic [TRK_W-1:0] sj_trk;
  logic [`GHA_LINE_W-1:0] sj_line;
  logic [REQ_W-1:0] sj_req;
  logic [`GHA_TXN_W-1:0] sj_req_txn;
  logic sj_fwd_valid;
  logic [`GHA_SNP_OP_W-1:0] sj_fwd_opcode;
  logic [REQ_W-1:0] sj_fwd_tgt;
  logic [N_REQ-1:0] sj_inv_mask;
  logic [`GHA_SNP_OP_W-1:0] sj_inv_opcode;
  logic sj_ack_to_req;
  logic [4:0] sj_home_cnt;
  logic ar_valid;
  logic [TRK_W-1:0] ar_trk;
  logic [`GHA_LINE_W-1:0] ar_line;
  logic egr1_valid;
  logic [`GHA_EGR_KIND_W-1:0] egr1_kind;
  logic [TRK_W-1:0] egr1_trk;
  logic [REQ_W-1:0] egr1_tgt;
  logic [`GHA_TXN_W-1:0] egr1_txn_id;
  logic [`GHA_STATE_W-1:0] egr1_state;
  logic [`GHA_ACKCNT_W-1:0] egr1_ack_cnt;
  logic egr1_fwd;
  logic [`GHA_ERR_W-1:0] egr1_err;
  logic err_valid;
  logic [`GHA_ERRC_W-1:0] err_class;
  logic [REQ_W-1:0] err_src;
  logic [`GHA_LINE_W-1:0] err_line;
  logic evt_stash_drop;
  logic upd_stash_go;
  logic upd_stash_grant_e;
  logic ss_valid;
  logic [TRK_W-1:0] ss_trk;
  logic [`GHA_LINE_W-1:0] ss_line;
  logic [REQ_W-1:0] ss_tgt;
  logic [`GHA_SNP_OP_W-1:0] ss_opcode;
  logic ss_after_job;

  gha_dec #(
      .N_REQ(N_REQ),
      .N_TRK(N_TRK),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s5_valid(s5_valid),
      .s5_type(s5_type),
      .s5_trk(s5_trk),
      .s5_trk2(s5_trk2),
      .s5_line(s5_line),
      .s5_set(s5_set),
      .s5_hit(s5_hit),
      .s5_hit_way(s5_hit_way),
      .s5_presence(s5_presence),
      .s5_owner_valid(s5_owner_valid),
      .s5_owner(s5_owner),
      .s5_wildcard(s5_wildcard),
      .s5_no_good_way(s5_no_good_way),
      .s5_way_valid(s5_way_valid),
      .s5_way(s5_way),
      .s5_way_free(s5_way_free),
      .s5_victim_line(s5_victim_line),
      .s5_victim_presence(s5_victim_presence),
      .s5_victim_owner_valid(s5_victim_owner_valid),
      .s5_victim_owner(s5_victim_owner),
      .s5_victim_busy(s5_victim_busy),
      .s5_walk_found(1'b0),
      .s5_walk_way('0),
      .s5_walk_line('0),
      .s5_a_kind_recall(s5_a_kind_recall),
      .s5_a_opcode(s5_a_opcode),
      .s5_a_malformed(s5_a_malformed),
      .s5_a_stash(s5_a_stash),
      .s5_a_stash_tgt(s5_a_stash_tgt),
      .s5_a_stash_live(s5_a_stash_live),
      .s5_a_stash_pulled(s5_a_stash_pulled),
      .s5_a_stash_grant_e(s5_a_stash_grant_e),
      .s5_a_src(s5_a_src),
      .s5_a_txn_id(s5_a_txn_id),
      .s5_a_way_valid(s5_a_way_valid),
      .s5_a_way(s5_a_way),
      .s5_a_from_buf(s5_a_from_buf),
      .s5_a_pass_dirty(s5_a_pass_dirty),
      .s5_a_rd_issued(s5_a_rd_issued),
      .s5_a_wildcard_done(s5_a_wildcard_done),
      .s5_a_miss_trk(s5_a_miss_trk),
      .s5_a_recall_trk(s5_a_recall_trk),
      .s5_b_kind_recall(s5_b_kind_recall),
      .s5_b_opcode(s5_b_opcode),
      .s5_b_src(s5_b_src),
      .s5_b_txn_id(s5_b_txn_id),
      .s5_b_way(s5_b_way),
      .s5_b_rd_issued(s5_b_rd_issued),
      .s5_b_wildcard_done(s5_b_wildcard_done),
      .s5_b_stash(s5_b_stash),
      .s5_b_stash_tgt(s5_b_stash_tgt),
      .s5_set_retry_wait(s5_set_retry_wait),
      .rc_avail(rc_avail),
      .rc_trk(rc_trk),
      .online(online),
      .exiting(exiting),
      .force_bcast(force_bcast),
      .stash_en(stash_en),
      .wr_en(wr_en),
      .wr_way(wr_way),
      .wr_valid(wr_valid),
      .wr_presence(wr_presence),
      .wr_owner_valid(wr_owner_valid),
      .wr_owner(wr_owner),
      .upd_valid(upd_valid),
      .upd_trk(upd_trk),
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
      .upd_stash_go(upd_stash_go),
      .upd_stash_grant_e(upd_stash_grant_e),
      .head_done_valid(head_done_valid),
      .head_done_trk(head_done_trk),
      .rc_alloc(rc_alloc),
      .rc_line(rc_line),
      .rc_set(rc_set),
      .rc_way(rc_way),
      .rc_miss_trk(rc_miss_trk),
      .rc_snp_sent(rc_snp_sent),
      .rc_chain(rc_chain),
      .rc_walk(),
      .rc_walk_src(),
      .fill_done_valid(fill_done_valid),
      .fill_miss_trk(fill_miss_trk),
      .fill_recall_trk(fill_recall_trk),
      .sj_valid(sj_valid),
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
      .ss_valid(ss_valid),
      .ss_trk(ss_trk),
      .ss_line(ss_line),
      .ss_tgt(ss_tgt),
      .ss_opcode(ss_opcode),
      .ss_after_job(ss_after_job),
      .ar_valid(ar_valid),
      .ar_trk(ar_trk),
      .ar_line(ar_line),
      .egr1_valid(egr1_valid),
      .egr1_kind(egr1_kind),
      .egr1_trk(egr1_trk),
      .egr1_tgt(egr1_tgt),
      .egr1_txn_id(egr1_txn_id),
      .egr1_state(egr1_state),
      .egr1_ack_cnt(egr1_ack_cnt),
      .egr1_fwd(egr1_fwd),
      .egr1_err(egr1_err),
      .err_valid(err_valid),
      .err_class(err_class),
      .err_src(err_src),
      .err_line(err_line),
      .evt_stash_drop(evt_stash_drop)
  );

  int unsigned vectors = 0;
  int unsigned errors = 0;
  int unsigned seen_snoop = 0;
  int unsigned seen_write = 0;
  int unsigned seen_recall = 0;
  int unsigned seen_error = 0;
  int unsigned seen_ar = 0;
  int unsigned seen_retry = 0;
  int unsigned seen_wildcard = 0;
  int unsigned seen_zero_ack = 0;
  int unsigned seen_stash_drop = 0;
  int unsigned seen_stash_refused = 0;
  int unsigned seen_stash_target = 0;
  int unsigned seen_stash_go = 0;
  int unsigned seen_stash_bit = 0;
  int unsigned seen_stash_new = 0;
  int unsigned seen_stash_recall = 0;
  int unsigned seen_stash_retry = 0;
  int unsigned seen_stash_after_job = 0;
  int unsigned seen_stash_inv = 0;
  int unsigned seen_live_retry = 0;
  int unsigned seen_live_fill = 0;
  int unsigned seen_final_pull_e = 0;
  int unsigned seen_final_pull_s = 0;
  int unsigned seen_final_decline = 0;
  bit expect_err_valid = 1'b0;
  dec_out_t expect_err;
  dec_in_t last_in;

  // drive one vector
  task automatic apply(input dec_in_t in);
    s5_valid = in.valid;
    s5_type = in.op_type[`GHA_OP_TYPE_W-1:0];
    s5_trk = in.trk[TRK_W-1:0];
    s5_trk2 = in.trk2[TRK_W-1:0];
    s5_line = in.line;
    s5_set = in.set[SET_W-1:0];
    s5_hit = in.hit;
    s5_hit_way = in.hit_way[WAY_W-1:0];
    s5_presence = in.presence;
    s5_owner_valid = in.owner_valid;
    s5_owner = in.owner[REQ_W-1:0];
    s5_wildcard = in.uncorrectable;
    s5_no_good_way = in.no_good_way;
    s5_way_valid = in.way_valid;
    s5_way = in.way[WAY_W-1:0];
    s5_way_free = in.way_free;
    s5_victim_line = in.victim_line;
    s5_victim_presence = in.victim_presence;
    s5_victim_owner_valid = in.victim_owner_valid;
    s5_victim_owner = in.victim_owner[REQ_W-1:0];
    s5_victim_busy = in.victim_busy;
    s5_a_kind_recall = in.a_recall;
    s5_a_opcode = in.a_opcode[`GHA_REQ_OP_W-1:0];
    s5_a_malformed = in.a_malformed;
    s5_a_stash = in.a_stash;
    s5_a_stash_tgt = in.a_stash_tgt[`GHA_NODE_W-1:0];
    s5_a_stash_live = in.a_stash_live;
    s5_a_stash_pulled = in.a_stash_pulled;
    s5_a_stash_grant_e = in.a_stash_grant_e;
    s5_a_src = in.a_src[REQ_W-1:0];
    s5_a_txn_id = in.a_txn[`GHA_TXN_W-1:0];
    s5_a_way_valid = in.a_way_valid;
    s5_a_way = in.a_way[WAY_W-1:0];
    s5_a_from_buf = in.a_from_buf;
    s5_a_pass_dirty = in.a_pass_dirty;
    s5_a_rd_issued = in.a_rd_issued;
    s5_a_wildcard_done = in.a_wildcard_done;
    s5_a_miss_trk = $urandom;
    s5_a_recall_trk = $urandom;
    s5_b_kind_recall = in.b_recall;
    s5_b_opcode = in.b_opcode[`GHA_REQ_OP_W-1:0];
    s5_b_src = in.b_src[REQ_W-1:0];
    s5_b_txn_id = in.b_txn[`GHA_TXN_W-1:0];
    s5_b_way = in.b_way[WAY_W-1:0];
    s5_b_rd_issued = in.b_rd_issued;
    s5_b_wildcard_done = in.b_wildcard_done;
    s5_b_stash = in.b_stash;
    s5_b_stash_tgt = in.b_stash_tgt[`GHA_NODE_W-1:0];
    s5_set_retry_wait = in.set_retry_wait;
    rc_avail = in.rc_avail;
    rc_trk = in.rc_trk[TRK_W-1:0];
    online = in.online;
    exiting = in.exiting;
    force_bcast = in.force_bcast;
    stash_en = in.stash_en;
  endtask

  function automatic string describe(input dec_in_t in);
    return $sformatf(
        "type %0d trk %0d op %0d req %0d hit %0d P %b owner %0d/%0d wildcard %0d way %0d/%0d free %0d busy %0d rc_avail %0d online %b force %0d fb %0d pd %0d rd %0d wcd %0d recall %0d stash %0d/%0d | b op %0d req %0d recall %0d stash %0d/%0d | exiting %b en %0d",
        in.op_type, in.trk, in.a_opcode, in.a_src, in.hit, in.presence, in.owner_valid, in.owner,
        in.uncorrectable, in.way_valid, in.way, in.way_free, in.victim_busy, in.rc_avail, in.online,
        in.force_bcast, in.a_from_buf, in.a_pass_dirty, in.a_rd_issued, in.a_wildcard_done,
        in.a_recall, in.a_stash, in.a_stash_tgt, in.b_opcode, in.b_src, in.b_recall, in.b_stash,
        in.b_stash_tgt, in.exiting, in.stash_en);
  endfunction

  task automatic mismatch(input dec_in_t in, input string what, input longint got,
                          input longint expected);
    errors++;
    if (errors <= 20) begin
      $error("%s: got %0h expected %0h\n  %s", what, got, expected, describe(in));
    end
  endtask

  `define CHECK(NAME, GOT, EXP) \
    if ((GOT) !== (EXP)) mismatch(in, NAME, longint'(GOT), longint'(EXP));

  // compare the outputs that carry meaning for this decision
  task automatic check(input dec_in_t in, input dec_out_t e);
    `CHECK("wr_en", wr_en, e.wr_en)
    if (e.wr_en && wr_en) begin
      `CHECK("wr_way", wr_way, e.wr_way[WAY_W-1:0])
      `CHECK("wr_valid", wr_valid, e.wr_valid)
      if (e.wr_valid) begin
        `CHECK("wr_presence", wr_presence, e.wr_presence)
        `CHECK("wr_owner_valid", wr_owner_valid, e.wr_owner_valid)
        if (e.wr_owner_valid) `CHECK("wr_owner", wr_owner, e.wr_owner[REQ_W-1:0])
      end
    end
    if (e.wr_en) seen_write++;

    `CHECK("upd_valid", upd_valid, e.upd_valid)
    if (e.upd_valid && upd_valid) begin
      `CHECK("upd_trk", upd_trk, e.upd_trk[TRK_W-1:0])
      `CHECK("upd_way_valid", upd_way_valid, e.upd_way_valid)
      if (e.upd_way_valid) `CHECK("upd_way", upd_way, e.upd_way[WAY_W-1:0])
      `CHECK("upd_ack_pend", upd_ack_pend, e.upd_ack_pend)
      `CHECK("upd_wrdata_pend", upd_wrdata_pend, e.upd_wrdata_pend)
      `CHECK("upd_rd_issued", upd_rd_issued, e.upd_rd_issued)
      `CHECK("upd_snp_pend", upd_snp_pend, e.upd_snp_pend)
      `CHECK("upd_final_pend", upd_final_pend, e.upd_final_pend)
      `CHECK("upd_fill_pend", upd_fill_pend, e.upd_fill_pend)
      `CHECK("upd_retry_pend", upd_retry_pend, e.upd_retry_pend)
      `CHECK("upd_wildcard", upd_wildcard, e.upd_wildcard)
      `CHECK("upd_comp_deferred", upd_comp_deferred, e.upd_comp_deferred)
      `CHECK("upd_compdata", upd_compdata, e.upd_compdata)
      if (e.upd_compdata) begin
        `CHECK("upd_dat_state", upd_dat_state, e.upd_dat_state[`GHA_STATE_W-1:0])
        `CHECK("upd_ack_cnt", upd_ack_cnt, e.upd_ack_cnt[`GHA_ACKCNT_W-1:0])
      end
      `CHECK("upd_err", upd_err, e.upd_err[`GHA_ERR_W-1:0])
      `CHECK("upd_fwd", upd_fwd, e.upd_fwd)
      `CHECK("upd_rsp_now", upd_rsp_now, e.upd_rsp_now)
      `CHECK("upd_done_now", upd_done_now, e.upd_done_now)
      `CHECK("upd_stash_go", upd_stash_go, e.upd_stash_go)
      if (e.upd_stash_go) `CHECK("upd_stash_grant_e", upd_stash_grant_e, e.upd_stash_grant_e)
    end
    if (e.upd_compdata && e.upd_ack_cnt == 0 && e.upd_ack_pend) seen_zero_ack++;
    if (e.egr1_valid && e.egr1_state == `GHA_ST_M && e.egr1_ack_cnt == 0) seen_zero_ack++;
    if (e.upd_retry_pend) seen_retry++;
    if (e.upd_wildcard) seen_wildcard++;

    `CHECK("head_done_valid", head_done_valid, e.head_done_valid)
    if (e.head_done_valid) `CHECK("head_done_trk", head_done_trk, e.head_done_trk[TRK_W-1:0])

    `CHECK("rc_alloc", rc_alloc, e.rc_alloc)
    if (e.rc_alloc && rc_alloc) begin
      `CHECK("rc_line", rc_line, e.rc_line)
      `CHECK("rc_set", rc_set, e.rc_set[SET_W-1:0])
      `CHECK("rc_way", rc_way, e.rc_way[WAY_W-1:0])
      `CHECK("rc_miss_trk", rc_miss_trk, e.rc_miss_trk[TRK_W-1:0])
      `CHECK("rc_snp_sent", rc_snp_sent, e.rc_snp_sent)
      `CHECK("rc_chain", rc_chain, e.rc_chain)
    end
    if (e.rc_alloc) seen_recall++;

    `CHECK("fill_done_valid", fill_done_valid, e.fill_done_valid)
    if (e.fill_done_valid) begin
      `CHECK("fill_miss_trk", fill_miss_trk, e.fill_miss_trk[TRK_W-1:0])
      `CHECK("fill_recall_trk", fill_recall_trk, e.fill_recall_trk[TRK_W-1:0])
    end

    `CHECK("sj_valid", sj_valid, e.sj_valid)
    if (e.sj_valid && sj_valid) begin
      `CHECK("sj_trk", sj_trk, e.sj_trk[TRK_W-1:0])
      `CHECK("sj_line", sj_line, e.sj_line)
      `CHECK("sj_fwd_valid", sj_fwd_valid, e.sj_fwd_valid)
      if (e.sj_fwd_valid) begin
        `CHECK("sj_fwd_opcode", sj_fwd_opcode, e.sj_fwd_opcode[`GHA_SNP_OP_W-1:0])
        `CHECK("sj_fwd_tgt", sj_fwd_tgt, e.sj_fwd_tgt[REQ_W-1:0])
      end
      `CHECK("sj_inv_mask", sj_inv_mask, e.sj_inv_mask)
      if (e.sj_inv_mask != '0) `CHECK("sj_inv_opcode", sj_inv_opcode, e.sj_inv_opcode[`GHA_SNP_OP_W-1:0])
      `CHECK("sj_ack_to_req", sj_ack_to_req, e.sj_ack_to_req)
      `CHECK("sj_home_cnt", sj_home_cnt, e.sj_home_cnt[4:0])
      // the requester fields matter to forwards and to acknowledgements sent to the requester
      if ((e.sj_fwd_valid && (e.sj_fwd_opcode == `GHA_SNP_FWD_SHARED ||
                              e.sj_fwd_opcode == `GHA_SNP_FWD_UNIQUE)) ||
          (e.sj_ack_to_req && e.sj_inv_mask != '0)) begin
        `CHECK("sj_req", sj_req, e.sj_req[REQ_W-1:0])
        `CHECK("sj_req_txn", sj_req_txn, e.sj_req_txn[`GHA_TXN_W-1:0])
      end
    end
    if (e.sj_valid) seen_snoop++;

    `CHECK("ar_valid", ar_valid, e.ar_valid)
    if (e.ar_valid && ar_valid) begin
      `CHECK("ar_trk", ar_trk, e.ar_trk[TRK_W-1:0])
      `CHECK("ar_line", ar_line, e.ar_line)
    end
    if (e.ar_valid) seen_ar++;

    `CHECK("egr1_valid", egr1_valid, e.egr1_valid)
    if (e.egr1_valid && egr1_valid) begin
      `CHECK("egr1_kind", egr1_kind, e.egr1_kind[`GHA_EGR_KIND_W-1:0])
      `CHECK("egr1_trk", egr1_trk, e.egr1_trk[TRK_W-1:0])
      `CHECK("egr1_tgt", egr1_tgt, e.egr1_tgt[REQ_W-1:0])
      `CHECK("egr1_txn_id", egr1_txn_id, e.egr1_txn[`GHA_TXN_W-1:0])
      `CHECK("egr1_state", egr1_state, e.egr1_state[`GHA_STATE_W-1:0])
      `CHECK("egr1_ack_cnt", egr1_ack_cnt, e.egr1_ack_cnt[`GHA_ACKCNT_W-1:0])
      `CHECK("egr1_fwd", egr1_fwd, e.egr1_fwd)
      `CHECK("egr1_err", egr1_err, e.egr1_err[`GHA_ERR_W-1:0])
    end

    `CHECK("ss_valid", ss_valid, e.ss_valid)
    if (e.ss_valid && ss_valid) begin
      `CHECK("ss_trk", ss_trk, e.ss_trk[TRK_W-1:0])
      `CHECK("ss_line", ss_line, e.ss_line)
      `CHECK("ss_tgt", ss_tgt, e.ss_tgt[REQ_W-1:0])
      `CHECK("ss_opcode", ss_opcode, e.ss_opcode[`GHA_SNP_OP_W-1:0])
      `CHECK("ss_after_job", ss_after_job, e.ss_after_job)
    end

    `CHECK("evt_stash_drop", evt_stash_drop, e.evt_stash_drop)
    if (e.evt_stash_drop || e.upd_stash_go) begin
      `CHECK("stash_refused", dut.table_stash_refused, e.stash_refused)
    end
    if (e.evt_stash_drop) begin
      seen_stash_drop++;
      if (e.stash_refused) seen_stash_refused++;
      if (e.err_valid && e.err_class == `GHA_ERRC_STASH_TARGET) seen_stash_target++;
    end
    if (e.upd_stash_go) begin
      seen_stash_go++;
      if (e.wr_en && e.wr_owner_valid && e.wr_owner == e.ss_tgt &&
          e.wr_presence == bit_of_tb(e.ss_tgt))
        seen_stash_new++;
      else if (e.wr_en) seen_stash_bit++;
      if (e.rc_alloc) seen_stash_recall++;
      if (e.upd_retry_pend) seen_stash_retry++;
      if (e.ss_after_job) seen_stash_after_job++;
      if (e.sj_valid && !e.rc_snp_sent) seen_stash_inv++;
    end
    if (in.valid && in.a_stash_live) begin
      if (in.op_type == `GHA_OP_RETRY && !in.a_recall) seen_live_retry++;
      if (in.op_type == `GHA_OP_FILL) seen_live_fill++;
      if (in.op_type == `GHA_OP_FINAL && in.hit) begin
        if (in.a_stash_pulled && in.a_stash_grant_e) seen_final_pull_e++;
        else if (in.a_stash_pulled) seen_final_pull_s++;
        else seen_final_decline++;
      end
    end
  endtask

  // the error log output is registered: check it one cycle after its vector
  task automatic check_err(input dec_in_t in, input bit expected, input dec_out_t e);
    `CHECK("err_valid", err_valid, expected)
    if (expected && err_valid) begin
      `CHECK("err_class", err_class, e.err_class[`GHA_ERRC_W-1:0])
      `CHECK("err_src", err_src, e.err_src[REQ_W-1:0])
      `CHECK("err_line", err_line, e.err_line)
    end
    if (expected) seen_error++;
  endtask

  // Ingress marks a stash on every StashOnce and on a WriteUnique with stash_valid, and leaves
  // the target 0 on a request without one. Recall trackers carry none.
  function automatic void carried_stash(input int opcode, input bit recall, inout bit stash,
                                        inout int tgt);
    bit write_unique = (opcode == `GHA_REQ_WRITE_UNIQUE_FULL) ||
        (opcode == `GHA_REQ_WRITE_UNIQUE_PTL);
    if (recall) stash = 1'b0;
    else if (dec_model::is_stash_once(opcode)) stash = 1'b1;
    else if (!write_unique) stash = 1'b0;
    if (!stash) tgt = 0;
  endfunction

  // The tracker holds a stash live only for a request whose stash was served, so its target is a
  // requester of the build.
  function automatic void live_stash(inout dec_in_t in);
    if (!in.a_stash || in.a_recall || in.a_stash_tgt >= N_REQ) in.a_stash_live = 1'b0;
  endfunction

  task automatic run(input dec_in_t in);
    dec_out_t e;
    carried_stash(in.a_opcode, in.a_recall, in.a_stash, in.a_stash_tgt);
    carried_stash(in.b_opcode, in.b_recall, in.b_stash, in.b_stash_tgt);
    live_stash(in);
    apply(in);
    #1;
    e = dec_model::decide(in);
    check(in, e);
    #4;
    clk = 1'b1;
    #1;
    check_err(last_in, e.err_valid, e);
    #4;
    clk = 1'b0;
    last_in = in;
    vectors++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Vector building
  // ---------------------------------------------------------------------------------------------

  localparam MISS_KINDS = 9;

  function automatic dec_in_t base(int op_type);
    dec_in_t in;
    in = '{default: 0};
    in.valid = 1'b1;
    in.op_type = op_type;
    in.trk = $urandom_range(N_TRK - 1);
    in.trk2 = $urandom_range(N_TRK - 1);
    in.line = {$urandom, $urandom};
    in.set = $urandom_range(SF_SETS - 1);
    in.hit_way = $urandom_range(SF_WAYS - 1);
    in.way = $urandom_range(SF_WAYS - 1);
    in.victim_line = {$urandom, $urandom};
    in.a_txn = $urandom_range(255);
    in.b_txn = $urandom_range(255);
    in.a_way = $urandom_range(SF_WAYS - 1);
    in.a_way_valid = 1'b1;
    in.b_way = $urandom_range(SF_WAYS - 1);
    in.rc_trk = $urandom_range(N_TRK - 1);
    in.set_retry_wait = ($urandom_range(3) == 0);
    in.online = '1;
    in.a_stash = $urandom_range(1);
    in.b_stash = $urandom_range(1);
    in.a_stash_tgt = random_target();
    in.b_stash_tgt = random_target();
    in.exiting = ($urandom_range(7) == 0) ? mask_t'(bit_of_tb($urandom_range(N_REQ - 1))) : '0;
    in.stash_en = ($urandom_range(7) != 0);
    // a retry, fill or final op may belong to a live stash
    if (op_type == `GHA_OP_RETRY || op_type == `GHA_OP_FILL || op_type == `GHA_OP_FINAL) begin
      in.a_stash_live = ($urandom_range(2) == 0);
    end
    in.a_stash_pulled = $urandom_range(1);
    in.a_stash_grant_e = $urandom_range(1);
    return in;
  endfunction

  // a stash target: mostly a requester of the build, sometimes one at or above N_REQ
  function automatic int random_target();
    if ((1 << `GHA_NODE_W) > N_REQ && $urandom_range(7) == 0) begin
      return $urandom_range((1 << `GHA_NODE_W) - 1, N_REQ);
    end
    return $urandom_range(N_REQ - 1);
  endfunction

  // every 4-bit code, and the first and last of the illegal codes of the fifth bit
  function automatic int opcode_of(int index);
    if (index == 16) return 'h10;
    if (index == 17) return 'h1F;
    return index;
  endfunction
  localparam OPCODES = 18;

  // a line with no entry: way, victim and wildcard situations
  function automatic void set_miss(inout dec_in_t in, input int kind);
    in.hit = 1'b0;
    in.no_good_way = 1'b0;
    in.presence = $urandom;
    in.owner_valid = $urandom_range(1);
    in.owner = $urandom_range(N_REQ - 1);
    in.way_valid = 1'b1;
    in.way_free = 1'b0;
    in.victim_busy = 1'b0;
    in.victim_presence = $urandom;
    in.victim_owner_valid = 1'b0;
    in.victim_owner = $urandom_range(N_REQ - 1);
    case (kind)
      0: in.way_free = 1'b1;
      1: begin
        // victim with an owner and sharers
        in.victim_owner_valid = 1'b1;
        in.victim_presence[in.victim_owner] = 1'b1;
      end
      2: in.victim_presence[0] = 1'b1;
      3: in.victim_busy = 1'b1;
      4: in.way_valid = 1'b0;
      5: begin
        in.uncorrectable = 1'b1;
        in.way_free = 1'b1;
      end
      6: begin
        in.uncorrectable = 1'b1;
        in.way_valid = 1'b0;
      end
      7: begin
        // every way a wildcard
        in.uncorrectable = 1'b1;
        in.no_good_way = 1'b1;
        in.way_valid = 1'b0;
      end
      default: begin
        // victim held only by offline requesters
        in.victim_presence = ~in.online;
      end
    endcase
  endfunction

  // a valid entry with a given presence and owner (owner < 0: none)
  function automatic void set_hit(inout dec_in_t in, input mask_t presence, input int owner);
    in.hit = 1'b1;
    in.presence = presence;
    in.owner_valid = (owner >= 0);
    in.owner = (owner >= 0) ? owner : $urandom_range(N_REQ - 1);
    in.uncorrectable = 1'b0;
    in.no_good_way = 1'b0;
    in.way_valid = $urandom_range(1);
    in.way_free = $urandom_range(1);
    in.victim_presence = $urandom;
    in.victim_busy = $urandom_range(1);
  endfunction

  // directory states of the small build: every presence vector with every legal owner, then
  // the miss situations
  function automatic int dir_states();
    int n = MISS_KINDS;
    for (int p = 1; p < (1 << N_REQ); p++) n += 1 + $countones(p);
    return n;
  endfunction

  function automatic void set_dir(inout dec_in_t in, input int index);
    int i = index;
    if (i < MISS_KINDS) begin
      set_miss(in, i);
      return;
    end
    i -= MISS_KINDS;
    for (int p = 1; p < (1 << N_REQ); p++) begin
      if (i == 0) begin
        set_hit(in, p, -1);
        return;
      end
      i--;
      for (int r = 0; r < N_REQ; r++) begin
        if (p[r]) begin
          if (i == 0) begin
            set_hit(in, p, r);
            return;
          end
          i--;
        end
      end
    end
  endfunction

  function automatic mask_t online_variant(int variant, int req);
    mask_t m = '1;
    if (variant == 1) m[(req + 1) % N_REQ] = 1'b0;
    return m;
  endfunction

  // random entry for the large build
  function automatic void random_dir(inout dec_in_t in);
    int pick = $urandom_range(99);
    if (pick < 30) begin
      set_miss(in, $urandom_range(MISS_KINDS - 1));
    end else begin
      mask_t p;
      int density = $urandom_range(3);
      for (int r = 0; r < N_REQ; r++) p[r] = ($urandom_range(7) < density * 2);
      if (p == '0) p[$urandom_range(N_REQ - 1)] = 1'b1;
      if ($urandom_range(1)) begin
        int o;
        do o = $urandom_range(N_REQ - 1); while (!p[o]);
        set_hit(in, p, o);
      end else begin
        set_hit(in, p, -1);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------------------------

  task automatic exhaustive_decide(input int op_type);
    int aux_max = (op_type == `GHA_OP_RETRY) ? 8 : 2;
    for (int opcode = 0; opcode < OPCODES; opcode++)
    for (int req = 0; req < N_REQ; req++)
    for (int d = 0; d < dir_states(); d++)
    for (int variant = 0; variant < 2; variant++)
    for (int force_bcast = 0; force_bcast < 2; force_bcast++)
    for (int aux = 0; aux < aux_max; aux++) begin
      dec_in_t in = base(op_type);
      in.a_opcode = opcode_of(opcode);
      in.a_src = req;
      in.online = online_variant(variant, req);
      set_dir(in, d);
      in.force_bcast = force_bcast;
      in.rc_avail = aux[0];
      in.a_rd_issued = aux[1];
      in.a_wildcard_done = aux[2];
      run(in);
    end
  endtask

  task automatic exhaustive_final();
    for (int opcode = 0; opcode < OPCODES; opcode++)
    for (int req = 0; req < N_REQ; req++)
    for (int d = MISS_KINDS; d < dir_states(); d++)
    for (int variant = 0; variant < 2; variant++)
    for (int aux = 0; aux < 4; aux++) begin
      dec_in_t in = base(`GHA_OP_FINAL);
      in.a_opcode = opcode_of(opcode);
      in.a_src = req;
      in.online = online_variant(variant, req);
      set_dir(in, d);
      in.a_from_buf = aux[0];
      in.a_pass_dirty = aux[1];
      run(in);
    end
  endtask

  task automatic exhaustive_recall();
    for (int op_type = 0; op_type < 3; op_type++)
    for (int d = 0; d < dir_states(); d++)
    for (int variant = 0; variant < 2; variant++)
    for (int force_bcast = 0; force_bcast < 2; force_bcast++)
    for (int aux = 0; aux < 2; aux++) begin
      dec_in_t in = base(op_type == 0 ? `GHA_OP_RECALL : `GHA_OP_WAKE);
      in.a_recall = 1'b1;
      in.a_src = $urandom_range(N_REQ - 1);
      in.online = online_variant(variant, in.a_src);
      set_dir(in, d);
      in.force_bcast = force_bcast;
      if (aux == 0) in.a_way = in.hit_way;
      run(in);
    end
  endtask

  task automatic handoffs(input int rounds, input bit exhaustive_states);
    int states = exhaustive_states ? dir_states() : 1;
    for (int round = 0; round < rounds; round++)
    for (int opcode_a = 0; opcode_a < 16; opcode_a++)
    for (int opcode_b = 0; opcode_b < OPCODES; opcode_b++)
    for (int d = 0; d < states; d++) begin
      dec_in_t in = base(`GHA_OP_HANDOFF);
      in.a_opcode = opcode_a;
      in.b_opcode = opcode_of(opcode_b);
      in.a_src = $urandom_range(N_REQ - 1);
      in.b_src = $urandom_range(N_REQ - 1);
      in.online = online_variant($urandom_range(3) == 0, in.a_src);
      if (exhaustive_states) set_dir(in, d);
      else random_dir(in);
      in.a_from_buf = $urandom_range(1);
      in.a_pass_dirty = $urandom_range(1);
      in.b_recall = ($urandom_range(7) == 0);
      if (in.b_recall && $urandom_range(1)) in.b_way = in.hit_way;
      in.b_rd_issued = ($urandom_range(7) == 0);
      in.b_wildcard_done = $urandom_range(1);
      in.force_bcast = $urandom_range(1);
      in.rc_avail = $urandom_range(1);
      run(in);
    end
  endtask

  task automatic fills();
    for (int req = 0; req < N_REQ; req++)
    for (int round = 0; round < 8; round++) begin
      dec_in_t in = base(`GHA_OP_FILL);
      in.a_src = req;
      set_miss(in, $urandom_range(MISS_KINDS - 1));
      run(in);
    end
  endtask

  task automatic random_vectors(input int count);
    int types[7] = '{`GHA_OP_NEW, `GHA_OP_WAKE, `GHA_OP_RETRY, `GHA_OP_HANDOFF, `GHA_OP_FINAL,
                     `GHA_OP_RECALL, `GHA_OP_FILL};
    for (int n = 0; n < count; n++) begin
      dec_in_t in = base(types[$urandom_range(6)]);
      in.a_opcode = ($urandom_range(7) == 0) ? $urandom_range(31) : $urandom_range(8);
      in.b_opcode = ($urandom_range(7) == 0) ? $urandom_range(31) : $urandom_range(8);
      in.a_src = $urandom_range(N_REQ - 1);
      in.b_src = $urandom_range(N_REQ - 1);
      in.online = ($urandom_range(3) == 0) ? mask_t'($urandom) | bit_of_tb(in.a_src) : '1;
      random_dir(in);
      in.a_recall = (in.op_type == `GHA_OP_RECALL) || ($urandom_range(15) == 0);
      if (in.a_recall && $urandom_range(1)) in.a_way = in.hit_way;
      in.a_from_buf = $urandom_range(1);
      in.a_pass_dirty = $urandom_range(1);
      in.a_rd_issued = $urandom_range(1);
      in.a_wildcard_done = $urandom_range(1);
      in.b_recall = ($urandom_range(15) == 0);
      in.b_wildcard_done = $urandom_range(1);
      in.force_bcast = ($urandom_range(3) == 0);
      in.rc_avail = $urandom_range(1);
      if ($urandom_range(31) == 0) in.valid = 1'b0;
      run(in);
    end
  endtask

  // Atomic rows against literal expectations, besides the model
  task automatic expect_bit(input string name, input logic got, input logic want);
    if (got !== want) begin
      errors++;
      $error("atomic row: %s is %0b, expected %0b", name, got, want);
    end
  endtask

  task automatic atomic_rows();
    dec_in_t in;
    mask_t sharers;
    int req = 1;

    // no entry: memory read and DBIDResp only
    in = base(`GHA_OP_NEW);
    in.a_opcode = `GHA_REQ_ATOMIC_LOAD;
    in.a_src = req;
    set_miss(in, 0);
    run(in);
    expect_bit("no entry: ar_valid", ar_valid, 1'b1);
    expect_bit("no entry: DBIDResp", egr1_valid && egr1_kind == `GHA_EGR_DBID, 1'b1);
    expect_bit("no entry: sj_valid", sj_valid, 1'b0);
    expect_bit("no entry: wr_en", wr_en, 1'b0);
    expect_bit("no entry: rc_alloc", rc_alloc, 1'b0);
    expect_bit("no entry: upd_compdata", upd_compdata, 1'b1);
    expect_bit("no entry: upd_ack_pend", upd_ack_pend, 1'b0);

    // sharers, the requester among them: SnpInv to each with answers home
    in = base(`GHA_OP_NEW);
    in.a_opcode = `GHA_REQ_ATOMIC_STORE;
    in.a_src = req;
    sharers = bit_of_tb(0) | bit_of_tb(req);
    set_hit(in, sharers, -1);
    run(in);
    expect_bit("sharers: inv mask", sj_valid && sj_inv_mask == sharers, 1'b1);
    expect_bit("sharers: SnpInv", sj_inv_opcode == `GHA_SNP_INV, 1'b1);
    expect_bit("sharers: acks home", sj_ack_to_req, 1'b0);
    expect_bit("sharers: home count", sj_home_cnt == 5'd2, 1'b1);
    expect_bit("sharers: final write later", upd_final_pend, 1'b1);
    expect_bit("sharers: Comp deferred", upd_comp_deferred, 1'b1);
    expect_bit("sharers: wr_en", wr_en, 1'b0);
    expect_bit("sharers: ar_valid", ar_valid, 1'b1);

    // owner is the requester, woken behind a chain: no second DBIDResp
    in = base(`GHA_OP_WAKE);
    in.a_opcode = `GHA_REQ_ATOMIC_SWAP;
    in.a_src = req;
    set_hit(in, bit_of_tb(0) | bit_of_tb(req), req);
    run(in);
    expect_bit("owner R: SnpCleanInv to R", sj_fwd_valid && sj_fwd_tgt == REQ_W'(req) &&
               sj_fwd_opcode == `GHA_SNP_CLEAN_INV, 1'b1);
    expect_bit("owner R: SnpInv to the other", sj_inv_mask == bit_of_tb(0), 1'b1);
    expect_bit("owner R: no error", egr1_valid, 1'b0);
    expect_bit("owner R: no wrdata wait", upd_wrdata_pend, 1'b0);
    expect_bit("owner R: ar_valid", ar_valid, 1'b1);

    // wildcard: every online requester cleaned, no retry
    in = base(`GHA_OP_NEW);
    in.a_opcode = `GHA_REQ_ATOMIC_COMPARE;
    in.a_src = req;
    set_miss(in, 6);
    run(in);
    expect_bit("wildcard: mask", sj_valid && sj_inv_mask == in.online &&
               sj_inv_opcode == `GHA_SNP_CLEAN_INV, 1'b1);
    expect_bit("wildcard: no retry", upd_retry_pend || upd_wildcard, 1'b0);
    expect_bit("wildcard: ar_valid", ar_valid, 1'b1);
    expect_bit("wildcard: DBIDResp", egr1_valid && egr1_kind == `GHA_EGR_DBID, 1'b1);

    // malformed: Comp with PROTOCOL and nothing else
    in = base(`GHA_OP_NEW);
    in.a_opcode = `GHA_REQ_ATOMIC_LOAD;
    in.a_src = req;
    in.a_malformed = 1'b1;
    set_hit(in, bit_of_tb(0), 0);
    run(in);
    expect_bit("malformed: Comp PROTOCOL", egr1_valid && egr1_kind == `GHA_EGR_COMP &&
               egr1_err == `GHA_ERR_PROTOCOL, 1'b1);
    expect_bit("malformed: no snoop, read or write", sj_valid || ar_valid || wr_en, 1'b0);
    expect_bit("malformed: done now", upd_done_now, 1'b1);
    expect_bit("malformed: logged", err_valid && err_class == `GHA_ERRC_ATOMIC_MALFORMED, 1'b1);

    // the FINAL op of an atomic frees the entry
    in = base(`GHA_OP_FINAL);
    in.a_opcode = `GHA_REQ_ATOMIC_LOAD;
    in.a_src = req;
    set_hit(in, bit_of_tb(0), -1);
    run(in);
    expect_bit("final: entry freed", wr_en && !wr_valid, 1'b1);
  endtask

  // malformed atomics of every kind on every directory state
  task automatic atomic_malformed(input int rounds);
    for (int round = 0; round < rounds; round++)
    for (int opcode = `GHA_REQ_ATOMIC_STORE; opcode <= `GHA_REQ_ATOMIC_COMPARE; opcode++) begin
      dec_in_t in = base(`GHA_OP_NEW);
      in.a_opcode = opcode;
      in.a_src = $urandom_range(N_REQ - 1);
      in.a_malformed = 1'b1;
      in.a_rd_issued = $urandom_range(1);
      random_dir(in);
      in.force_bcast = $urandom_range(1);
      run(in);
    end
  endtask

  // Stash rows against literal expectations, besides the model
  task automatic expect_stash(input string name, input logic got, input logic want);
    if (got !== want) begin
      errors++;
      $error("stash row: %s is %0b, expected %0b", name, got, want);
    end
  endtask

  // a StashOnce whose stash is dropped: Comp with state I and err OK at the decision, and nothing
  // else
  task automatic expect_stash_once_comp(input string name);
    expect_stash({name, ": Comp"}, egr1_valid && egr1_kind == `GHA_EGR_COMP &&
                 egr1_state == `GHA_ST_I && egr1_err == `GHA_ERR_OK && egr1_ack_cnt == 0 &&
                 !egr1_fwd, 1'b1);
    expect_stash({name, ": no snoop, read, write or recall"}, sj_valid || ar_valid || wr_en ||
                 rc_alloc, 1'b0);
    expect_stash({name, ": done now"}, upd_valid && upd_done_now && upd_rsp_now, 1'b1);
    expect_stash({name, ": dropped"}, evt_stash_drop, 1'b1);
    expect_stash({name, ": no stash snoop"}, ss_valid || upd_stash_go, 1'b0);
  endtask

  // a served stash: the stash snoop to T in the decision, the memory read and the final write
  task automatic expect_served(input string name, input int tgt, input int snp_opcode,
                               input bit after_job, input bit grant_e, input bit read);
    expect_stash({name, ": served"}, upd_valid && upd_stash_go && !evt_stash_drop, 1'b1);
    expect_stash({name, ": stash snoop"}, ss_valid && ss_tgt == REQ_W'(tgt) &&
                 ss_opcode == snp_opcode && ss_trk == upd_trk, 1'b1);
    expect_stash({name, ": after the job"}, ss_after_job, after_job);
    expect_stash({name, ": grant E"}, upd_stash_grant_e, grant_e);
    expect_stash({name, ": memory read"}, ar_valid && upd_rd_issued, read);
    expect_stash({name, ": final write pending"}, upd_final_pend && !upd_done_now, 1'b1);
  endtask

  task automatic expect_comp_only(input string name);
    expect_stash({name, ": Comp"}, egr1_valid && egr1_kind == `GHA_EGR_COMP &&
                 egr1_state == `GHA_ST_I && egr1_err == `GHA_ERR_OK && egr1_ack_cnt == 0, 1'b1);
  endtask

  task automatic stash_once_row(input string name, input int opcode, input int req,
                                input int tgt, input mask_t presence, input int owner,
                                input int miss_kind, input bit refused);
    dec_in_t in = base(`GHA_OP_NEW);
    in.a_opcode = opcode;
    in.a_src = req;
    in.a_stash_tgt = tgt;
    in.exiting = '0;
    in.stash_en = 1'b1;
    if (presence == '0) set_miss(in, miss_kind);
    else set_hit(in, presence, owner);
    run(in);
    expect_stash_once_comp(name);
    expect_stash({name, ": refused"}, dut.table_stash_refused, refused);
  endtask

  task automatic expect_wild(input string name, input logic got, input logic want);
    if (got !== want) begin
      errors++;
      $error("no good way: %s is %0b, expected %0b", name, got, want);
    end
  endtask

  // Every way of the set is a wildcard. After its broadcast a request that would take a way is
  // served without an entry, and a stash that it carries is dropped.
  task automatic no_good_way_rows();
    dec_in_t in;
    int req = 1;
    int tgt = 2;
    int opcodes[3] = '{`GHA_REQ_READ_SHARED, `GHA_REQ_READ_UNIQUE, `GHA_REQ_UPGRADE};

    foreach (opcodes[i]) begin
      string name = $sformatf("opcode %0d", opcodes[i]);
      in = base(`GHA_OP_NEW);
      in.a_opcode = opcodes[i];
      in.a_src = req;
      in.a_stash = 1'b0;
      in.a_rd_issued = 1'b0;
      set_miss(in, 7);
      run(in);
      expect_wild({name, ": broadcast first"}, upd_wildcard && sj_valid && sj_inv_mask == in.online &&
                  sj_inv_opcode == `GHA_SNP_CLEAN_INV, 1'b1);
      in.op_type = `GHA_OP_RETRY;
      in.a_wildcard_done = 1'b1;
      in.set_retry_wait = $urandom_range(1);
      in.rc_avail = $urandom_range(1);
      run(in);
      expect_wild({name, ": AR"}, ar_valid, 1'b1);
      expect_wild({name, ": CompData E"}, upd_compdata && upd_dat_state == `GHA_ST_E &&
                  upd_ack_cnt == 0 && upd_ack_pend, 1'b1);
      expect_wild({name, ": no retry, recall or way"}, upd_retry_pend || upd_fill_pend ||
                  rc_alloc || upd_way_valid, 1'b0);
      expect_wild({name, ": no entry written"}, wr_en, 1'b0);
      expect_wild({name, ": no snoop"}, sj_valid, 1'b0);
    end

    // writes with a stash: the stash is dropped at the retry that serves the write
    for (int full = 0; full < 2; full++) begin
      string name = full ? "WriteUniqueFull with a stash" : "WriteUniquePtl with a stash";
      in = base(`GHA_OP_NEW);
      in.a_opcode = full ? `GHA_REQ_WRITE_UNIQUE_FULL : `GHA_REQ_WRITE_UNIQUE_PTL;
      in.a_src = req;
      in.a_stash = 1'b1;
      in.a_stash_tgt = tgt;
      in.a_stash_live = 1'b0;
      in.exiting = '0;
      in.stash_en = 1'b1;
      set_miss(in, 7);
      run(in);
      expect_wild({name, ": broadcast first"}, upd_wildcard && sj_valid, 1'b1);
      expect_wild({name, ": not dropped yet"}, evt_stash_drop, 1'b0);
      in.op_type = `GHA_OP_RETRY;
      in.a_wildcard_done = 1'b1;
      run(in);
      expect_wild({name, ": DBIDResp"}, egr1_valid && egr1_kind == `GHA_EGR_DBID, 1'b1);
      expect_wild({name, ": dropped"}, evt_stash_drop, 1'b1);
      expect_wild({name, ": no stash snoop"}, ss_valid || upd_stash_go, 1'b0);
      expect_wild({name, ": no retry, recall or entry"}, upd_retry_pend || upd_fill_pend ||
                  rc_alloc || wr_en, 1'b0);
      expect_wild({name, ": read only for the partial write"}, ar_valid, 1'b0);
    end

    // a live stash whose set lost its last good way while it waited for one
    in = base(`GHA_OP_RETRY);
    in.a_opcode = `GHA_REQ_WRITE_UNIQUE_FULL;
    in.a_src = req;
    in.a_stash = 1'b1;
    in.a_stash_tgt = tgt;
    in.a_stash_live = 1'b1;
    in.a_wildcard_done = 1'b1;
    set_miss(in, 7);
    run(in);
    expect_wild("live stash: no retry, recall or entry", upd_retry_pend || upd_fill_pend ||
                rc_alloc || wr_en, 1'b0);
    expect_wild("live stash: final write kept", upd_final_pend, 1'b1);
  endtask

  task automatic stash_rows();
    dec_in_t in;
    int req = 1;
    int tgt = 2;
    mask_t others = bit_of_tb(0) | bit_of_tb(3);

    // StashOnceShared, no entry: Comp, AR, SnpStashShared, new entry {T} in a free way, grant E
    in = base(`GHA_OP_NEW);
    in.a_opcode = `GHA_REQ_STASH_ONCE_SHARED;
    in.a_src = req;
    in.a_stash_tgt = tgt;
    in.exiting = '0;
    in.stash_en = 1'b1;
    in.set_retry_wait = 1'b0;
    set_miss(in, 0);
    run(in);
    expect_comp_only("StashOnceShared, no entry");
    expect_served("StashOnceShared, no entry", tgt, `GHA_SNP_STASH_SHARED, 1'b0, 1'b1, 1'b1);
    expect_stash("StashOnceShared, no entry: T's new entry", wr_en && wr_valid &&
                 wr_way == in.way[WAY_W-1:0] && wr_presence == bit_of_tb(tgt) && wr_owner_valid &&
                 wr_owner == REQ_W'(tgt) && upd_way_valid && upd_way == in.way[WAY_W-1:0], 1'b1);
    expect_stash("StashOnceShared, no entry: no snoop job", sj_valid, 1'b0);

    // StashOnceShared beside sharers: T's bit added, grant S
    in.line = {$urandom, $urandom};
    set_hit(in, others, -1);
    run(in);
    expect_comp_only("StashOnceShared, sharers");
    expect_served("StashOnceShared, sharers", tgt, `GHA_SNP_STASH_SHARED, 1'b0, 1'b0, 1'b1);
    expect_stash("StashOnceShared, sharers: T's bit added", wr_en && wr_way == in.hit_way[WAY_W-1:0]
                 && wr_presence == (others | bit_of_tb(tgt)) && !wr_owner_valid, 1'b1);

    // StashOnceUnique beside sharers, the requester among them: SnpInv to each, answers home
    in.a_opcode = `GHA_REQ_STASH_ONCE_UNIQUE;
    in.force_bcast = 1'b0;
    set_hit(in, others | bit_of_tb(req), -1);
    run(in);
    expect_comp_only("StashOnceUnique, sharers");
    expect_served("StashOnceUnique, sharers", tgt, `GHA_SNP_STASH_UNIQUE, 1'b0, 1'b1, 1'b1);
    expect_stash("StashOnceUnique, sharers: SnpInv to P", sj_valid && !sj_fwd_valid &&
                 sj_inv_mask == (others | bit_of_tb(req)) && sj_inv_opcode == `GHA_SNP_INV &&
                 !sj_ack_to_req && sj_home_cnt == 3 && upd_snp_pend, 1'b1);
    // under the forced broadcast the SnpInv reaches T, so the stash snoop waits for its answer
    in.force_bcast = 1'b1;
    run(in);
    expect_served("StashOnceUnique, forced broadcast", tgt, `GHA_SNP_STASH_UNIQUE, 1'b1, 1'b1,
                  1'b1);
    expect_stash("StashOnceUnique, forced broadcast: SnpInv to every online requester",
                 sj_valid && sj_inv_mask == in.online, 1'b1);
    in.force_bcast = 1'b0;

    // StashOnceUnique, no entry, full set: a victim recall for T's way, the stash snoop still
    // leaves now
    in = base(`GHA_OP_NEW);
    in.a_opcode = `GHA_REQ_STASH_ONCE_UNIQUE;
    in.a_src = req;
    in.a_stash_tgt = tgt;
    in.exiting = '0;
    in.stash_en = 1'b1;
    in.set_retry_wait = 1'b0;
    in.force_bcast = 1'b0;
    in.rc_avail = 1'b1;
    set_miss(in, 1);
    run(in);
    expect_served("StashOnceUnique, victim", tgt, `GHA_SNP_STASH_UNIQUE, 1'b0, 1'b1, 1'b1);
    expect_stash("StashOnceUnique, victim: recall", rc_alloc && rc_miss_trk == upd_trk &&
                 rc_way == in.way[WAY_W-1:0] && upd_fill_pend && !upd_retry_pend && rc_snp_sent &&
                 sj_trk == in.rc_trk[TRK_W-1:0] && !wr_en, 1'b1);
    // no recall tracker: the way is retried
    in.rc_avail = 1'b0;
    run(in);
    expect_served("StashOnceUnique, no recall tracker", tgt, `GHA_SNP_STASH_UNIQUE, 1'b0, 1'b1,
                  1'b1);
    expect_stash("StashOnceUnique, no recall tracker: retry", upd_retry_pend && !rc_alloc &&
                 !wr_en && !sj_valid, 1'b1);

    // the retry of that live stash takes T's free way and sends nothing else
    in.op_type = `GHA_OP_RETRY;
    in.a_stash_live = 1'b1;
    in.a_rd_issued = 1'b1;
    set_miss(in, 0);
    run(in);
    expect_stash("live retry: T's entry", wr_en && wr_presence == bit_of_tb(tgt) &&
                 wr_owner_valid && wr_owner == REQ_W'(tgt) && wr_way == in.way[WAY_W-1:0], 1'b1);
    expect_stash("live retry: nothing sent", egr1_valid || sj_valid || ar_valid || ss_valid ||
                 upd_stash_go || evt_stash_drop, 1'b0);
    expect_stash("live retry: waits for its final write", upd_final_pend && !upd_retry_pend &&
                 !upd_ack_pend && !upd_wrdata_pend && !upd_compdata && !upd_comp_deferred, 1'b1);
    // and a live retry that finds no way yet waits again
    set_miss(in, 4);
    run(in);
    expect_stash("live retry again", upd_retry_pend && !wr_en && !egr1_valid && !ss_valid, 1'b1);

    // the fill of a live stash writes T's entry, not the requester's
    in = base(`GHA_OP_FILL);
    in.a_opcode = `GHA_REQ_STASH_ONCE_UNIQUE;
    in.a_src = req;
    in.a_stash = 1'b1;
    in.a_stash_tgt = tgt;
    in.a_stash_live = 1'b1;
    set_miss(in, 1);
    run(in);
    expect_stash("live fill: T's entry", wr_en && wr_way == in.a_way[WAY_W-1:0] && wr_valid &&
                 wr_presence == bit_of_tb(tgt) && wr_owner_valid && wr_owner == REQ_W'(tgt) &&
                 fill_done_valid, 1'b1);

    // final writes of a live stash
    in = base(`GHA_OP_FINAL);
    in.a_opcode = `GHA_REQ_STASH_ONCE_SHARED;
    in.a_src = req;
    in.a_stash = 1'b1;
    in.a_stash_tgt = tgt;
    in.a_stash_live = 1'b1;
    set_hit(in, others | bit_of_tb(tgt), -1);
    in.a_stash_pulled = 1'b1;
    in.a_stash_grant_e = 1'b0;
    run(in);
    expect_stash("final, pull S: entry as read", wr_en && wr_valid &&
                 wr_presence == (others | bit_of_tb(tgt)) && !wr_owner_valid, 1'b1);
    in.a_stash_pulled = 1'b0;
    run(in);
    expect_stash("final, StashOnceShared declined: sharers without T", wr_en && wr_valid &&
                 wr_presence == others && !wr_owner_valid, 1'b1);
    in.a_opcode = `GHA_REQ_STASH_ONCE_UNIQUE;
    run(in);
    expect_stash("final, StashOnceUnique declined: way freed", wr_en && !wr_valid, 1'b1);
    in.a_opcode = `GHA_REQ_WRITE_UNIQUE_FULL;
    set_hit(in, bit_of_tb(tgt), tgt);
    run(in);
    expect_stash("final, write declined: way freed", wr_en && !wr_valid, 1'b1);
    in.a_stash_pulled = 1'b1;
    in.a_stash_grant_e = 1'b1;
    set_hit(in, others | bit_of_tb(tgt), -1);
    run(in);
    expect_stash("final, pull E: T alone as owner", wr_en && wr_valid &&
                 wr_presence == bit_of_tb(tgt) && wr_owner_valid && wr_owner == REQ_W'(tgt), 1'b1);

    // refusals that need the entry
    stash_once_row("StashOnce, owner", `GHA_REQ_STASH_ONCE_UNIQUE, req, tgt, others, 3, 0,
                   1'b1);
    stash_once_row("StashOnce, T's bit set", `GHA_REQ_STASH_ONCE_SHARED, req, tgt,
                   others | bit_of_tb(tgt), -1, 0, 1'b1);
    // a wildcard set: no broadcast, no retry
    stash_once_row("StashOnce, wildcard set", `GHA_REQ_STASH_ONCE_SHARED, req, tgt, '0, -1, 5,
                   1'b1);
    expect_stash("StashOnce, wildcard set: no wildcard flow", upd_wildcard || upd_retry_pend,
                 1'b0);
    // the requester's own entry as owner stays as it is
    stash_once_row("StashOnce from the owner", `GHA_REQ_STASH_ONCE_UNIQUE, req, tgt,
                   bit_of_tb(req), req, 0, 1'b1);

    // refusals by the target and the enable
    stash_once_row("target is the requester", `GHA_REQ_STASH_ONCE_SHARED, req, req, '0, -1, 0,
                   1'b1);
    in = base(`GHA_OP_NEW);
    in.a_opcode = `GHA_REQ_STASH_ONCE_SHARED;
    in.a_src = req;
    in.a_stash_tgt = tgt;
    in.online = ~bit_of_tb(tgt);
    in.exiting = '0;
    in.stash_en = 1'b1;
    set_miss(in, 0);
    run(in);
    expect_stash_once_comp("target offline");
    expect_stash("target offline: refused", dut.table_stash_refused, 1'b1);
    in.online = '1;
    in.exiting = bit_of_tb(tgt);
    run(in);
    expect_stash_once_comp("target exiting");
    expect_stash("target exiting: refused", dut.table_stash_refused, 1'b1);
    in.exiting = '0;
    in.stash_en = 1'b0;
    run(in);
    expect_stash_once_comp("STASH_CTRL.EN 0");
    expect_stash("STASH_CTRL.EN 0: refused", dut.table_stash_refused, 1'b1);
    expect_stash("STASH_CTRL.EN 0: not logged", err_valid, 1'b0);

    // A target at or above N_REQ is logged one cycle after the decision, whatever else holds.
    if ((1 << `GHA_NODE_W) > N_REQ) begin
      in = base(`GHA_OP_NEW);
      in.a_opcode = `GHA_REQ_STASH_ONCE_UNIQUE;
      in.a_src = req;
      in.a_stash_tgt = N_REQ;
      in.stash_en = 1'b0;
      set_hit(in, others, 0);
      run(in);
      expect_stash_once_comp("target at N_REQ");
      expect_stash("target at N_REQ: logged", err_valid && err_class == `GHA_ERRC_STASH_TARGET &&
                   err_src == REQ_W'(req) && err_line == in.line, 1'b1);
      in.a_opcode = `GHA_REQ_WRITE_UNIQUE_FULL;
      in.a_stash = 1'b1;
      in.a_stash_tgt = (1 << `GHA_NODE_W) - 1;
      in.line = {$urandom, $urandom};
      run(in);
      expect_stash("write at the last target: DBIDResp", egr1_valid &&
                   egr1_kind == `GHA_EGR_DBID, 1'b1);
      expect_stash("write at the last target: own snoops", sj_valid &&
                   sj_inv_mask == others && !sj_fwd_valid, 1'b1);
      expect_stash("write at the last target: logged", err_valid &&
                   err_class == `GHA_ERRC_STASH_TARGET && err_line == in.line, 1'b1);
    end

    // A partial write with a stash and no entry: its own row, the stash snoop, the memory read and
    // T's new entry.
    in = base(`GHA_OP_NEW);
    in.a_opcode = `GHA_REQ_WRITE_UNIQUE_PTL;
    in.a_src = req;
    in.a_stash = 1'b1;
    in.a_stash_tgt = tgt;
    in.exiting = '0;
    in.stash_en = 1'b1;
    in.set_retry_wait = 1'b0;
    in.force_bcast = 1'b0;
    set_miss(in, 0);
    run(in);
    expect_stash("write, no entry: DBIDResp", egr1_valid && egr1_kind == `GHA_EGR_DBID &&
                 upd_wrdata_pend && upd_comp_deferred, 1'b1);
    expect_served("write, no entry", tgt, `GHA_SNP_STASH_UNIQUE, 1'b0, 1'b1, 1'b1);
    expect_stash("write, no entry: T's new entry, no snoop job", wr_en &&
                 wr_presence == bit_of_tb(tgt) && wr_owner_valid && !sj_valid, 1'b1);
    expect_stash("write, no entry: not refused", dut.table_stash_refused, 1'b0);
    // a full write reads nothing
    in.a_opcode = `GHA_REQ_WRITE_UNIQUE_FULL;
    run(in);
    expect_served("full write, no entry", tgt, `GHA_SNP_STASH_UNIQUE, 1'b0, 1'b1, 1'b0);

    // A write whose own SnpInv reaches T sends the stash snoop after T's answer.
    in.line = {$urandom, $urandom};
    set_hit(in, others | bit_of_tb(tgt), -1);
    run(in);
    expect_served("write, T holds the line", tgt, `GHA_SNP_STASH_UNIQUE, 1'b1, 1'b1, 1'b0);
    expect_stash("write, T holds the line: own SnpInv", sj_valid &&
                 sj_inv_mask == (others | bit_of_tb(tgt)) && upd_snp_pend, 1'b1);
    set_hit(in, others, -1);
    run(in);
    expect_served("write, T not in P", tgt, `GHA_SNP_STASH_UNIQUE, 1'b0, 1'b1, 1'b0);
    expect_stash("write, T not in P: T's bit added", wr_en &&
                 wr_presence == (others | bit_of_tb(tgt)), 1'b1);
    in.force_bcast = 1'b1;
    run(in);
    expect_served("write, forced broadcast", tgt, `GHA_SNP_STASH_UNIQUE, 1'b1, 1'b1, 1'b0);
    in.force_bcast = 1'b0;

    // In a wildcard set the write's broadcast comes first, and its stash is dropped at the retry
    // that serves its own row.
    in = base(`GHA_OP_NEW);
    in.a_opcode = `GHA_REQ_WRITE_UNIQUE_FULL;
    in.a_src = req;
    in.a_stash = 1'b1;
    in.a_stash_tgt = tgt;
    in.exiting = '0;
    in.stash_en = 1'b1;
    set_miss(in, 5);
    run(in);
    expect_stash("write, wildcard: broadcast", upd_wildcard && sj_valid, 1'b1);
    expect_stash("write, wildcard: not dropped yet", evt_stash_drop, 1'b0);
    in.op_type = `GHA_OP_RETRY;
    in.a_wildcard_done = 1'b1;
    run(in);
    expect_stash("write, wildcard retry: DBIDResp", egr1_valid && egr1_kind == `GHA_EGR_DBID,
                 1'b1);
    expect_stash("write, wildcard retry: stash served, T answered the broadcast already",
                 upd_stash_go && ss_valid && !ss_after_job && !evt_stash_drop, 1'b1);

    // illegal codes of the fifth bit are answered like any illegal opcode
    in = base(`GHA_OP_NEW);
    in.a_opcode = 'h1E;
    in.a_src = req;
    set_hit(in, others, -1);
    run(in);
    expect_stash("opcode 0x1E: Comp PROTOCOL", egr1_valid && egr1_err == `GHA_ERR_PROTOCOL, 1'b1);
    expect_stash("opcode 0x1E: no stash", evt_stash_drop, 1'b0);
    expect_stash("opcode 0x1E: logged", err_valid && err_class == `GHA_ERRC_ILLEGAL_OPCODE,
                 1'b1);
  endtask

  function automatic mask_t bit_of_tb(int r);
    mask_t m = '0;
    m[r] = 1'b1;
    return m;
  endfunction

  initial begin
    dec_in_t idle;
    idle = '{default: 0};
    apply(idle);
    last_in = idle;
    #5 clk = 1'b1;
    #5 clk = 1'b0;
    #5 clk = 1'b1;
    rst_n = 1'b1;
    #5 clk = 1'b0;

`ifdef GHA_LARGE
    handoffs(2, 1'b0);
    random_vectors(RANDOM_VECTORS);
    atomic_rows();
    atomic_malformed(64);
    stash_rows();
    no_good_way_rows();
`else
    exhaustive_decide(`GHA_OP_NEW);
    exhaustive_decide(`GHA_OP_WAKE);
    exhaustive_decide(`GHA_OP_RETRY);
    exhaustive_final();
    exhaustive_recall();
    handoffs(1, 1'b1);
    fills();
    random_vectors(RANDOM_VECTORS);
    atomic_rows();
    atomic_malformed(64);
    stash_rows();
    no_good_way_rows();
`endif

    $display("tb_dec: %0d vectors, %0d snoop jobs, %0d writes, %0d recalls, %0d reads, %0d errors logged, %0d retries, %0d wildcards, %0d zero AckCnt",
             vectors, seen_snoop, seen_write, seen_recall, seen_ar, seen_error, seen_retry,
             seen_wildcard, seen_zero_ack);
    $display("tb_dec: %0d stashes dropped, %0d of them refused, %0d STASH_TARGET",
             seen_stash_drop, seen_stash_refused, seen_stash_target);
    $display("tb_dec: %0d stashes served: %0d bits added, %0d new entries, %0d recalls, %0d retries, %0d after the job, %0d with SnpInv",
             seen_stash_go, seen_stash_bit, seen_stash_new, seen_stash_recall, seen_stash_retry,
             seen_stash_after_job, seen_stash_inv);
    $display("tb_dec: live stash ops: %0d retries, %0d fills, final after pull E %0d, pull S %0d, decline %0d",
             seen_live_retry, seen_live_fill, seen_final_pull_e, seen_final_pull_s,
             seen_final_decline);
    if (seen_stash_drop == 0 || seen_stash_refused != seen_stash_drop || seen_stash_go == 0 ||
        seen_stash_bit == 0 || seen_stash_new == 0 || seen_stash_recall == 0 ||
        seen_stash_retry == 0 || seen_stash_after_job == 0 || seen_stash_inv == 0 ||
        seen_live_retry == 0 || seen_live_fill == 0 || seen_final_pull_e == 0 ||
        seen_final_pull_s == 0 || seen_final_decline == 0) begin
      errors++;
      $error("tb_dec: a stash case was not reached, or a stash was dropped without a reason");
    end
    if (errors == 0) begin
      $display("tb_dec: 1 passed, 0 failed");
    end else begin
      $error("tb_dec: 0 passed, 1 failed (%0d mismatches)", errors);
    end
    $finish;
  end

endmodule
