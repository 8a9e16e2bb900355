// Bound assertions for the response and completion egress
`include "gha_defs.vh"

module gha_egr_checker #(
    parameter N_REQ = 16,
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,
    input wire egr1_valid,
    input wire egr2_valid,
    input wire egr2_ready,
    input wire [`GHA_EGR_KIND_W-1:0] egr2_kind,
    input wire [$clog2(N_TRK)-1:0] egr2_trk,
    input wire [$clog2(N_REQ)-1:0] egr2_tgt,
    input wire [`GHA_TXN_W-1:0] egr2_txn_id,
    input wire [`GHA_STATE_W-1:0] egr2_state,
    input wire [`GHA_ACKCNT_W-1:0] egr2_ack_cnt,
    input wire [`GHA_ERR_W-1:0] egr2_err,
    input wire egr2_single,
    input wire egr2_beat,
    input wire egr2_stash,
    input wire m_rsp_valid,
    input wire m_rsp_crd_rtn,
    input wire m_dat_valid,
    input wire m_dat_beat,
    input wire m_dat_single_reg,
    input wire [`GHA_HTID_W-1:0] m_dat_htid,
    input wire m_dat_poison,
    input wire [`GHA_ERR_W-1:0] m_dat_err,
    input wire m_dat_crd_rtn,
    input wire rda_valid,
    input wire rda_ready,
    input wire [$clog2(N_TRK)-1:0] rda_trk,
    input wire rda_beat,
    input wire rda_data_valid,
    input wire rda_poison,
    input wire rda_poison_any,
    input wire pend_stash_reg,
    input wire [`GHA_ERR_W-1:0] pend_err_reg,
    input wire [`GHA_CRD_CNT_W-1:0] rsp_credit_reg,
    input wire [`GHA_CRD_CNT_W-1:0] dat_credit_reg,
    input wire rsp_send,
    input wire read_accept,
    input wire pend_valid_reg,
    input wire immediate_full,
    input wire deferred_rsp_full,
    input wire deferred_rsp_push,
    input wire data_job_full,
    input wire data_job_push
);

  localparam [`GHA_CRD_CNT_W-1:0] CREDIT_MAX = {`GHA_CRD_CNT_W{1'b1}};

  // credits counted from the ports alone
  integer rsp_credits;
  integer dat_credits;
  reg expect_second;
  reg [`GHA_HTID_W-1:0] expect_htid;

  // stash flag and slot poison of the beat on the port, and of the first beat of a pair
  reg beat_stash;
  reg beat_poison_any;
  reg beat_job_data;
  reg first_stash;
  reg first_poison;
  reg [`GHA_ERR_W-1:0] first_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_credits <= 0;
      dat_credits <= 0;
      expect_second <= 1'b0;
      expect_htid <= {`GHA_HTID_W{1'b0}};
      beat_stash <= 1'b0;
      beat_poison_any <= 1'b0;
      beat_job_data <= 1'b0;
      first_stash <= 1'b0;
      first_poison <= 1'b0;
      first_err <= `GHA_ERR_OK;
    end else begin
      rsp_credits <= rsp_credits + (m_rsp_crd_rtn ? 1 : 0) - (m_rsp_valid ? 1 : 0);
      dat_credits <= dat_credits + (m_dat_crd_rtn ? 1 : 0) - (m_dat_valid ? 1 : 0);
      if (pend_valid_reg && rda_data_valid) begin
        beat_stash <= pend_stash_reg;
        beat_poison_any <= rda_poison_any;
        beat_job_data <= (pend_err_reg == `GHA_ERR_DATA);
      end
      if (m_dat_valid) begin
        expect_second <= !m_dat_beat && !m_dat_single_reg;
        expect_htid <= m_dat_htid;
        first_stash <= beat_stash;
        first_poison <= m_dat_poison;
        first_err <= m_dat_err;
      end
    end
  end

  rsp_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> rsp_credits > 0);

  dat_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) m_dat_valid |-> dat_credits > 0);

  rsp_counter_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_send |-> rsp_credit_reg != 0);

  dat_counter_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) read_accept |-> dat_credit_reg != 0);

  rsp_counter_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_rsp_crd_rtn && !rsp_send && rsp_credit_reg == CREDIT_MAX));

  dat_counter_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_dat_crd_rtn && !read_accept && dat_credit_reg == CREDIT_MAX));

  // a single-beat CompData may carry either beat
  beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_valid |-> (expect_second ? (m_dat_beat && m_dat_htid == expect_htid) :
      (!m_dat_beat || m_dat_single_reg)));

  single_beat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) m_dat_valid && m_dat_single_reg |-> !expect_second);

  immediate_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(egr1_valid && immediate_full));

  deferred_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(deferred_rsp_push && deferred_rsp_full) && !(data_job_push && data_job_full));

  egr2_held :
  assert property (@(posedge clk) disable iff (!rst_n) egr2_valid && !egr2_ready |=>
      egr2_valid && $stable(
      egr2_kind
  ) && $stable(
      egr2_trk
  ) && $stable(
      egr2_tgt
  ) && $stable(
      egr2_txn_id
  ) && $stable(
      egr2_err
  ) && $stable(
      egr2_single
  ) && $stable(
      egr2_beat
  ) && $stable(
      egr2_stash
  ));

  read_held :
  assert property (@(posedge clk) disable iff (!rst_n) rda_valid && !rda_ready |=>
      rda_valid && $stable(
      rda_trk
  ) && $stable(
      rda_beat
  ));

  // stash CompData to its target
  stash_job_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      egr2_valid && egr2_stash |-> egr2_kind == `GHA_EGR_COMP_DATA && !egr2_single &&
      egr2_tgt < N_REQ && (egr2_state == `GHA_ST_E || egr2_state == `GHA_ST_S) &&
      egr2_ack_cnt == {`GHA_ACKCNT_W{1'b0}});

  stash_poison_is_slot_or :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_valid_reg && rda_data_valid && pend_stash_reg && rda_poison |-> rda_poison_any);

  stash_err_follows_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_valid && beat_stash |->
      m_dat_err == ((beat_poison_any || beat_job_data) ? `GHA_ERR_DATA : `GHA_ERR_OK) &&
      (!m_dat_poison || m_dat_err == `GHA_ERR_DATA) && (!beat_job_data || m_dat_poison));

  stash_pair_same_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_valid && expect_second && first_stash |->
      beat_stash && m_dat_err == first_err && (!first_poison || m_dat_err == `GHA_ERR_DATA));

  read_data_returned :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid_reg |-> rda_data_valid);

endmodule

bind gha_egr gha_egr_checker #(
    .N_REQ(N_REQ),
    .N_TRK(N_TRK)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .egr1_valid(egr1_valid),
    .egr2_valid(egr2_valid),
    .egr2_ready(egr2_ready),
    .egr2_kind(egr2_kind),
    .egr2_trk(egr2_trk),
    .egr2_tgt(egr2_tgt),
    .egr2_txn_id(egr2_txn_id),
    .egr2_state(egr2_state),
    .egr2_ack_cnt(egr2_ack_cnt),
    .egr2_err(egr2_err),
    .egr2_single(egr2_single),
    .egr2_beat(egr2_beat),
    .egr2_stash(egr2_stash),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_crd_rtn(m_rsp_crd_rtn),
    .m_dat_valid(m_dat_valid),
    .m_dat_beat(m_dat_beat),
    .m_dat_single_reg(m_dat_single_reg),
    .m_dat_htid(m_dat_htid),
    .m_dat_poison(m_dat_poison),
    .m_dat_err(m_dat_err),
    .m_dat_crd_rtn(m_dat_crd_rtn),
    .rda_valid(rda_valid),
    .rda_ready(rda_ready),
    .rda_trk(rda_trk),
    .rda_beat(rda_beat),
    .rda_data_valid(rda_data_valid),
    .rda_poison(rda_poison),
    .rda_poison_any(rda_poison_any),
    .pend_stash_reg(pend_stash_reg),
    .pend_err_reg(pend_err_reg),
    .rsp_credit_reg(rsp_credit_reg),
    .dat_credit_reg(dat_credit_reg),
    .rsp_send(rsp_send),
    .read_accept(read_accept),
    .pend_valid_reg(pend_valid_reg),
    .immediate_full(immediate_full),
    .deferred_rsp_full(deferred_rsp_full),
    .deferred_rsp_push(deferred_rsp_push),
    .data_job_full(data_job_full),
    .data_job_push(data_job_push)
);
