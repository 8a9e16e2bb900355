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
    input wire [`GHA_NODE_W-1:0] s5_b_stash_tgt
);

  localparam TRK_W = $clog2(N_TRK);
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
    .s5_b_stash_tgt(s5_b_stash_tgt)
);
