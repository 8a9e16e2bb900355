// Assertions of the tracker: allocation, retire and op sources
`include "gha_defs.vh"

module gha_trk_checker #(
    parameter N_REQ = 16,
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,
    input wire [N_TRK-1:0] busy,
    input wire new_alloc,
    input wire [$clog2(N_TRK)-1:0] new_trk,
    input wire [$clog2(N_REQ)-1:0] s2_src,
    input wire rc_alloc,
    input wire rc_avail,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,
    input wire [N_TRK-1:0] owes_message,
    input wire [N_TRK-1:0] ready,
    input wire [$clog2(N_TRK):0] occupancy,
    input wire upd_valid,
    input wire [$clog2(N_TRK)-1:0] upd_trk,
    input wire upd_done_now,
    input wire [10:0] upd_waits,
    input wire head_done_valid,
    input wire [$clog2(N_TRK)-1:0] head_done_trk,
    input wire s4_valid,
    input wire [`GHA_OP_TYPE_W-1:0] s4_type,
    input wire [$clog2(N_TRK)-1:0] s4_trk,
    input wire mw_valid,
    input wire mw_ready,
    input wire [$clog2(N_TRK)-1:0] mw_trk,
    input wire [`GHA_LINE_W-1:0] mw_line,
    input wire mw_masked,
    input wire egr2_valid,
    input wire egr2_ready,
    input wire [$clog2(N_TRK)-1:0] egr2_trk,
    input wire [`GHA_EGR_KIND_W-1:0] egr2_kind,
    input wire hf_valid,
    input wire hf_grant,
    input wire [`GHA_OP_TYPE_W-1:0] hf_type,
    input wire [$clog2(N_TRK)-1:0] hf_trk,
    input wire [N_TRK-1:0] mem_settled,
    input wire wake_valid,
    input wire wake_grant,
    input wire [$clog2(N_TRK)-1:0] wake_trk,
    input wire s5_a_kind_recall,
    input wire [`GHA_REQ_OP_W-1:0] s5_a_opcode,
    input wire s5_a_stash,
    input wire [`GHA_NODE_W-1:0] s5_a_stash_tgt,
    input wire s5_b_kind_recall,
    input wire [`GHA_REQ_OP_W-1:0] s5_b_opcode,
    input wire s5_b_stash,
    input wire [`GHA_NODE_W-1:0] s5_b_stash_tgt,

    // stashing
    input wire upd_stash_go,
    input wire upd_ack_pend,
    input wire upd_final_pend,
    input wire upd_rd_issued,
    input wire [N_TRK-1:0] stash_live,
    input wire [N_TRK-1:0] stash_answered,
    input wire [N_TRK*$clog2(N_REQ)-1:0] stash_tgt_flat,
    input wire [N_TRK-1:0] ack_pend,
    input wire [N_TRK-1:0] fill_pend,
    input wire [N_TRK-1:0] retry_pend,
    input wire [N_TRK-1:0] wildcard_done,
    input wire retry_valid,
    input wire [$clog2(N_TRK)-1:0] retry_trk,
    input wire slot_reset_valid,
    input wire [$clog2(N_TRK)-1:0] slot_reset_trk,
    input wire stash_rsp_valid,
    input wire [$clog2(N_TRK)-1:0] stash_rsp_trk,
    input wire stash_rsp_pull,
    input wire [`GHA_TXN_W-1:0] stash_rsp_txn,
    input wire ack_valid,
    input wire [$clog2(N_TRK)-1:0] ack_trk,
    input wire [$clog2(N_REQ)-1:0] ack_src,
    input wire ack_error_valid,
    input wire [N_TRK-1:0] stash_ack_in,
    input wire rd_done_valid,
    input wire [$clog2(N_TRK)-1:0] rd_done_trk,
    input wire wr_done_valid,
    input wire [$clog2(N_TRK)-1:0] wr_done_trk,
    input wire dat_sent_valid,
    input wire [$clog2(N_TRK)-1:0] dat_sent_trk,
    input wire egr2_stash,
    input wire [$clog2(N_REQ)-1:0] egr2_tgt,
    input wire [`GHA_TXN_W-1:0] egr2_txn_id,
    input wire [`GHA_ACKCNT_W-1:0] egr2_ack_cnt,
    input wire [`GHA_STATE_W-1:0] egr2_state,
    input wire [`GHA_ERR_W-1:0] egr2_err,
    input wire rd_done_err,
    input wire [N_TRK*`GHA_REQ_OP_W-1:0] opcode_flat
);

  localparam TRK_W = $clog2(N_TRK);
  localparam REQ_W = $clog2(N_REQ);
  localparam SH_BASE = N_REQ + 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // allocation takes an idle entry of the right pool
  a_new_idle :
  assert property (new_alloc |-> !busy[new_trk]);
  a_new_pool :
  assert property (new_alloc |-> (new_trk >= SH_BASE[TRK_W-1:0]) || (new_trk == {{(TRK_W - $clog2(
      N_REQ
  )) {1'b0}}, s2_src}));
  a_rc_idle :
  assert property (rc_alloc |-> rc_avail && !busy[rc_trk]);
  a_rc_offer_idle :
  assert property (rc_avail |-> !busy[rc_trk]);
  a_rc_pool :
  assert property (rc_alloc |-> rc_trk >= N_REQ[TRK_W-1:0]);
  a_two_allocs :
  assert property (new_alloc && rc_alloc |-> new_trk != rc_trk);
  a_busy_after_alloc :
  assert property (new_alloc |=> busy[$past(new_trk)]);

  // only live entries that are not closing may close
  a_ready_live :
  assert property ((ready & ~busy) == {N_TRK{1'b0}});

  // freed exactly once, never while a message is owed
  a_free_busy :
  assert property (free_valid |-> busy[free_trk]);
  a_free_done :
  assert property (free_valid |-> !owes_message[free_trk]);
  a_free_clears :
  assert property (free_valid |=> !busy[$past(free_trk)]);
  a_occupancy :
  assert property (int'(occupancy) == $countones(busy));

  // no reference to a freed entry
  a_upd_live :
  assert property (upd_valid |-> busy[upd_trk]);
  a_head_done_live :
  assert property (head_done_valid |-> busy[head_done_trk]);
  a_s4_live :
  assert property (s4_valid && (s4_type != `GHA_OP_WALK) |-> busy[s4_trk]);
  a_mw_live :
  assert property (mw_valid |-> busy[mw_trk]);
  a_egr2_live :
  assert property (egr2_valid |-> busy[egr2_trk]);
  a_hf_live :
  assert property (hf_valid |-> busy[hf_trk]);
  a_wake_live :
  assert property (wake_valid |-> busy[wake_trk]);

  // job handshakes hold until taken
  a_mw_hold :
  assert property (mw_valid && !mw_ready |=> mw_valid && $stable(
      mw_trk
  ) && $stable(
      mw_line
  ) && $stable(
      mw_masked
  ));
  a_egr2_hold :
  assert property (egr2_valid && !egr2_ready |=> egr2_valid && $stable(
      egr2_trk
  ) && $stable(
      egr2_kind
  ));
  a_hf_grant :
  assert property (hf_grant |-> hf_valid);

  // a head hands off only once its data, memory read and write with B are in
  a_handoff_settled :
  assert property (hf_grant && (hf_type == `GHA_OP_HANDOFF) |-> mem_settled[hf_trk]);
  a_wake_grant :
  assert property (wake_grant |-> wake_valid);

  // a decision that leaves nothing to wait for says so
  a_done_now :
  assert property (upd_valid && upd_done_now |-> upd_waits == 11'd0);

  // Only a WriteUnique or a StashOnce request carries a stash, and a tracker taken for a recall
  // keeps none from its last request. A request without a stash reads target 0. A WALK op names a
  // requester rather than a tracker, and only a HANDOFF reads its second tracker, so the others
  // may read a tracker that was never written.
  function automatic logic may_stash(input logic recall, input logic [`GHA_REQ_OP_W-1:0] opcode);
    return !recall && ((opcode == `GHA_REQ_WRITE_UNIQUE_FULL) ||
        (opcode == `GHA_REQ_WRITE_UNIQUE_PTL) || (opcode == `GHA_REQ_STASH_ONCE_SHARED) ||
        (opcode == `GHA_REQ_STASH_ONCE_UNIQUE));
  endfunction
  a_stash_a_request :
  assert property ($past(s4_valid && (s4_type != `GHA_OP_WALK)) |->
      (!s5_a_stash || may_stash(s5_a_kind_recall, s5_a_opcode)) &&
          (s5_a_stash || s5_a_stash_tgt == '0));
  a_stash_b_request :
  assert property ($past(s4_valid && (s4_type == `GHA_OP_HANDOFF)) |->
      (!s5_b_stash || may_stash(s5_b_kind_recall, s5_b_opcode)) &&
          (s5_b_stash || s5_b_stash_tgt == '0));

  // stashing
  // The checker keeps its own record of each stash from the ports: T's answer and txn id, the
  // memory read and write in flight, T's CompData and T's CompAck.
  reg [N_TRK-1:0] pulled_seen;
  reg [N_TRK-1:0] declined_seen;
  reg [N_TRK-1:0] t_dat_out;
  reg [N_TRK-1:0] t_dat_sent;
  reg [N_TRK-1:0] t_ack_seen;
  reg [N_TRK-1:0] rd_out;
  reg [N_TRK-1:0] wr_out;
  reg [N_TRK-1:0] rd_failed;
  reg [`GHA_TXN_W-1:0] pull_txn[0:N_TRK-1];
  wire [N_TRK-1:0] t_done = declined_seen | t_ack_seen;

  function automatic logic [REQ_W-1:0] target(input logic [TRK_W-1:0] trk);
    return stash_tgt_flat[trk*REQ_W+:REQ_W];
  endfunction

  wire egr2_take = egr2_valid && egr2_ready;
  wire mw_take = mw_valid && mw_ready;
  wire t_ack = ack_valid && stash_live[ack_trk] && t_dat_sent[ack_trk] && !t_ack_seen[ack_trk] &&
      (ack_src == target(ack_trk));

  always @(posedge clk) begin
    if (!rst_n) begin
      pulled_seen <= '0;
      declined_seen <= '0;
      t_dat_out <= '0;
      t_dat_sent <= '0;
      t_ack_seen <= '0;
      rd_out <= '0;
      wr_out <= '0;
      rd_failed <= '0;
    end else begin
      if (stash_rsp_valid) begin
        pulled_seen[stash_rsp_trk] <= stash_rsp_pull;
        declined_seen[stash_rsp_trk] <= !stash_rsp_pull;
        pull_txn[stash_rsp_trk] <= stash_rsp_txn;
      end
      if (egr2_take && egr2_stash) begin
        t_dat_out[egr2_trk] <= 1'b1;
      end
      if (dat_sent_valid && t_dat_out[dat_sent_trk]) begin
        t_dat_out[dat_sent_trk] <= 1'b0;
        t_dat_sent[dat_sent_trk] <= 1'b1;
      end
      if (t_ack) begin
        t_ack_seen[ack_trk] <= 1'b1;
      end
      if (upd_valid && upd_rd_issued) begin
        rd_out[upd_trk] <= 1'b1;
      end
      if (rd_done_valid) begin
        rd_out[rd_done_trk] <= 1'b0;
        rd_failed[rd_done_trk] <= rd_failed[rd_done_trk] || rd_done_err;
      end
      if (mw_take) begin
        wr_out[mw_trk] <= 1'b1;
      end
      if (wr_done_valid) begin
        wr_out[wr_done_trk] <= 1'b0;
      end
      if (free_valid) begin
        pulled_seen[free_trk] <= 1'b0;
        declined_seen[free_trk] <= 1'b0;
        t_dat_out[free_trk] <= 1'b0;
        t_dat_sent[free_trk] <= 1'b0;
        t_ack_seen[free_trk] <= 1'b0;
        rd_failed[free_trk] <= 1'b0;
      end
    end
  end

  // Every accepted stash waits for a FINAL op, and never for a CompAck of its own.
  a_stash_go_final :
  assert property (upd_valid && upd_stash_go |-> upd_final_pend && !upd_ack_pend);
  a_stash_no_ack_pend :
  assert property (upd_valid && stash_live[upd_trk] |-> !upd_ack_pend);
  a_stash_answer_once :
  assert property (stash_rsp_valid |-> busy[stash_rsp_trk] && stash_live[stash_rsp_trk] &&
      !stash_answered[stash_rsp_trk]);

  // no final entry op of a live stash before T's answer, the last R beat, the B and T's entry
  a_stash_final_late :
  assert property (head_done_valid && stash_live[head_done_trk] |-> t_done[head_done_trk] &&
      !rd_out[head_done_trk] && !wr_out[head_done_trk] && mem_settled[head_done_trk] &&
      !fill_pend[head_done_trk] && !retry_pend[head_done_trk]);
  a_stash_no_handoff :
  assert property (hf_grant && (hf_type == `GHA_OP_HANDOFF) |-> !stash_live[hf_trk]);
  a_stash_final_type :
  assert property (hf_valid && stash_live[hf_trk] |-> hf_type == `GHA_OP_FINAL);

  // CompData to T only after a pull, once, with T's txn id and no acks to count
  a_stash_dat_pulled :
  assert property (egr2_take && egr2_stash |-> stash_live[egr2_trk] && pulled_seen[egr2_trk] &&
      !t_dat_out[egr2_trk] && !t_dat_sent[egr2_trk] && (egr2_kind == `GHA_EGR_COMP_DATA) &&
      (egr2_tgt == target(egr2_trk)) && (egr2_txn_id == pull_txn[egr2_trk]) &&
      (egr2_ack_cnt == '0) && ((egr2_state == `GHA_ST_E) || (egr2_state == `GHA_ST_S)));

  // A StashOnce whose read failed sends T its CompData with err DATA, any other stash with OK.
  function automatic logic stash_once(input logic [TRK_W-1:0] trk);
    logic [`GHA_REQ_OP_W-1:0] opcode;
    opcode = opcode_flat[trk*`GHA_REQ_OP_W+:`GHA_REQ_OP_W];
    return (opcode == `GHA_REQ_STASH_ONCE_SHARED) || (opcode == `GHA_REQ_STASH_ONCE_UNIQUE);
  endfunction
  a_stash_dat_err :
  assert property (egr2_take && egr2_stash |->
      egr2_err == ((stash_once(egr2_trk) && rd_failed[egr2_trk]) ? `GHA_ERR_DATA : `GHA_ERR_OK));

  // T's CompAck is taken only from T, after its CompData, and any other CompAck to a stash
  // tracker that waits for none of its own is logged.
  genvar e;
  generate
    for (e = 0; e < N_TRK; e = e + 1) begin : g_stash_ack
      a_stash_ack_from_t :
      assert property (!$past(stash_ack_in[e]) && stash_ack_in[e] |-> $past(t_ack && (ack_trk == e)));
    end
  endgenerate
  a_stash_ack_other :
  assert property (ack_valid && busy[ack_trk] && stash_live[ack_trk] && !ack_pend[ack_trk] && !t_ack |=>
      ack_error_valid);
  a_stash_ack_taken :
  assert property (t_ack |=> stash_ack_in[$past(ack_trk)] && !ack_error_valid);

  // A slot is emptied for a retry only beside the retry of a finished broadcast, while its
  // request still waits for that retry.
  a_slot_reset_wildcard :
  assert property (slot_reset_valid |-> retry_valid && (retry_trk == slot_reset_trk) &&
      busy[slot_reset_trk] && wildcard_done[slot_reset_trk] && retry_pend[slot_reset_trk]);

  // a stash tracker closes only once T is done with it
  a_stash_free :
  assert property (free_valid && stash_live[free_trk] |-> t_done[free_trk] && !t_dat_out[free_trk] &&
      (!pulled_seen[free_trk] || t_dat_sent[free_trk]));

endmodule

bind gha_trk gha_trk_checker #(
    .N_REQ(N_REQ),
    .N_TRK(N_TRK)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .new_alloc(new_alloc),
    .new_trk(new_trk),
    .s2_src(s2_src),
    .rc_alloc(rc_alloc),
    .rc_avail(rc_avail),
    .rc_trk(rc_trk),
    .free_valid(free_valid),
    .free_trk(free_trk),
    .owes_message(owes_message),
    .ready(ready),
    .occupancy(occupancy),
    .upd_valid(upd_valid),
    .upd_trk(upd_trk),
    .upd_done_now(upd_done_now),
    .upd_waits({
      upd_ack_pend,
      upd_wrdata_pend,
      upd_rd_issued,
      upd_snp_pend,
      upd_final_pend,
      upd_fill_pend,
      upd_retry_pend,
      upd_wildcard,
      upd_comp_deferred,
      upd_compdata,
      1'b0
    }),
    .head_done_valid(head_done_valid),
    .head_done_trk(head_done_trk),
    .s4_valid(s4_valid),
    .s4_type(s4_type),
    .s4_trk(s4_trk),
    .mw_valid(mw_valid),
    .mw_ready(mw_ready),
    .mw_trk(mw_trk),
    .mw_line(mw_line),
    .mw_masked(mw_masked),
    .egr2_valid(egr2_valid),
    .egr2_ready(egr2_ready),
    .egr2_trk(egr2_trk),
    .egr2_kind(egr2_kind),
    .hf_valid(hf_valid),
    .hf_grant(hf_grant),
    .hf_type(hf_type),
    .hf_trk(hf_trk),
    .mem_settled(mem_settled),
    .wake_valid(wake_valid),
    .wake_grant(wake_grant),
    .wake_trk(wake_trk),
    .s5_a_kind_recall(s5_a_kind_recall),
    .s5_a_opcode(s5_a_opcode),
    .s5_a_stash(s5_a_stash),
    .s5_a_stash_tgt(s5_a_stash_tgt),
    .s5_b_kind_recall(s5_b_kind_recall),
    .s5_b_opcode(s5_b_opcode),
    .s5_b_stash(s5_b_stash),
    .s5_b_stash_tgt(s5_b_stash_tgt),
    .upd_stash_go(upd_stash_go),
    .upd_ack_pend(upd_ack_pend),
    .upd_final_pend(upd_final_pend),
    .upd_rd_issued(upd_rd_issued),
    .stash_live(stash_live),
    .stash_answered(stash_answered),
    .stash_tgt_flat(stash_tgt_flat),
    .ack_pend(ack_pend),
    .fill_pend(fill_pend),
    .retry_pend(retry_pend),
    .wildcard_done(wildcard_done),
    .retry_valid(retry_valid),
    .retry_trk(retry_trk),
    .slot_reset_valid(slot_reset_valid),
    .slot_reset_trk(slot_reset_trk),
    .stash_rsp_valid(stash_rsp_valid),
    .stash_rsp_trk(stash_rsp_trk),
    .stash_rsp_pull(stash_rsp_pull),
    .stash_rsp_txn(stash_rsp_txn),
    .ack_valid(ack_valid),
    .ack_trk(ack_trk),
    .ack_src(ack_src),
    .ack_error_valid(ack_error_valid),
    .stash_ack_in(stash_ack_in),
    .rd_done_valid(rd_done_valid),
    .rd_done_trk(rd_done_trk),
    .wr_done_valid(wr_done_valid),
    .wr_done_trk(wr_done_trk),
    .dat_sent_valid(dat_sent_valid),
    .dat_sent_trk(dat_sent_trk),
    .egr2_stash(egr2_stash),
    .egr2_tgt(egr2_tgt),
    .egr2_txn_id(egr2_txn_id),
    .egr2_ack_cnt(egr2_ack_cnt),
    .egr2_state(egr2_state),
    .egr2_err(egr2_err),
    .rd_done_err(rd_done_err),
    .opcode_flat(opcode_flat)
);
