// Assertions of the coherence decision
`include "gha_defs.vh"

module gha_dec_checker #(
    parameter N_REQ = 16,
    parameter N_TRK = 128
) (
    input logic clk,
    input logic rst_n,
    input logic s5_valid,
    input logic [`GHA_OP_TYPE_W-1:0] s5_type,
    input logic [N_REQ-1:0] online,
    input logic s5_no_good_way,

    input logic wr_en,
    input logic wr_valid,
    input logic [N_REQ-1:0] wr_presence,
    input logic wr_owner_valid,
    input logic [$clog2(N_REQ)-1:0] wr_owner,

    input logic upd_valid,
    input logic upd_snp_pend,
    input logic upd_rsp_now,
    input logic upd_done_now,
    input logic upd_fill_pend,
    input logic upd_retry_pend,
    input logic upd_way_valid,
    input logic head_done_valid,
    input logic rc_alloc,
    input logic rc_snp_sent,
    input logic rc_chain,
    input logic rc_walk,
    input logic fill_done_valid,

    input logic sj_valid,
    input logic [$clog2(N_TRK)-1:0] sj_trk,
    input logic [$clog2(N_TRK)-1:0] rc_trk,
    input logic sj_fwd_valid,
    input logic [$clog2(N_REQ)-1:0] sj_fwd_tgt,
    input logic [N_REQ-1:0] sj_inv_mask,
    input logic sj_ack_to_req,
    input logic [4:0] sj_home_cnt,

    input logic ar_valid,
    input logic egr1_valid,
    input logic [`GHA_EGR_KIND_W-1:0] egr1_kind,
    input logic [`GHA_STATE_W-1:0] egr1_state,
    input logic [`GHA_ACKCNT_W-1:0] egr1_ack_cnt,
    input logic [`GHA_ERR_W-1:0] egr1_err,
    input logic err_valid,
    input logic [`GHA_ERRC_W-1:0] err_class,

    // the request decided and its stash
    input logic dec_recall,
    input logic [`GHA_REQ_OP_W-1:0] dec_opcode,
    input logic dec_stash,
    input logic dec_stash_live,
    input logic [$clog2(N_REQ)-1:0] dec_req,
    input logic table_wr_en,
    input logic evt_stash_drop,
    input logic upd_final_pend,
    input logic upd_stash_go,
    input logic upd_stash_grant_e,
    input logic ss_valid,
    input logic [$clog2(N_REQ)-1:0] ss_tgt,
    input logic [`GHA_SNP_OP_W-1:0] ss_opcode,
    input logic ss_after_job
);

  function automatic int unsigned ones(input logic [N_REQ-1:0] mask);
    int unsigned total = 0;
    for (int i = 0; i < N_REQ; i++) total += mask[i];
    return total;
  endfunction

  wire decide_op = s5_valid && (s5_type == `GHA_OP_NEW || s5_type == `GHA_OP_WAKE ||
                                s5_type == `GHA_OP_RETRY || s5_type == `GHA_OP_RECALL ||
                                s5_type == `GHA_OP_HANDOFF);

  // nothing without an op
  a_quiet_without_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s5_valid |-> !wr_en && !upd_valid && !sj_valid && !ar_valid && !egr1_valid && !rc_alloc
          && !head_done_valid && !fill_done_valid);

  // every decision updates its tracker, and only decisions do
  a_update_with_decision :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid == decide_op);
  a_head_done_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_done_valid == (s5_valid && (s5_type == `GHA_OP_HANDOFF || s5_type == `GHA_OP_FINAL)));
  a_fill_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done_valid == (s5_valid && s5_type == `GHA_OP_FILL));

  // written entries hold their owner
  a_owner_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_en && wr_valid && wr_owner_valid) |-> wr_presence[wr_owner]);
  a_valid_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_en && wr_valid) |-> wr_presence != '0);

  // snoop jobs
  a_snoop_online :
  assert property (@(posedge clk) disable iff (!rst_n)
      sj_valid |-> ((sj_inv_mask & ~online) == '0) && (!sj_fwd_valid || online[sj_fwd_tgt]));
  a_snoop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      sj_valid |-> sj_fwd_valid || (sj_inv_mask != '0));
  a_snoop_first_not_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sj_valid && sj_fwd_valid) |-> !sj_inv_mask[sj_fwd_tgt]);
  a_home_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sj_valid |-> 32'(sj_home_cnt) == 32'(sj_fwd_valid) + (sj_ack_to_req ? 0 : ones(
      sj_inv_mask
  )));
  a_snoop_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sj_valid && sj_home_cnt != '0 && !(rc_alloc && sj_trk == rc_trk)) |-> upd_snp_pend);

  // the AckCnt of a Comp sent with invalidations counts them
  a_ack_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (egr1_valid && sj_valid && sj_ack_to_req) |-> 32'(egr1_ack_cnt) == ones(
      sj_inv_mask
  ));

  // recall start
  a_recall_needs_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rc_alloc && !rc_walk) |-> upd_valid && upd_fill_pend && upd_way_valid && !upd_retry_pend);
  a_recall_chain_no_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) (rc_alloc && rc_chain) |-> !rc_snp_sent);
  a_recall_snoop_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rc_alloc && rc_snp_sent) |-> sj_valid && sj_trk == rc_trk);

  // a set with no good way is served without taking a way or writing an entry
  a_no_good_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decide_op && s5_no_good_way) |-> !table_wr_en && !upd_retry_pend && !upd_fill_pend
          && !(rc_alloc && !rc_walk) && !upd_stash_go);

  // a message left now is not a reason to stay
  a_done_consistent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_valid && upd_done_now) |-> !upd_snp_pend && !upd_fill_pend && !upd_retry_pend);
  a_rsp_now :
  assert property (@(posedge clk) disable iff (!rst_n) (upd_valid && upd_rsp_now) |-> egr1_valid);

  // the error log follows a Comp with the protocol error
  a_error_logged :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> $past(egr1_valid));

  // A StashOnce is answered in its decision with a Comp in state I and err OK. When its stash is
  // dropped it leaves its entry and the caches alone.
  wire stash_once = (dec_opcode == `GHA_REQ_STASH_ONCE_SHARED)
      || (dec_opcode == `GHA_REQ_STASH_ONCE_UNIQUE);
  wire live_retry = upd_valid && !dec_recall && dec_stash_live;
  a_stash_once_comp :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_valid && !dec_recall && !dec_stash_live && stash_once) |-> egr1_valid &&
          (egr1_kind == `GHA_EGR_COMP) && (egr1_state == `GHA_ST_I) &&
          (egr1_err == `GHA_ERR_OK) && (egr1_ack_cnt == '0) && (evt_stash_drop != upd_stash_go));
  a_stash_once_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_valid && !dec_recall && !dec_stash_live && stash_once && evt_stash_drop) |->
          upd_done_now && !sj_valid && !ar_valid && !rc_alloc && !table_wr_en && !ss_valid);

  // A stash is served only by the decision of its request's own row, with its snoop to a target
  // that is online and not the requester, and it is never both served and dropped.
  a_stash_go_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_stash_go |-> upd_valid && !dec_recall && dec_stash && !dec_stash_live);
  a_stash_go_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(upd_stash_go && evt_stash_drop));
  a_stash_snoop_with_go :
  assert property (@(posedge clk) disable iff (!rst_n) ss_valid == upd_stash_go);
  a_stash_snoop_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_valid |-> (ss_tgt != dec_req) && online[ss_tgt]);
  a_stash_snoop_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_valid |-> ss_opcode == ((dec_opcode == `GHA_REQ_STASH_ONCE_SHARED) ?
          `GHA_SNP_STASH_SHARED : `GHA_SNP_STASH_UNIQUE));
  a_stash_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_stash_go && dec_opcode != `GHA_REQ_STASH_ONCE_SHARED) |-> upd_stash_grant_e);

  // The stash snoop waits for the job exactly when the decision's own job reaches T. A job that
  // goes to a victim recall started here is not the stash tracker's own.
  wire job_reaches_target = sj_valid && !(rc_alloc && rc_snp_sent) &&
      (sj_inv_mask[ss_tgt] || (sj_fwd_valid && sj_fwd_tgt == ss_tgt));
  a_stash_after_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_valid |-> ss_after_job == job_reaches_target);

  // T's bit is written in the decision, or its way is waited for
  a_stash_target_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_stash_go |-> (wr_en && wr_valid && wr_presence[ss_tgt]) || upd_fill_pend ||
          upd_retry_pend);

  // a live stash keeps its final write, and its retry only looks for T's way
  a_stash_final_pend :
  assert property (@(posedge clk) disable iff (!rst_n)
      (upd_stash_go || live_retry) |-> upd_final_pend && !upd_done_now);
  a_stash_retry_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_retry |-> !egr1_valid && !ar_valid && !ss_valid && !evt_stash_drop &&
          !(sj_valid && !(rc_alloc && sj_trk == rc_trk)));

  // a stash is dropped only by the decision of a request that carries one, which answers at once
  a_stash_drop_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_stash_drop |-> upd_valid && !dec_recall && dec_stash && egr1_valid);
  a_stash_target_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (err_valid && err_class == `GHA_ERRC_STASH_TARGET) |-> $past(evt_stash_drop));

endmodule

bind gha_dec gha_dec_checker #(
    .N_REQ(N_REQ),
    .N_TRK(N_TRK)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s5_valid(s5_valid),
    .s5_type(s5_type),
    .online(online),
    .s5_no_good_way(s5_no_good_way),
    .wr_en(wr_en),
    .wr_valid(wr_valid),
    .wr_presence(wr_presence),
    .wr_owner_valid(wr_owner_valid),
    .wr_owner(wr_owner),
    .upd_valid(upd_valid),
    .upd_snp_pend(upd_snp_pend),
    .upd_rsp_now(upd_rsp_now),
    .upd_done_now(upd_done_now),
    .upd_fill_pend(upd_fill_pend),
    .upd_retry_pend(upd_retry_pend),
    .upd_way_valid(upd_way_valid),
    .head_done_valid(head_done_valid),
    .rc_alloc(rc_alloc),
    .rc_snp_sent(rc_snp_sent),
    .rc_chain(rc_chain),
    .rc_walk(rc_walk),
    .fill_done_valid(fill_done_valid),
    .sj_valid(sj_valid),
    .sj_trk(sj_trk),
    .rc_trk(rc_trk),
    .sj_fwd_valid(sj_fwd_valid),
    .sj_fwd_tgt(sj_fwd_tgt),
    .sj_inv_mask(sj_inv_mask),
    .sj_ack_to_req(sj_ack_to_req),
    .sj_home_cnt(sj_home_cnt),
    .ar_valid(ar_valid),
    .egr1_valid(egr1_valid),
    .egr1_kind(egr1_kind),
    .egr1_state(egr1_state),
    .egr1_ack_cnt(egr1_ack_cnt),
    .egr1_err(egr1_err),
    .err_valid(err_valid),
    .err_class(err_class),
    .dec_recall(dec_recall),
    .dec_opcode(dec_opcode),
    .dec_stash(dec_stash),
    .dec_stash_live(dec_stash_live),
    .dec_req(dec_req),
    .table_wr_en(table_wr_en),
    .evt_stash_drop(evt_stash_drop),
    .upd_final_pend(upd_final_pend),
    .upd_stash_go(upd_stash_go),
    .upd_stash_grant_e(upd_stash_grant_e),
    .ss_valid(ss_valid),
    .ss_tgt(ss_tgt),
    .ss_opcode(ss_opcode),
    .ss_after_job(ss_after_job)
);
