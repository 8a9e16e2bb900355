// Assertions of the snoop fan-out and response gather
`include "gha_defs.vh"

module gha_snp_checker #(
    parameter N_REQ = 16,
    parameter N_TRK = 128
) (
    input logic clk,
    input logic rst_n,

    input logic sj_valid,
    input logic [$clog2(N_TRK)-1:0] sj_trk,
    input logic [`GHA_LINE_W-1:0] sj_line,
    input logic sj_fwd_valid,
    input logic [$clog2(N_REQ)-1:0] sj_fwd_tgt,
    input logic [N_REQ-1:0] sj_inv_mask,
    input logic sj_ack_to_req,
    input logic [4:0] sj_home_cnt,
    input logic ss_valid,
    input logic [$clog2(N_TRK)-1:0] ss_trk,
    input logic [`GHA_LINE_W-1:0] ss_line,
    input logic [$clog2(N_REQ)-1:0] ss_tgt,
    input logic [`GHA_SNP_OP_W-1:0] ss_opcode,
    input logic ss_after_job,

    input logic m_snp_valid,
    input logic [`GHA_SNP_OP_W-1:0] m_snp_opcode,
    input logic [`GHA_NODE_W-1:0] m_snp_tgt,
    input logic [`GHA_HTID_W-1:0] m_snp_htid,
    input logic [`GHA_ADDR_W-1:0] m_snp_addr,
    input logic [`GHA_NODE_W-1:0] m_snp_fwd_id,
    input logic [`GHA_TXN_W-1:0] m_snp_fwd_txn_id,
    input logic m_snp_ack_to_req,
    input logic m_snp_crd_rtn,
    input logic [N_REQ-1:0] online,
    input logic sweep_done,
    input logic s_rsp_valid,
    input logic [`GHA_RSP_OP_W-1:0] s_rsp_opcode,
    input logic [`GHA_NODE_W-1:0] s_rsp_src,
    input logic [`GHA_HTID_W-1:0] s_rsp_htid,
    input logic s_rsp_with_data,
    input logic [`GHA_TXN_W-1:0] s_rsp_txn_id,

    input logic resp_valid,
    input logic [N_TRK-1:0] entry_take,
    input logic err_valid,
    input logic stash_rsp_valid,
    input logic [$clog2(N_TRK)-1:0] stash_rsp_trk,
    input logic stash_rsp_pull,
    input logic [`GHA_TXN_W-1:0] stash_rsp_txn,
    input logic evt_stash_decline,

    input logic send,
    input logic [`GHA_CRD_CNT_W-1:0] credit_reg,
    input logic queue_push,
    input logic queue_full,
    input logic start_read,
    input logic queue_empty,
    input logic cur_valid_reg,
    input logic cur_fwd_valid_reg,
    input logic [N_REQ-1:0] cur_inv_mask_reg,
    input logic rd_pending_reg,
    input logic [$clog2(N_TRK)-1:0] queue_head,
    input logic [$clog2(N_TRK)-1:0] cur_trk_reg,
    input logic [$clog2(N_TRK)-1:0] rd_trk_reg,
    input logic resp_take,
    input logic [4:0] rsp_cnt,
    input logic [N_TRK*5-1:0] expect_cnt_reg,
    input logic [N_TRK-1:0] stash_ready_reg,
    input logic st_pick,
    input logic [$clog2(N_TRK)-1:0] st_pick_trk,
    input logic [3:0] rsp_crd_owed_reg,
    input logic rsp_crd_granted_reg
);

  localparam HOME_CNT_W = 5;
  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);

  function automatic int unsigned ones(input logic [N_REQ-1:0] mask);
    int unsigned total = 0;
    for (int i = 0; i < N_REQ; i++) total += mask[i];
    return total;
  endfunction

  wire [HOME_CNT_W-1:0] sj_open_cnt = expect_cnt_reg[sj_trk*HOME_CNT_W+:HOME_CNT_W];

  // snoop credits
  a_credit_positive :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> credit_reg != '0);
  a_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (credit_reg == '1 && m_snp_crd_rtn) |-> send);

  // targets
  a_never_offline :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid |-> (32'(m_snp_tgt) < N_REQ) && online[m_snp_tgt[$clog2(
      N_REQ
  )-1:0]]);
  a_job_online :
  assert property (@(posedge clk) disable iff (!rst_n)
      sj_valid |-> ((sj_inv_mask & ~online) == '0) && (!sj_fwd_valid || online[sj_fwd_tgt]));
  a_job_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sj_valid |-> sj_fwd_valid || (|sj_inv_mask));
  a_job_fwd_not_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sj_valid && sj_fwd_valid) |-> !sj_inv_mask[sj_fwd_tgt]);
  a_job_home_cnt :
  assert property (@(posedge clk) disable iff (!rst_n)
      sj_valid |-> 32'(sj_home_cnt) == 32'(sj_fwd_valid) + (sj_ack_to_req ? 0 : ones(
      sj_inv_mask
  )));

  // one open job a tracker: no answers outstanding and no flit left to send
  logic [N_TRK-1:0] queued;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      if (start_read) queued[queue_head] <= 1'b0;
      if (queue_push) queued[sj_trk] <= 1'b1;
    end
  end

  a_job_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) sj_valid |-> sj_open_cnt == '0);
  a_job_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      sj_valid |-> !queued[sj_trk] && !(cur_valid_reg && cur_trk_reg == sj_trk)
          && !(rd_pending_reg && rd_trk_reg == sj_trk));

  // queue and engine
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full);
  a_read_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n) start_read |-> !queue_empty);
  // a job read waits beside the current one only behind a last flit that a stash snoop held back
  a_engine_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cur_valid_reg && rd_pending_reg) |-> 32'(cur_fwd_valid_reg) + ones(cur_inv_mask_reg) == 1);

  // response counting
  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) resp_take |-> rsp_cnt != '0);
  a_rsp_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid |-> rsp_crd_granted_reg);
  a_rsp_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_crd_owed_reg <= `GHA_RSP_IN_CREDITS);
  a_no_snoop_before_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sj_valid |-> sweep_done);

  // stash snoop from the decision
  wire ss_is_stash_op = (ss_opcode == `GHA_SNP_STASH_UNIQUE) || (ss_opcode == `GHA_SNP_STASH_SHARED);
  wire m_snp_stash = m_snp_valid && ((m_snp_opcode == `GHA_SNP_STASH_UNIQUE)
      || (m_snp_opcode == `GHA_SNP_STASH_SHARED));
  wire [TRK_W-1:0] m_snp_trk = m_snp_htid[TRK_W-1:0];
  wire [REQ_W-1:0] m_snp_req = m_snp_tgt[REQ_W-1:0];

  a_stash_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) ss_valid |-> ss_is_stash_op);
  a_stash_online :
  assert property (@(posedge clk) disable iff (!rst_n) ss_valid |-> online[ss_tgt] && sweep_done);
  // A job beside a stash snoop is either the stash tracker's own, on the same line, or the
  // victim recall of T's new entry, on another tracker and line.
  a_stash_with_its_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ss_valid && sj_valid) |-> ((sj_trk == ss_trk) ? (sj_line == ss_line) : (sj_line != ss_line)));
  a_stash_after_job_has_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ss_valid && ss_after_job) |-> sj_valid && (sj_trk == ss_trk) && !sj_ack_to_req && (sj_home_cnt != '0));

  // A model of what each tracker still owes or expects, taken from the ports alone: job flits
  // not yet sent, answers not yet in, and the stash snoop given, sent and answered.
  logic [N_REQ-1:0] job_flit_left[N_TRK];
  logic [N_REQ-1:0] job_answer_left[N_TRK];
  logic [N_TRK-1:0] stash_given;
  logic [N_TRK-1:0] stash_given_after_job;
  logic [N_TRK-1:0] stash_awaited;
  logic [REQ_W-1:0] stash_tgt_model[N_TRK];
  logic [`GHA_SNP_OP_W-1:0] stash_op_model[N_TRK];
  logic [`GHA_LINE_W-1:0] stash_line_model[N_TRK];

  wire [TRK_W-1:0] rsp_trk = s_rsp_htid[TRK_W-1:0];
  wire rsp_trk_ok = (32'(s_rsp_htid) < N_TRK);
  wire rsp_src_ok = (32'(s_rsp_src) < N_REQ);
  wire [REQ_W-1:0] rsp_req = s_rsp_src[REQ_W-1:0];
  wire rsp_is_snp_resp = (s_rsp_opcode == `GHA_RSP_SNP_RESP);
  wire rsp_is_pull = (s_rsp_opcode == `GHA_RSP_SNP_RESP_PULL);
  wire rsp_from_tgt = s_rsp_valid && rsp_trk_ok && rsp_src_ok && stash_awaited[rsp_trk]
      && (stash_tgt_model[rsp_trk] == rsp_req);
  wire model_stash_answer = rsp_from_tgt && (rsp_is_pull || (rsp_is_snp_resp && !s_rsp_with_data));
  wire model_stash_data = rsp_from_tgt && rsp_is_snp_resp && s_rsp_with_data;
  wire model_stray_pull = s_rsp_valid && rsp_is_pull && !rsp_from_tgt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_given <= '0;
      stash_awaited <= '0;
      for (int t = 0; t < N_TRK; t++) begin
        job_flit_left[t] <= '0;
        job_answer_left[t] <= '0;
      end
    end else begin
      if (m_snp_valid && !m_snp_stash) begin
        job_flit_left[m_snp_trk][m_snp_req] <= 1'b0;
        if (!m_snp_ack_to_req) job_answer_left[m_snp_trk][m_snp_req] <= 1'b1;
      end
      if (s_rsp_valid && rsp_is_snp_resp && rsp_trk_ok && rsp_src_ok && !rsp_from_tgt) begin
        job_answer_left[rsp_trk][rsp_req] <= 1'b0;
      end
      if (sj_valid) begin
        job_flit_left[sj_trk] <= sj_inv_mask | (sj_fwd_valid ? (N_REQ'(1) << sj_fwd_tgt) : '0);
      end
      if (m_snp_stash) begin
        stash_given[m_snp_trk] <= 1'b0;
        stash_awaited[m_snp_trk] <= 1'b1;
      end
      if (model_stash_answer) stash_awaited[rsp_trk] <= 1'b0;
      if (ss_valid) stash_given[ss_trk] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ss_valid) begin
      stash_given_after_job[ss_trk] <= ss_after_job;
      stash_tgt_model[ss_trk] <= ss_tgt;
      stash_op_model[ss_trk] <= ss_opcode;
      stash_line_model[ss_trk] <= ss_line;
    end
  end

  // fields of each snoop kind
  wire snp_is_fwd = (m_snp_opcode == `GHA_SNP_FWD_SHARED) || (m_snp_opcode == `GHA_SNP_FWD_UNIQUE);
  wire snp_acks_to_req = (m_snp_opcode == `GHA_SNP_INV) && m_snp_ack_to_req;
  a_snp_ack_inv_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid && m_snp_ack_to_req |-> m_snp_opcode == `GHA_SNP_INV);
  a_snp_fwd_fields_unlisted :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_valid && !snp_is_fwd && !snp_acks_to_req |-> (m_snp_fwd_id == '0) && (m_snp_fwd_txn_id == '0));

  // one stash snoop a tracker at a time, and no new job while it waits
  a_stash_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_valid |-> !stash_given[ss_trk] && !stash_awaited[ss_trk]);
  a_stash_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_valid |-> !queued[ss_trk] && !(cur_valid_reg && cur_trk_reg == ss_trk)
          && !(rd_pending_reg && rd_trk_reg == ss_trk));
  a_stash_no_job_while_given :
  assert property (@(posedge clk) disable iff (!rst_n) sj_valid |-> !stash_given[sj_trk]);

  // the flit is the one given, to T, never while T still owes the job an answer or a flit is due to T
  a_stash_flit_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_stash |-> (32'(m_snp_htid) < N_TRK) && stash_given[m_snp_trk]
          && (m_snp_req == stash_tgt_model[m_snp_trk]) && (m_snp_opcode == stash_op_model[m_snp_trk])
          && (m_snp_addr == {stash_line_model[m_snp_trk], {`GHA_OFFSET_W{1'b0}}})
          && (m_snp_fwd_id == '0) && (m_snp_fwd_txn_id == '0) && !m_snp_ack_to_req);
  a_stash_not_before_job_to_tgt :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_snp_stash |-> !job_flit_left[m_snp_trk][m_snp_req] && !job_answer_left[m_snp_trk][m_snp_req]);
  a_stash_after_job_last_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_snp_stash && stash_given_after_job[m_snp_trk]) |->
          expect_cnt_reg[m_snp_trk*HOME_CNT_W+:HOME_CNT_W] == '0);
  a_stash_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ss_valid && !ss_after_job && (credit_reg != '0)) |=> m_snp_stash && (m_snp_trk == $past(ss_trk)));

  // A job that finds the engine idle leaves in the next cycle unless a stash snoop of its own
  // decision goes first. A stored stash snoop must wait, since the handoff budget counts on it.
  a_job_bypass_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sj_valid && !cur_valid_reg && !rd_pending_reg && queue_empty && (credit_reg != '0)
          && !(ss_valid && !ss_after_job)) |=> m_snp_valid && !m_snp_stash && (m_snp_trk == $past(sj_trk)));

  // Stored stash snoops are picked in turn, so no tracker is picked twice while another one waits.
  logic [N_TRK-1:0] picked_while_ready[N_TRK];
  logic pick_repeated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < N_TRK; t++) picked_while_ready[t] <= '0;
    end else begin
      for (int t = 0; t < N_TRK; t++) begin
        if (!stash_ready_reg[t] || (st_pick && st_pick_trk == t)) picked_while_ready[t] <= '0;
        else if (st_pick) picked_while_ready[t][st_pick_trk] <= 1'b1;
      end
    end
  end

  always_comb begin
    pick_repeated = 1'b0;
    for (int t = 0; t < N_TRK; t++) begin
      if (st_pick && stash_ready_reg[t] && st_pick_trk != t && picked_while_ready[t][st_pick_trk]) pick_repeated = 1'b1;
    end
  end

  a_stash_pick_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_repeated);
  a_stash_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) st_pick |-> stash_ready_reg[st_pick_trk]);

  // T's answer: reported apart, counted nowhere else
  a_stash_answer_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_stash_answer |=> stash_rsp_valid && (stash_rsp_trk == $past(rsp_trk))
          && (stash_rsp_pull == $past(rsp_is_pull)) && (!stash_rsp_pull || (stash_rsp_txn == $past(s_rsp_txn_id)))
          && (evt_stash_decline == !stash_rsp_pull) && !err_valid);
  a_stash_answer_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !model_stash_answer |=> !stash_rsp_valid && !evt_stash_decline);
  a_stash_answer_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_from_tgt |-> !resp_valid && (entry_take == '0) && !resp_take);
  a_stash_data_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n) model_stash_data |=> err_valid);
  a_pull_unexpected :
  assert property (@(posedge clk) disable iff (!rst_n) model_stray_pull |=> err_valid);

endmodule

bind gha_snp gha_snp_checker #(
    .N_REQ(N_REQ),
    .N_TRK(N_TRK)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sj_valid(sj_valid),
    .sj_trk(sj_trk),
    .sj_line(sj_line),
    .sj_fwd_valid(sj_fwd_valid),
    .sj_fwd_tgt(sj_fwd_tgt),
    .sj_inv_mask(sj_inv_mask),
    .sj_ack_to_req(sj_ack_to_req),
    .sj_home_cnt(sj_home_cnt),
    .ss_valid(ss_valid),
    .ss_trk(ss_trk),
    .ss_line(ss_line),
    .ss_tgt(ss_tgt),
    .ss_opcode(ss_opcode),
    .ss_after_job(ss_after_job),
    .m_snp_valid(m_snp_valid),
    .m_snp_opcode(m_snp_opcode),
    .m_snp_tgt(m_snp_tgt),
    .m_snp_htid(m_snp_htid),
    .m_snp_addr(m_snp_addr),
    .m_snp_fwd_id(m_snp_fwd_id),
    .m_snp_fwd_txn_id(m_snp_fwd_txn_id),
    .m_snp_ack_to_req(m_snp_ack_to_req),
    .m_snp_crd_rtn(m_snp_crd_rtn),
    .online(online),
    .sweep_done(sweep_done),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_opcode(s_rsp_opcode),
    .s_rsp_src(s_rsp_src),
    .s_rsp_htid(s_rsp_htid),
    .s_rsp_with_data(s_rsp_with_data),
    .s_rsp_txn_id(s_rsp_txn_id),
    .resp_valid(resp_valid),
    .entry_take(entry_take),
    .err_valid(err_valid),
    .stash_rsp_valid(stash_rsp_valid),
    .stash_rsp_trk(stash_rsp_trk),
    .stash_rsp_pull(stash_rsp_pull),
    .stash_rsp_txn(stash_rsp_txn),
    .evt_stash_decline(evt_stash_decline),
    .send(send),
    .credit_reg(credit_reg),
    .queue_push(queue_push),
    .queue_full(queue_full),
    .start_read(start_read),
    .queue_empty(queue_empty),
    .cur_valid_reg(cur_valid_reg),
    .cur_fwd_valid_reg(cur_fwd_valid_reg),
    .cur_inv_mask_reg(cur_inv_mask_reg),
    .rd_pending_reg(rd_pending_reg),
    .queue_head(queue_head),
    .cur_trk_reg(cur_trk_reg),
    .rd_trk_reg(rd_trk_reg),
    .resp_take(resp_take),
    .rsp_cnt(rsp_cnt),
    .expect_cnt_reg(expect_cnt_reg),
    .stash_ready_reg(stash_ready_reg),
    .st_pick(st_pick),
    .st_pick_trk(st_pick_trk),
    .rsp_crd_owed_reg(rsp_crd_owed_reg),
    .rsp_crd_granted_reg(rsp_crd_granted_reg)
);
