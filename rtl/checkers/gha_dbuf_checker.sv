// Assertions of the data buffer
`include "gha_defs.vh"

module gha_dbuf_checker #(
    parameter N_TRK = 128
) (
    input logic clk,
    input logic rst_n,

    input logic s_dat_valid,
    input logic s_dat_crd_rtn,
    input logic sweep_done,
    input logic [N_TRK-1:0] expect_wrdata,
    input logic [N_TRK-1:0] expect_snpdata,

    input logic r_wr_valid,
    input logic r_wr_ready,
    input logic r_wr_beat,

    input logic rda_valid,
    input logic rda_ready,
    input logic [$clog2(N_TRK)-1:0] rda_trk,
    input logic rda_data_valid,
    input logic rdb_valid,
    input logic rdb_ready,
    input logic [$clog2(N_TRK)-1:0] rdb_trk,
    input logic rdb_data_valid,

    input logic slot_clear_valid,
    input logic [$clog2(N_TRK)-1:0] slot_clear_trk,
    input logic slot_reset_valid,
    input logic [$clog2(N_TRK)-1:0] slot_reset_trk,

    input logic wrdata_done_valid,
    input logic [$clog2(N_TRK)-1:0] wrdata_done_trk,
    input logic snpdata_done_valid,
    input logic [$clog2(N_TRK)-1:0] snpdata_done_trk,

    input logic in_valid_reg,
    input logic dec_take,
    input logic dec_merge,
    input logic dec_is_wr,
    input logic dec_is_snp,
    input logic [$clog2(N_TRK)-1:0] dec_slot,
    input logic c_valid_reg,
    input logic c_beat_reg,
    input logic [$clog2(N_TRK)-1:0] c_slot_reg,
    input logic merge_wr_fire,
    input logic merge_rd,
    input logic merge_empty,
    input logic merge_full,
    input logic [$clog2(`GHA_DAT_IN_CREDITS+1)-1:0] merge_count,
    input logic m_beat,
    input logic [$clog2(N_TRK)-1:0] m_slot,
    input logic [`GHA_CRD_CNT_W-1:0] crd_owed_reg,
    input logic crd_granted_reg,

    input logic ex_valid,
    input logic ex_ready,
    input logic ex_done_valid,
    input logic [1:0] ex_wr_bank,
    input logic m_operand_reg,

    input logic r_stash,
    input logic r_to_merge,
    input logic r_meets_dec,
    input logic rm_valid_reg,
    input logic [$clog2(N_TRK)-1:0] rm_slot_reg,
    input logic m_from_r_reg,
    input logic merge_pop,
    input logic r_merge_mask
);

  localparam CREDITS = `GHA_DAT_IN_CREDITS;

  // credits held by the mesh
  int mesh_credits;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mesh_credits <= 0;
    end else begin
      mesh_credits <= mesh_credits + int'(s_dat_crd_rtn) - int'(s_dat_valid);
    end
  end

  a_credit_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n) s_dat_valid |-> mesh_credits > 0);
  a_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) mesh_credits + int'(s_dat_crd_rtn) <= CREDITS);
  a_credit_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) s_dat_crd_rtn |-> sweep_done);
  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      crd_granted_reg |-> mesh_credits + int'(s_dat_crd_rtn) + int'(crd_owed_reg) +
          int'(in_valid_reg) + int'(merge_count) == CREDITS);

  // writes only to slots that expect the message
  a_take_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_take |-> (dec_is_wr && expect_wrdata[dec_slot]) || (dec_is_snp && expect_snpdata[dec_slot]));

  // merge queue and write port
  a_merge_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) dec_merge |-> !merge_full);
  a_merge_read_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) merge_rd |-> !merge_empty || rm_valid_reg);
  a_merge_pop_mesh_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_pop == (merge_wr_fire && !m_from_r_reg));
  a_merge_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_wr_fire |-> !(c_valid_reg && (c_beat_reg == m_beat || c_slot_reg == m_slot)));
  a_r_waits_for_mesh :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_wr_valid && c_valid_reg && c_beat_reg == r_wr_beat) |-> !r_wr_ready);

  // R beats of a stash slot: one held for the merge at a time, never taken beside a mesh beat of
  // the same beat in the decode, and the slot not read before it is merged
  a_stash_r_held_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_wr_valid && r_wr_ready && r_to_merge) |-> !rm_valid_reg);
  a_stash_r_apart_from_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      (r_wr_valid && r_wr_ready && r_stash) |-> !r_meets_dec);
  a_stash_r_merge_only :
  assert property (@(posedge clk) disable iff (!rst_n) r_to_merge |-> r_stash);
  a_stash_held_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
      rm_valid_reg |-> !(rda_valid && rda_ready && rda_trk == rm_slot_reg) &&
          !(rdb_valid && rdb_ready && rdb_trk == rm_slot_reg));
  a_stash_mask_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) r_merge_mask |-> !(rdb_valid && rdb_ready));
  a_stash_held_until_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rm_valid_reg && !(merge_wr_fire && m_from_r_reg)) |=> rm_valid_reg);

  // read data one cycle after the grant
  a_rda_data_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (rda_valid && rda_ready) |=> rda_data_valid);
  a_rda_no_data_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(rda_valid && rda_ready) |=> !rda_data_valid);
  a_rdb_data_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (rdb_valid && rdb_ready) |=> rdb_data_valid);
  a_rdb_no_data_without_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(rdb_valid && rdb_ready) |=> !rdb_data_valid);
  a_no_ready_without_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !(rda_ready && !rda_valid) && !(rdb_ready && !rdb_valid));

  // one done report a cycle, so dat_poison is never shared
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(wrdata_done_valid && snpdata_done_valid));

  // each message reported once a tracker
  logic [N_TRK-1:0] wr_reported;
  logic [N_TRK-1:0] snp_reported;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_reported  <= '0;
      snp_reported <= '0;
    end else begin
      if (wrdata_done_valid) wr_reported[wrdata_done_trk] <= 1'b1;
      if (snpdata_done_valid) snp_reported[snpdata_done_trk] <= 1'b1;
      if (slot_clear_valid) begin
        wr_reported[slot_clear_trk]  <= 1'b0;
        snp_reported[slot_clear_trk] <= 1'b0;
      end
      if (slot_reset_valid) begin
        wr_reported[slot_reset_trk]  <= 1'b0;
        snp_reported[slot_reset_trk] <= 1'b0;
      end
    end
  end

  a_wrdata_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrdata_done_valid |-> !wr_reported[wrdata_done_trk]);
  a_snpdata_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      snpdata_done_valid |-> !snp_reported[snpdata_done_trk]);

  // atomic execute: done five cycles after the accept, and its bank writes never shared
  a_execute_done :
  assert property (@(posedge clk) disable iff (!rst_n) (ex_valid && ex_ready) |-> ##5 ex_done_valid);
  a_execute_done_has_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_done_valid |-> $past(ex_valid && ex_ready, 5));
  a_execute_merge_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(merge_wr_fire && !m_operand_reg && ex_wr_bank[m_beat]));
  a_execute_r_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(r_wr_valid && r_wr_ready && ex_wr_bank[r_wr_beat]));

endmodule

bind gha_dbuf gha_dbuf_checker #(
    .N_TRK(N_TRK)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_dat_valid       (s_dat_valid),
    .s_dat_crd_rtn     (s_dat_crd_rtn),
    .sweep_done        (sweep_done),
    .expect_wrdata     (expect_wrdata),
    .expect_snpdata    (expect_snpdata),
    .r_wr_valid        (r_wr_valid),
    .r_wr_ready        (r_wr_ready),
    .r_wr_beat         (r_wr_beat),
    .rda_valid         (rda_valid),
    .rda_ready         (rda_ready),
    .rda_trk           (rda_trk),
    .rda_data_valid    (rda_data_valid),
    .rdb_valid         (rdb_valid),
    .rdb_ready         (rdb_ready),
    .rdb_trk           (rdb_trk),
    .rdb_data_valid    (rdb_data_valid),
    .slot_clear_valid  (slot_clear_valid),
    .slot_clear_trk    (slot_clear_trk),
    .slot_reset_valid  (slot_reset_valid),
    .slot_reset_trk    (slot_reset_trk),
    .wrdata_done_valid (wrdata_done_valid),
    .wrdata_done_trk   (wrdata_done_trk),
    .snpdata_done_valid(snpdata_done_valid),
    .snpdata_done_trk  (snpdata_done_trk),
    .in_valid_reg      (in_valid_reg),
    .dec_take          (dec_take),
    .dec_merge         (dec_merge),
    .dec_is_wr         (dec_is_wr),
    .dec_is_snp        (dec_is_snp),
    .dec_slot          (dec_slot),
    .c_valid_reg       (c_valid_reg),
    .c_beat_reg        (c_beat_reg),
    .c_slot_reg        (c_slot_reg),
    .merge_wr_fire     (merge_wr_fire),
    .merge_rd          (merge_rd),
    .merge_empty       (merge_empty),
    .merge_full        (merge_full),
    .merge_count       (merge_count),
    .m_beat            (m_beat),
    .m_slot            (m_slot),
    .crd_owed_reg      (crd_owed_reg),
    .crd_granted_reg   (crd_granted_reg),
    .ex_valid          (ex_valid),
    .ex_ready          (ex_ready),
    .ex_done_valid     (ex_done_valid),
    .ex_wr_bank        (ex_wr_bank),
    .m_operand_reg     (m_operand_reg),
    .r_stash           (r_stash),
    .r_to_merge        (r_to_merge),
    .r_meets_dec       (r_meets_dec),
    .rm_valid_reg      (rm_valid_reg),
    .rm_slot_reg       (rm_slot_reg),
    .m_from_r_reg      (m_from_r_reg),
    .merge_pop         (merge_pop),
    .r_merge_mask      (r_merge_mask)
);
