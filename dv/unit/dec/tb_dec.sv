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
        "type %0d trk %0d op %0d req %0d hit %0d P %b owner %0d/%0d wildcard %0d way %0d/%0d free %0d busy %0d rc_avail %0d online %b force %0d fb %0d pd %0d rd %0d wcd %0d recall %0d | b op %0d req %0d recall %0d",
        in.op_type, in.trk, in.a_opcode, in.a_src, in.hit, in.presence, in.owner_valid, in.owner,
        in.uncorrectable, in.way_valid, in.way, in.way_free, in.victim_busy, in.rc_avail, in.online,
        in.force_bcast, in.a_from_buf, in.a_pass_dirty, in.a_rd_issued, in.a_wildcard_done,
        in.a_recall, in.b_opcode, in.b_src, in.b_recall);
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

  task automatic run(input dec_in_t in);
    dec_out_t e;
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

  localparam MISS_KINDS = 8;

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
    return in;
  endfunction

  // a line with no entry: way, victim and wildcard situations
  function automatic void set_miss(inout dec_in_t in, input int kind);
    in.hit = 1'b0;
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
    for (int opcode = 0; opcode < 16; opcode++)
    for (int req = 0; req < N_REQ; req++)
    for (int d = 0; d < dir_states(); d++)
    for (int variant = 0; variant < 2; variant++)
    for (int force_bcast = 0; force_bcast < 2; force_bcast++)
    for (int aux = 0; aux < aux_max; aux++) begin
      dec_in_t in = base(op_type);
      in.a_opcode = opcode;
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
    for (int opcode = 0; opcode < 16; opcode++)
    for (int req = 0; req < N_REQ; req++)
    for (int d = MISS_KINDS; d < dir_states(); d++)
    for (int variant = 0; variant < 2; variant++)
    for (int aux = 0; aux < 4; aux++) begin
      dec_in_t in = base(`GHA_OP_FINAL);
      in.a_opcode = opcode;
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
    for (int opcode_b = 0; opcode_b < 16; opcode_b++)
    for (int d = 0; d < states; d++) begin
      dec_in_t in = base(`GHA_OP_HANDOFF);
      in.a_opcode = opcode_a;
      in.b_opcode = opcode_b;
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
      in.a_opcode = ($urandom_range(15) == 0) ? $urandom_range(15) : $urandom_range(8);
      in.b_opcode = ($urandom_range(15) == 0) ? $urandom_range(15) : $urandom_range(8);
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
`endif

    $display("tb_dec: %0d vectors, %0d snoop jobs, %0d writes, %0d recalls, %0d reads, %0d errors logged, %0d retries, %0d wildcards, %0d zero AckCnt",
             vectors, seen_snoop, seen_write, seen_recall, seen_ar, seen_error, seen_retry,
             seen_wildcard, seen_zero_ack);
    if (errors == 0) begin
      $display("tb_dec: 1 passed, 0 failed");
    end else begin
      $error("tb_dec: 0 passed, 1 failed (%0d mismatches)", errors);
    end
    $finish;
  end

endmodule
