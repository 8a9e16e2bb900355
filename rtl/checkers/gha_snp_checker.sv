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
    input logic sj_fwd_valid,
    input logic [$clog2(N_REQ)-1:0] sj_fwd_tgt,
    input logic [N_REQ-1:0] sj_inv_mask,
    input logic sj_ack_to_req,
    input logic [4:0] sj_home_cnt,

    input logic m_snp_valid,
    input logic [`GHA_NODE_W-1:0] m_snp_tgt,
    input logic m_snp_crd_rtn,
    input logic [N_REQ-1:0] online,
    input logic sweep_done,
    input logic s_rsp_valid,

    input logic send,
    input logic [`GHA_CRD_CNT_W-1:0] credit_reg,
    input logic queue_push,
    input logic queue_full,
    input logic start_read,
    input logic queue_empty,
    input logic cur_valid_reg,
    input logic rd_pending_reg,
    input logic [$clog2(N_TRK)-1:0] queue_head,
    input logic [$clog2(N_TRK)-1:0] cur_trk_reg,
    input logic [$clog2(N_TRK)-1:0] rd_trk_reg,
    input logic resp_take,
    input logic [4:0] rsp_cnt,
    input logic [N_TRK*5-1:0] expect_cnt_reg,
    input logic [3:0] rsp_crd_owed_reg,
    input logic rsp_crd_granted_reg
);

  localparam HOME_CNT_W = 5;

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
  a_engine_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(cur_valid_reg && rd_pending_reg));

  // response counting
  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) resp_take |-> rsp_cnt != '0);
  a_rsp_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) s_rsp_valid |-> rsp_crd_granted_reg);
  a_rsp_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_crd_owed_reg <= `GHA_RSP_IN_CREDITS);
  a_no_snoop_before_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sj_valid |-> sweep_done);

endmodule

bind gha_snp gha_snp_checker #(
    .N_REQ(N_REQ),
    .N_TRK(N_TRK)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sj_valid(sj_valid),
    .sj_trk(sj_trk),
    .sj_fwd_valid(sj_fwd_valid),
    .sj_fwd_tgt(sj_fwd_tgt),
    .sj_inv_mask(sj_inv_mask),
    .sj_ack_to_req(sj_ack_to_req),
    .sj_home_cnt(sj_home_cnt),
    .m_snp_valid(m_snp_valid),
    .m_snp_tgt(m_snp_tgt),
    .m_snp_crd_rtn(m_snp_crd_rtn),
    .online(online),
    .sweep_done(sweep_done),
    .s_rsp_valid(s_rsp_valid),
    .send(send),
    .credit_reg(credit_reg),
    .queue_push(queue_push),
    .queue_full(queue_full),
    .start_read(start_read),
    .queue_empty(queue_empty),
    .cur_valid_reg(cur_valid_reg),
    .rd_pending_reg(rd_pending_reg),
    .queue_head(queue_head),
    .cur_trk_reg(cur_trk_reg),
    .rd_trk_reg(rd_trk_reg),
    .resp_take(resp_take),
    .rsp_cnt(rsp_cnt),
    .expect_cnt_reg(expect_cnt_reg),
    .rsp_crd_owed_reg(rsp_crd_owed_reg),
    .rsp_crd_granted_reg(rsp_crd_granted_reg)
);
