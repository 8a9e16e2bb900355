// Tracker wait flags, retire condition and the deferred job sources
`include "gha_defs.vh"

module gha_trk_retire #(
    parameter N_REQ = 16,
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,

    // entry fields
    input wire [N_TRK-1:0] busy,
    input wire [N_TRK-1:0] closing,
    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,
    input wire [N_TRK-1:0] kind_recall,
    input wire [N_TRK*`GHA_REQ_OP_W-1:0] opcode_flat,
    input wire [N_TRK*$clog2(N_REQ)-1:0] src_flat,
    input wire [N_TRK*`GHA_TXN_W-1:0] txn_flat,
    input wire [N_TRK*`GHA_LINE_W-1:0] line_flat,
    input wire [N_TRK*$clog2(N_TRK)-1:0] miss_trk_flat,
    input wire [N_TRK-1:0] malformed,
    input wire [N_TRK-1:0] atomic_beat,

    // stash state and the target's answer
    input wire [N_TRK-1:0] stash_live,
    input wire [N_TRK-1:0] stash_answered,
    input wire [N_TRK-1:0] stash_pulled,
    input wire [N_TRK-1:0] stash_pull_now,
    input wire [N_TRK-1:0] stash_decline_now,
    input wire [N_TRK-1:0] stash_grant_e,
    input wire [N_TRK*$clog2(N_REQ)-1:0] stash_tgt_flat,
    input wire [N_TRK*`GHA_TXN_W-1:0] stash_txn_flat,
    input wire stash_snp_valid,
    input wire [$clog2(N_TRK)-1:0] stash_snp_trk,

    // S5 decision
    input wire upd_valid,
    input wire [$clog2(N_TRK)-1:0] upd_trk,
    input wire upd_ack_pend,
    input wire upd_wrdata_pend,
    input wire upd_rd_issued,
    input wire upd_snp_pend,
    input wire upd_final_pend,
    input wire upd_fill_pend,
    input wire upd_retry_pend,
    input wire upd_wildcard,
    input wire upd_comp_deferred,
    input wire upd_compdata,
    input wire [`GHA_STATE_W-1:0] upd_dat_state,
    input wire [`GHA_ACKCNT_W-1:0] upd_ack_cnt,
    input wire [`GHA_ERR_W-1:0] upd_err,
    input wire upd_fwd,
    input wire upd_rsp_now,
    input wire head_done_valid,
    input wire [$clog2(N_TRK)-1:0] head_done_trk,
    input wire rc_alloc,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire rc_snp_sent,
    input wire rc_chain,
    input wire rc_walk,
    input wire fill_done_valid,
    input wire [$clog2(N_TRK)-1:0] fill_miss_trk,
    input wire [$clog2(N_TRK)-1:0] fill_recall_trk,
    input wire [N_REQ-1:0] exit_release,

    // atomics appended at S3 and their execution
    input wire append_atomic_valid,
    input wire [$clog2(N_TRK)-1:0] append_atomic_trk,
    input wire [N_TRK-1:0] exec_done,
    input wire exec_done_valid,
    input wire [$clog2(N_TRK)-1:0] exec_done_trk,
    input wire exec_done_err,
    input wire exec_done_dirty,
    input wire exec_done_failed,
    input wire pass_go,
    input wire [$clog2(N_TRK)-1:0] pass_from,
    input wire [$clog2(N_TRK)-1:0] pass_to,
    output wire [N_TRK-1:0] atomic_live,
    output wire [N_TRK-1:0] atomic_inputs_in,

    // handoff and finalize requests
    input wire hf_req_a,
    input wire [$clog2(N_TRK)-1:0] hf_req_a_trk,
    input wire hf_req_b,
    input wire [$clog2(N_TRK)-1:0] hf_req_b_trk,

    // completions
    input wire snp_done_valid,
    input wire [$clog2(N_TRK)-1:0] snp_done_trk,
    input wire snp_done_from_buf,
    input wire snp_done_pass_dirty,
    input wire snp_done_with_data,
    input wire ack_valid,
    input wire [$clog2(N_TRK)-1:0] ack_trk,
    input wire [$clog2(N_REQ)-1:0] ack_src,
    input wire resp_valid,
    input wire resp_with_data,
    input wire dat_valid,
    input wire [$clog2(N_REQ)-1:0] dat_src,
    input wire wrdata_done_valid,
    input wire [$clog2(N_TRK)-1:0] wrdata_done_trk,
    input wire snpdata_done_valid,
    input wire [$clog2(N_TRK)-1:0] snpdata_done_trk,
    input wire dat_poison,
    input wire rd_done_valid,
    input wire [$clog2(N_TRK)-1:0] rd_done_trk,
    input wire rd_done_err,
    input wire wr_done_valid,
    input wire [$clog2(N_TRK)-1:0] wr_done_trk,
    input wire wr_done_err,
    input wire rsp_sent_valid,
    input wire [$clog2(N_TRK)-1:0] rsp_sent_trk,
    input wire dat_sent_valid,
    input wire [$clog2(N_TRK)-1:0] dat_sent_trk,

    // flags for the chain and the S5 read ports
    output wire [N_TRK-1:0] ready,
    output wire [N_TRK-1:0] decided,
    output wire [N_TRK-1:0] snp_pend,
    output wire [N_TRK-1:0] ack_pend,
    output wire [N_TRK-1:0] ack_exp,
    output wire [N_TRK-1:0] final_pend,
    output wire [N_TRK-1:0] hf_wait,
    output wire [N_TRK-1:0] fill_pend,
    output wire [N_TRK-1:0] from_buf,
    output wire [N_TRK-1:0] pass_dirty,
    output wire [N_TRK-1:0] rd_issued,
    output wire [N_TRK-1:0] wildcard_done,
    output wire [N_TRK-1:0] way_wait,
    output wire [N_TRK-1:0] retry_pend,
    output wire [N_TRK-1:0] owes_message,
    output wire [N_TRK-1:0] mem_settled,

    // stash FINAL requests for the chain's op queue
    output wire stash_fin_valid,
    output wire [$clog2(N_TRK)-1:0] stash_fin_trk,
    input wire stash_fin_ready,
    output wire [N_TRK-1:0] stash_ack_in,
    output wire [N_TRK-1:0] stash_dat_sent,

    // memory write jobs
    output reg mw_valid,
    output reg [$clog2(N_TRK)-1:0] mw_trk,
    output reg [`GHA_LINE_W-1:0] mw_line,
    output reg mw_masked,
    input wire mw_ready,

    // deferred Comp and CompData
    output reg egr2_valid,
    output reg [`GHA_EGR_KIND_W-1:0] egr2_kind,
    output reg [$clog2(N_TRK)-1:0] egr2_trk,
    output reg [$clog2(N_REQ)-1:0] egr2_tgt,
    output reg [`GHA_TXN_W-1:0] egr2_txn_id,
    output reg [`GHA_STATE_W-1:0] egr2_state,
    output reg [`GHA_ACKCNT_W-1:0] egr2_ack_cnt,
    output reg egr2_fwd,
    output reg [`GHA_ERR_W-1:0] egr2_err,
    output reg egr2_single,
    output reg egr2_beat,
    output reg egr2_stash,
    input wire egr2_ready,

    // recall done and retries
    output reg rc_done_valid,
    output reg [$clog2(N_TRK)-1:0] rc_done_recall_trk,
    output reg [$clog2(N_TRK)-1:0] rc_done_miss_trk,
    output reg retry_valid,
    output reg [$clog2(N_TRK)-1:0] retry_trk,
    output reg slot_reset_valid,
    output reg [$clog2(N_TRK)-1:0] slot_reset_trk,

    output wire [N_TRK-1:0] expect_wrdata,
    output wire [N_TRK-1:0] expect_snpdata,

    output reg ack_error_valid,
    output reg [$clog2(N_TRK)-1:0] ack_error_trk
);

  localparam REQ_W = $clog2(N_REQ);
  localparam TRK_W = $clog2(N_TRK);
  localparam OP_W = `GHA_REQ_OP_W;
  localparam LINE_W = `GHA_LINE_W;
  localparam ST_W = `GHA_STATE_W;
  localparam ACK_W = `GHA_ACKCNT_W;
  localparam ERR_W = `GHA_ERR_W;

  // job requests, one bit an entry
  wire [N_TRK-1:0] mw_req;
  wire [N_TRK-1:0] egr2_req;
  wire [N_TRK-1:0] rc_done_req;
  wire [N_TRK-1:0] wc_retry_req;
  wire [N_TRK-1:0] masked_write;
  wire [N_TRK-1:0] egr2_is_data;
  wire [N_TRK-1:0] dbid_req;
  wire [N_TRK-1:0] fwd_vec;
  wire [N_TRK-1:0] stash_dat_only;
  wire [N_TRK-1:0] stash_dat_bad;
  wire [N_TRK-1:0] stash_fin_req;
  wire [N_TRK-1:0] stash_ack_ok;

  // entry fields by index
  wire [LINE_W-1:0] line_arr[0:N_TRK-1];
  wire [REQ_W-1:0] src_arr[0:N_TRK-1];
  wire [`GHA_TXN_W-1:0] txn_arr[0:N_TRK-1];
  wire [TRK_W-1:0] miss_trk_arr[0:N_TRK-1];
  wire [ST_W-1:0] dat_state_arr[0:N_TRK-1];
  wire [ACK_W-1:0] ack_cnt_arr[0:N_TRK-1];
  wire [ERR_W-1:0] err_arr[0:N_TRK-1];
  wire [REQ_W-1:0] stash_tgt_arr[0:N_TRK-1];
  wire [`GHA_TXN_W-1:0] stash_txn_arr[0:N_TRK-1];

  // picks, taken when the stage behind can load
  wire mw_pick_valid;
  wire [N_TRK-1:0] mw_pick_onehot;
  wire [TRK_W-1:0] mw_pick_index;
  wire egr2_pick_valid;
  wire [N_TRK-1:0] egr2_pick_onehot;
  wire [TRK_W-1:0] egr2_pick_index;
  wire rc_pick_valid;
  wire [N_TRK-1:0] rc_pick_onehot;
  wire [TRK_W-1:0] rc_pick_index;
  wire wc_pick_valid;
  wire [N_TRK-1:0] wc_pick_onehot;
  wire [TRK_W-1:0] wc_pick_index;
  wire sf_pick_valid;
  wire [N_TRK-1:0] sf_pick_onehot;
  wire [TRK_W-1:0] sf_pick_index;
  wire [N_TRK-1:0] sf_pick_above;
  wire sf_high_valid;
  wire [N_TRK-1:0] sf_high_onehot;
  wire [TRK_W-1:0] sf_high_index;
  wire [N_TRK-1:0] sf_high_above;
  // verilator lint_off UNUSEDSIGNAL
  // The job picks take the lowest entry and need no mask above it.
  wire [N_TRK-1:0] mw_pick_above;
  wire [N_TRK-1:0] egr2_pick_above;
  wire [N_TRK-1:0] rc_pick_above;
  wire [N_TRK-1:0] wc_pick_above;
  // verilator lint_on UNUSEDSIGNAL

  gha_trk_pick #(
      .N(N_TRK)
  ) u_mw_pick (
      .req(mw_req),
      .valid(mw_pick_valid),
      .onehot(mw_pick_onehot),
      .above(mw_pick_above),
      .index(mw_pick_index)
  );

  gha_trk_pick #(
      .N(N_TRK)
  ) u_egr2_pick (
      .req(egr2_req),
      .valid(egr2_pick_valid),
      .onehot(egr2_pick_onehot),
      .above(egr2_pick_above),
      .index(egr2_pick_index)
  );

  gha_trk_pick #(
      .N(N_TRK)
  ) u_rc_pick (
      .req(rc_done_req),
      .valid(rc_pick_valid),
      .onehot(rc_pick_onehot),
      .above(rc_pick_above),
      .index(rc_pick_index)
  );

  gha_trk_pick #(
      .N(N_TRK)
  ) u_wc_pick (
      .req(wc_retry_req),
      .valid(wc_pick_valid),
      .onehot(wc_pick_onehot),
      .above(wc_pick_above),
      .index(wc_pick_index)
  );

  // Stash FINALs are picked round robin, the lowest due entry above the last pick first, so that
  // a stream of low entries cannot hold a high one back.
  reg [N_TRK-1:0] sf_mask_reg;

  gha_trk_pick #(
      .N(N_TRK)
  ) u_sf_pick (
      .req(stash_fin_req),
      .valid(sf_pick_valid),
      .onehot(sf_pick_onehot),
      .above(sf_pick_above),
      .index(sf_pick_index)
  );

  gha_trk_pick #(
      .N(N_TRK)
  ) u_sf_high_pick (
      .req(stash_fin_req & sf_mask_reg),
      .valid(sf_high_valid),
      .onehot(sf_high_onehot),
      .above(sf_high_above),
      .index(sf_high_index)
  );

  wire [N_TRK-1:0] sf_onehot = sf_high_valid ? sf_high_onehot : sf_pick_onehot;

  // A FINAL raised by the last R beat goes to the chain when no due bit is up.
  wire [N_TRK-1:0] fin_after_rd;
  wire sf_fast_valid = rd_done_valid && fin_after_rd[rd_done_trk];
  wire [TRK_W-1:0] sf_fast_trk = rd_done_trk;
  wire [N_TRK-1:0] sf_fast_onehot;

  always @(posedge clk) begin
    if (!rst_n) begin
      sf_mask_reg <= {N_TRK{1'b1}};
    end else if (stash_fin_ready && sf_pick_valid) begin
      sf_mask_reg <= sf_high_valid ? sf_high_above : sf_pick_above;
    end
  end

  assign stash_fin_valid = sf_pick_valid || sf_fast_valid;
  assign stash_fin_trk = !sf_pick_valid ? sf_fast_trk : (sf_high_valid ? sf_high_index : sf_pick_index);

  reg mw_sel_valid_reg;
  reg [TRK_W-1:0] mw_sel_trk_reg;
  reg egr2_sel_valid_reg;
  reg [TRK_W-1:0] egr2_sel_trk_reg;
  reg egr2_sel_dbid_reg;
  reg egr2_sel_stash_reg;
  reg rc_sel_valid_reg;
  reg [TRK_W-1:0] rc_sel_trk_reg;
  reg rc_mid_valid_reg;
  reg [TRK_W-1:0] rc_mid_trk_reg;
  reg [TRK_W-1:0] rc_mid_miss_reg;
  reg retry_sel_valid_reg;
  reg [TRK_W-1:0] retry_sel_trk_reg;
  reg retry_sel_wild_reg;

  wire mw_out_load = !mw_valid || mw_ready;
  wire mw_sel_load = !mw_sel_valid_reg || mw_out_load;
  wire egr2_out_load = !egr2_valid || egr2_ready;
  wire egr2_sel_load = !egr2_sel_valid_reg || egr2_out_load;
  wire [N_TRK-1:0] mw_taken = mw_sel_load ? mw_pick_onehot : {N_TRK{1'b0}};
  wire [N_TRK-1:0] egr2_taken = egr2_sel_load ? egr2_pick_onehot : {N_TRK{1'b0}};
  wire [N_TRK-1:0] rc_taken = rc_pick_onehot;
  wire [N_TRK-1:0] sf_taken = !stash_fin_ready ? {N_TRK{1'b0}} : (sf_pick_valid ? sf_onehot : sf_fast_onehot);

  // A retry decided at S5 goes out at once; a finished wildcard broadcast
  // waits for a cycle without one.
  wire direct_retry = upd_valid && upd_retry_pend && !upd_wildcard;
  wire [N_TRK-1:0] wc_taken = direct_retry ? {N_TRK{1'b0}} : wc_pick_onehot;

  // A SnpResp with data, a cycle after the response port. The stash snoop that T's answer lets go
  // leaves later than that, so the flags need not take the late port.
  reg resp_data_valid_reg;
  reg [TRK_W-1:0] resp_data_trk_reg;
  reg [REQ_W-1:0] resp_data_src_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_data_valid_reg <= 1'b0;
    end else begin
      resp_data_valid_reg <= resp_valid && resp_with_data;
    end
  end

  always @(posedge clk) begin
    resp_data_trk_reg <= ack_trk;
    resp_data_src_reg <= ack_src;
  end

  // per-entry state
  genvar e;
  generate
    for (e = 0; e < N_TRK; e = e + 1) begin : g_entry
      wire [TRK_W-1:0] index = e[TRK_W-1:0];
      wire [OP_W-1:0] opcode = opcode_flat[e*OP_W+:OP_W];
      wire free_hit = free_valid && (free_trk == index);
      wire upd_hit = upd_valid && (upd_trk == index);
      wire rc_hit = rc_alloc && (rc_trk == index);
      wire head_hit = head_done_valid && (head_done_trk == index);
      wire fill_hit = fill_done_valid && ((fill_miss_trk == index) || (fill_recall_trk == index));
      wire hf_hit = (hf_req_a && (hf_req_a_trk == index)) || (hf_req_b && (hf_req_b_trk == index));
      wire snp_hit = snp_done_valid && (snp_done_trk == index);
      wire ack_hit = ack_valid && (ack_trk == index);
      wire wrdata_hit = wrdata_done_valid && (wrdata_done_trk == index);
      wire snpdata_hit = snpdata_done_valid && (snpdata_done_trk == index);
      wire rd_hit = rd_done_valid && (rd_done_trk == index);
      wire wr_hit = wr_done_valid && (wr_done_trk == index);
      wire rsp_hit = rsp_sent_valid && (rsp_sent_trk == index);
      wire dat_hit = dat_sent_valid && (dat_sent_trk == index);
      wire append_hit = append_atomic_valid && (append_atomic_trk == index);
      wire exec_hit = exec_done_valid && (exec_done_trk == index);
      wire pass_from_hit = pass_go && (pass_from == index);
      wire pass_to_hit = pass_go && (pass_to == index);
      wire stash_ack_hit = ack_hit && stash_ack_ok[e];
      wire stash_snp_hit = stash_snp_valid && (stash_snp_trk == index);
      wire tgt_resp_hit = resp_data_valid_reg && (resp_data_trk_reg == index) &&
          (resp_data_src_reg == stash_tgt_arr[e]);

      reg decided_reg;
      reg snp_pend_reg;
      reg ack_pend_reg;
      reg ack_exp_reg;
      reg wrdata_exp_reg;
      reg wrdata_pend_reg;
      reg rd_issued_reg;
      reg rd_pend_reg;
      reg final_pend_reg;
      reg hf_wait_reg;
      reg fill_pend_reg;
      reg retry_pend_reg;
      reg wildcard_reg;
      reg wildcard_done_reg;
      reg with_data_reg;
      reg snpdata_got_reg;
      reg from_buf_reg;
      reg pass_dirty_reg;
      reg mw_started_reg;
      reg mw_req_reg;
      reg wr_pend_reg;
      reg comp_deferred_reg;
      reg compdata_reg;
      reg egr2_req_reg;
      reg [1:0] rsp_owed_reg;
      reg dat_owed_reg;
      reg rc_done_sent_reg;
      reg rc_done_req_reg;
      reg wc_retry_req_reg;
      reg [ST_W-1:0] dat_state_reg;
      reg [ACK_W-1:0] ack_cnt_reg;
      reg fwd_reg;
      reg [ERR_W-1:0] err_reg;
      reg dbid_req_reg;
      reg skip_write_reg;
      reg passed_reg;
      reg stash_dat_req_reg;
      reg stash_dat_fired_reg;
      reg stash_dat_owed_reg;
      reg stash_dat_sent_reg;
      reg stash_ack_in_reg;
      reg stash_fin_due_reg;
      reg stash_rd_err_reg;
      reg stash_snp_sent_reg;
      reg tgt_data_reg;
      reg tgt_beat_reg;

      // memory write once its data is in
      wire is_ptl = (opcode == `GHA_REQ_WRITE_UNIQUE_PTL);
      wire is_exit = (opcode == `GHA_REQ_DOMAIN_EXIT);
      wire is_stash_once = (opcode == `GHA_REQ_STASH_ONCE_SHARED) || (opcode == `GHA_REQ_STASH_ONCE_UNIQUE);
      wire exit_held = is_exit && !kind_recall[e] && !exit_release[src_arr[e]];
      wire snoops_ok = !snp_pend_reg && (!with_data_reg || snpdata_got_reg);

      // An atomic writes its whole new line once it has executed, and its operand is no line data.
      // The data buffer reports a line that came from a failed read and was not replaced by an
      // owner's dirty data, and that line is not written back.
      wire is_atomic = (opcode >= `GHA_REQ_ATOMIC_STORE) && (opcode <= `GHA_REQ_ATOMIC_COMPARE) &&
          !kind_recall[e] && !malformed[e];
      wire inputs_in = decided_reg && !wrdata_pend_reg && !rd_pend_reg && snoops_ok;
      wire atomic_write = is_atomic && !skip_write_reg && !passed_reg;
      wire by_wrdata = wrdata_exp_reg && !kind_recall[e] && !is_atomic;
      // The write of a partial stash waits for the last R beat, which tells whether the line is whole.
      wire mw_fire = decided_reg && !mw_started_reg && (is_atomic ? (atomic_write && exec_done[e]) :
          (by_wrdata ? (!wrdata_pend_reg && (!is_ptl || snoops_ok) && !(stash_live[e] && rd_pend_reg)) :
          (with_data_reg && snoops_ok)));
      wire mw_needed = is_atomic ? atomic_write : (by_wrdata || with_data_reg);
      wire mw_all_done = (!mw_needed || mw_started_reg) && !mw_fire && !mw_req_reg && !wr_pend_reg;

      // deferred messages
      // The completion of an atomic leaves with its result and does not wait for memory.
      wire comp_fire = comp_deferred_reg && decided_reg && !wrdata_pend_reg && snoops_ok &&
          (is_atomic ? exec_done[e] : mw_all_done) && !exit_held;
      wire compdata_fire = compdata_reg && !rd_pend_reg && !fill_pend_reg && !retry_pend_reg &&
          (!is_atomic || exec_done[e]);
      wire egr2_fire = comp_fire || compdata_fire;

      // stash: CompData to T, T's CompAck and the FINAL op
      // T's CompData and the FINAL take T's answer, the last R beat, T's CompAck and the B in their
      // own port cycle rather than a cycle later from the wait bits, and T's CompData takes WrData too.
      wire entry_written = !fill_pend_reg && !retry_pend_reg && !(wildcard_reg && !wildcard_done_reg);
      wire rd_in_now = !rd_pend_reg || rd_hit;
      wire stash_dat_fire = stash_live[e] && (stash_pulled[e] || stash_pull_now[e]) && !stash_dat_fired_reg &&
          decided_reg && snoops_ok && (!wrdata_pend_reg || wrdata_hit) && rd_in_now && entry_written;
      wire stash_ack_wait = stash_live[e] && stash_pulled[e] && stash_dat_sent_reg && !stash_ack_in_reg;
      wire stash_t_done = stash_answered[e] && (!stash_pulled[e] || stash_ack_in_reg);
      wire stash_t_done_now = (stash_answered[e] && (!stash_pulled[e] || stash_ack_in_reg || stash_ack_hit)) ||
          stash_decline_now[e];
      wire mw_done_now = (!mw_needed || mw_started_reg) && !mw_fire && !mw_req_reg && (!wr_pend_reg || wr_hit);
      wire stash_fin_due = stash_live[e] && final_pend_reg && !hf_wait_reg && decided_reg && stash_t_done_now &&
          snoops_ok && !wrdata_pend_reg && rd_in_now && mw_done_now && entry_written;

      // The last R beat can raise the FINAL in its own cycle when every other wait is already
      // clear in the registers. The report names one tracker, so no pick is needed.
      assign fin_after_rd[e] = stash_live[e] && final_pend_reg && !hf_wait_reg && decided_reg && snoops_ok &&
          !wrdata_pend_reg && mw_all_done && entry_written && !stash_fin_due_reg && rd_pend_reg && stash_t_done;
      assign sf_fast_onehot[e] = rd_hit && fin_after_rd[e];

      // recall done, wildcard broadcast done
      wire rc_fire = kind_recall[e] && !is_exit && decided_reg && !rc_done_sent_reg && snoops_ok && mw_all_done;
      wire wc_fire = wildcard_reg && !wildcard_done_reg && decided_reg && snoops_ok && mw_all_done;

      wire [ERR_W-1:0] data_err = (err_reg == `GHA_ERR_OK) ? `GHA_ERR_DATA : err_reg;
      // The completion of an atomic has left before its B, whose error is only logged.
      // The read of a stash only completes T's line, so its error leaves the requester's err alone.
      // An atomic takes its err from the data buffer's report alone, because owner data can make
      // its line whole without the failed read.
      wire data_bad = (rd_hit && rd_done_err && !stash_live[e] && !is_atomic) ||
          (wr_hit && wr_done_err && !is_atomic) || (wrdata_hit && dat_poison) || (exec_hit && exec_done_err);

      // T's data beats are refused once the stash snoop has left, unless T answered the write's
      // own snoop with data. Those dirty beats can still follow the stash snoop, while any other
      // beat from T then answers the stash snoop.
      wire tgt_refused = stash_live[e] && (stash_snp_sent_reg || stash_snp_hit) && !tgt_data_reg;

      always @(posedge clk) begin
        if (!rst_n || free_hit) begin
          decided_reg <= 1'b0;
          snp_pend_reg <= 1'b0;
          ack_pend_reg <= 1'b0;
          ack_exp_reg <= 1'b0;
          wrdata_exp_reg <= 1'b0;
          wrdata_pend_reg <= 1'b0;
          rd_issued_reg <= 1'b0;
          rd_pend_reg <= 1'b0;
          final_pend_reg <= 1'b0;
          hf_wait_reg <= 1'b0;
          fill_pend_reg <= 1'b0;
          retry_pend_reg <= 1'b0;
          wildcard_reg <= 1'b0;
          wildcard_done_reg <= 1'b0;
          with_data_reg <= 1'b0;
          snpdata_got_reg <= 1'b0;
          from_buf_reg <= 1'b0;
          pass_dirty_reg <= 1'b0;
          mw_started_reg <= 1'b0;
          mw_req_reg <= 1'b0;
          wr_pend_reg <= 1'b0;
          comp_deferred_reg <= 1'b0;
          compdata_reg <= 1'b0;
          egr2_req_reg <= 1'b0;
          rsp_owed_reg <= 2'd0;
          dat_owed_reg <= 1'b0;
          rc_done_sent_reg <= 1'b0;
          rc_done_req_reg <= 1'b0;
          wc_retry_req_reg <= 1'b0;
          dat_state_reg <= {ST_W{1'b0}};
          ack_cnt_reg <= {ACK_W{1'b0}};
          fwd_reg <= 1'b0;
          err_reg <= {ERR_W{1'b0}};
          dbid_req_reg <= 1'b0;
          skip_write_reg <= 1'b0;
          passed_reg <= 1'b0;
          stash_dat_req_reg <= 1'b0;
          stash_dat_fired_reg <= 1'b0;
          stash_dat_owed_reg <= 1'b0;
          stash_dat_sent_reg <= 1'b0;
          stash_ack_in_reg <= 1'b0;
          stash_fin_due_reg <= 1'b0;
          stash_rd_err_reg <= 1'b0;
          stash_snp_sent_reg <= 1'b0;
          tgt_data_reg <= 1'b0;
          tgt_beat_reg <= 1'b0;
        end else begin
          // decision at S5, or a recall started by the miss's own decision
          if (upd_hit) begin
            decided_reg <= 1'b1;
            retry_pend_reg <= upd_retry_pend || upd_wildcard;
          end
          if (rc_hit) begin
            decided_reg   <= !rc_chain;
            fill_pend_reg <= !rc_walk;
          end

          if ((upd_hit && upd_snp_pend) || (rc_hit && rc_snp_sent)) begin
            snp_pend_reg <= 1'b1;
          end else if (snp_hit) begin
            snp_pend_reg <= 1'b0;
          end
          if (snp_hit) begin
            with_data_reg  <= with_data_reg || snp_done_with_data;
            from_buf_reg   <= from_buf_reg || snp_done_from_buf;
            pass_dirty_reg <= pass_dirty_reg || snp_done_pass_dirty;
          end
          if (snpdata_hit) begin
            snpdata_got_reg <= 1'b1;
          end

          if (upd_hit && upd_ack_pend) begin
            ack_pend_reg <= 1'b1;
            ack_exp_reg  <= 1'b1;
          end else if (ack_hit) begin
            ack_pend_reg <= 1'b0;
          end

          if ((upd_hit && upd_wrdata_pend) || append_hit) begin
            wrdata_exp_reg  <= 1'b1;
            wrdata_pend_reg <= 1'b1;
          end else if (wrdata_hit) begin
            wrdata_pend_reg <= 1'b0;
          end

          if (upd_hit && upd_rd_issued) begin
            rd_issued_reg <= 1'b1;
            rd_pend_reg   <= 1'b1;
          end else if (rd_hit) begin
            rd_pend_reg <= 1'b0;
          end
          if (exec_hit) begin
            skip_write_reg <= exec_done_failed && !exec_done_dirty;
          end

          // A head that passes its line writes no memory, and the member that takes it is
          // decided without a pipeline op, as a run needs no read and no snoop.
          if (pass_from_hit) begin
            passed_reg <= 1'b1;
          end
          if (pass_to_hit) begin
            decided_reg <= 1'b1;
          end

          if (upd_hit && upd_final_pend) begin
            final_pend_reg <= 1'b1;
          end else if (head_hit) begin
            final_pend_reg <= 1'b0;
          end
          if (hf_hit || sf_taken[e]) begin
            hf_wait_reg <= 1'b1;
          end else if (head_hit) begin
            hf_wait_reg <= 1'b0;
          end

          if (upd_hit && upd_fill_pend) begin
            fill_pend_reg <= 1'b1;
          end else if (fill_hit) begin
            fill_pend_reg <= 1'b0;
          end

          if (upd_hit && upd_wildcard) begin
            wildcard_reg <= 1'b1;
          end
          // The retry serves the request as a miss, so the broadcast's answers and its write of
          // the dirty data are dropped here. The data buffer slot is cleared behind the retry pick.
          if (wc_fire) begin
            wildcard_done_reg <= 1'b1;
            retry_pend_reg <= 1'b1;
            with_data_reg <= 1'b0;
            snpdata_got_reg <= 1'b0;
            from_buf_reg <= 1'b0;
            pass_dirty_reg <= 1'b0;
          end
          if (wc_fire) begin
            wc_retry_req_reg <= 1'b1;
          end else if (wc_taken[e]) begin
            wc_retry_req_reg <= 1'b0;
          end

          // memory write
          if (mw_fire) begin
            mw_started_reg <= 1'b1;
            mw_req_reg <= 1'b1;
            wr_pend_reg <= 1'b1;
          end else begin
            if (mw_taken[e]) begin
              mw_req_reg <= 1'b0;
            end
            if (wr_hit) begin
              wr_pend_reg <= 1'b0;
            end
            if (wc_fire) begin
              mw_started_reg <= 1'b0;
            end
          end

          // deferred and owed messages
          if (upd_hit && (upd_comp_deferred || upd_compdata)) begin
            comp_deferred_reg <= upd_comp_deferred;
            compdata_reg <= upd_compdata;
            dat_state_reg <= upd_dat_state;
            ack_cnt_reg <= upd_ack_cnt;
            fwd_reg <= upd_fwd;
          end else if (pass_to_hit) begin
            comp_deferred_reg <= (opcode == `GHA_REQ_ATOMIC_STORE);
            compdata_reg <= (opcode != `GHA_REQ_ATOMIC_STORE);
            dat_state_reg <= `GHA_ST_I;
            ack_cnt_reg <= {ACK_W{1'b0}};
            fwd_reg <= 1'b0;
          end else if (egr2_fire) begin
            comp_deferred_reg <= 1'b0;
            compdata_reg <= 1'b0;
          end
          // A data error can come before a later decision: the poisoned operand of an appended
          // atomic, or the failed read of a miss that waits for a retry. That decision keeps it.
          // A failed B of a broadcast's write is only logged, as the request is then served afresh.
          if (upd_hit) begin
            err_reg <= data_bad ? data_err : ((is_atomic || err_reg != `GHA_ERR_OK) ? err_reg : upd_err);
          end else if (data_bad) begin
            err_reg <= data_err;
          end else if (wc_fire) begin
            err_reg <= `GHA_ERR_OK;
          end
          // An appended atomic gets its DBIDResp here, long before its completion can be due,
          // because the completion waits for the operand that the DBIDResp asks for.
          if (append_hit) begin
            dbid_req_reg <= 1'b1;
          end else if (egr2_taken[e]) begin
            dbid_req_reg <= 1'b0;
          end
          if (egr2_fire) begin
            egr2_req_reg <= 1'b1;
          end else if (egr2_taken[e] && !dbid_req_reg) begin
            egr2_req_reg <= 1'b0;
          end
          rsp_owed_reg <= rsp_owed_reg + {1'b0, upd_hit && upd_rsp_now} + {1'b0, comp_fire} +
              {1'b0, append_hit} - {1'b0, rsp_hit};
          if (compdata_fire) begin
            dat_owed_reg <= 1'b1;
          end else if (dat_hit && !stash_dat_owed_reg) begin
            dat_owed_reg <= 1'b0;
          end

          // A stash tracker has no CompData of its own, so its data sent is T's.
          if (stash_dat_fire) begin
            stash_dat_fired_reg <= 1'b1;
            stash_dat_req_reg <= 1'b1;
            stash_dat_owed_reg <= 1'b1;
          end else begin
            if (egr2_taken[e] && stash_dat_only[e]) begin
              stash_dat_req_reg <= 1'b0;
            end
            if (dat_hit && stash_dat_owed_reg) begin
              stash_dat_owed_reg <= 1'b0;
              stash_dat_sent_reg <= 1'b1;
            end
          end
          if (stash_ack_hit) begin
            stash_ack_in_reg <= 1'b1;
          end
          // A StashOnce has no line of its own, so a failed read leaves T's CompData with no good data.
          if (rd_hit && rd_done_err && is_stash_once) begin
            stash_rd_err_reg <= 1'b1;
          end

          // stash snoop sent, T's own answer with data, T's beat on the data port
          if (stash_snp_hit) begin
            stash_snp_sent_reg <= 1'b1;
          end
          if (tgt_resp_hit && stash_live[e] && snp_pend_reg) begin
            tgt_data_reg <= 1'b1;
          end
          tgt_beat_reg <= dat_valid && (dat_src == stash_tgt_arr[e]) && tgt_refused;

          // The due bit is registered ahead of the pick, and an entry taken now must not stay due
          // while its hf_wait is still being set.
          stash_fin_due_reg <= stash_fin_due && !sf_taken[e];

          if (rc_fire) begin
            rc_done_sent_reg <= 1'b1;
            rc_done_req_reg  <= 1'b1;
          end else if (rc_taken[e]) begin
            rc_done_req_reg <= 1'b0;
          end
        end
      end

      assign decided[e] = decided_reg;
      assign snp_pend[e] = snp_pend_reg;
      assign ack_pend[e] = ack_pend_reg;
      assign ack_exp[e] = ack_exp_reg;
      assign final_pend[e] = final_pend_reg;
      assign hf_wait[e] = hf_wait_reg;
      assign fill_pend[e] = fill_pend_reg;
      assign from_buf[e] = from_buf_reg;
      assign pass_dirty[e] = pass_dirty_reg;
      assign rd_issued[e] = rd_issued_reg;
      assign wildcard_done[e] = wildcard_done_reg;
      assign retry_pend[e] = retry_pend_reg;
      assign way_wait[e] = retry_pend_reg && !(wildcard_reg && !wildcard_done_reg);
      assign mw_req[e] = mw_req_reg;
      assign egr2_req[e] = egr2_req_reg || dbid_req_reg || stash_dat_req_reg;
      assign stash_dat_only[e] = stash_dat_req_reg && !egr2_req_reg && !dbid_req_reg;
      assign stash_fin_req[e] = stash_fin_due_reg;
      assign stash_ack_ok[e] = stash_ack_wait && (ack_src == stash_tgt_arr[e]);
      assign stash_ack_in[e] = stash_ack_in_reg;
      assign stash_dat_sent[e] = stash_dat_sent_reg;
      assign stash_dat_bad[e] = stash_rd_err_reg;
      assign stash_tgt_arr[e] = stash_tgt_flat[e*REQ_W+:REQ_W];
      assign stash_txn_arr[e] = stash_txn_flat[e*`GHA_TXN_W+:`GHA_TXN_W];
      assign dbid_req[e] = dbid_req_reg;
      assign atomic_live[e] = busy[e] && is_atomic;
      assign atomic_inputs_in[e] = inputs_in;
      assign rc_done_req[e] = rc_done_req_reg;
      assign wc_retry_req[e] = wc_retry_req_reg;
      assign masked_write[e] = is_ptl && !with_data_reg;
      assign egr2_is_data[e] = dat_owed_reg;
      assign fwd_vec[e] = fwd_reg;
      assign line_arr[e] = line_flat[e*LINE_W+:LINE_W];
      assign src_arr[e] = src_flat[e*REQ_W+:REQ_W];
      assign txn_arr[e] = txn_flat[e*`GHA_TXN_W+:`GHA_TXN_W];
      assign miss_trk_arr[e] = miss_trk_flat[e*TRK_W+:TRK_W];
      assign dat_state_arr[e] = dat_state_reg;
      assign ack_cnt_arr[e] = ack_cnt_reg;
      assign err_arr[e] = err_reg;
      assign owes_message[e] = comp_deferred_reg || compdata_reg || egr2_req_reg || dbid_req_reg ||
          (rsp_owed_reg != 2'd0) || dat_owed_reg || stash_dat_req_reg || stash_dat_owed_reg;
      assign mem_settled[e] = !wrdata_pend_reg && !(with_data_reg && !snpdata_got_reg) && !rd_pend_reg && mw_all_done;
      assign expect_wrdata[e] = wrdata_pend_reg;
      // The refusal is registered from the data port, so it lines up with the beat's decode.
      assign expect_snpdata[e] = (snp_pend_reg || (with_data_reg && !snpdata_got_reg)) && !tgt_beat_reg;

      // Every wait cleared. An entry that is ready stays ready, because
      // nothing is sent to a tracker that waits for nothing.
      assign ready[e] = busy[e] && !closing[e] && decided_reg && !snp_pend_reg && !ack_pend_reg &&
          !wrdata_pend_reg && snoops_ok && !rd_pend_reg && mw_all_done && !final_pend_reg &&
          !hf_wait_reg && !fill_pend_reg && !retry_pend_reg && !(wildcard_reg && !wildcard_done_reg) &&
          !owes_message[e] && (!stash_live[e] || stash_t_done);
    end
  endgenerate

  // memory write: pick, then line lookup
  always @(posedge clk) begin
    if (!rst_n) begin
      mw_sel_valid_reg <= 1'b0;
      mw_sel_trk_reg <= {TRK_W{1'b0}};
      mw_valid <= 1'b0;
      mw_trk <= {TRK_W{1'b0}};
      mw_line <= {LINE_W{1'b0}};
      mw_masked <= 1'b0;
    end else begin
      if (mw_sel_load) begin
        mw_sel_valid_reg <= mw_pick_valid;
        mw_sel_trk_reg   <= mw_pick_index;
      end
      if (mw_out_load) begin
        mw_valid <= mw_sel_valid_reg;
        mw_trk <= mw_sel_trk_reg;
        mw_line <= line_arr[mw_sel_trk_reg];
        mw_masked <= masked_write[mw_sel_trk_reg];
      end
    end
  end

  // T's CompData skips the select register when that stage is empty and the output takes a
  // new message. Its few fields come from the pick's one-hot, so the path stays short.
  wire egr2_stash_direct = egr2_pick_valid && |(egr2_pick_onehot & stash_dat_only) &&
      !egr2_sel_valid_reg && egr2_out_load;
  reg [REQ_W-1:0] direct_tgt;
  reg [`GHA_TXN_W-1:0] direct_txn;
  reg direct_grant_e;
  reg direct_bad;
  integer d;
  always @(*) begin
    direct_tgt = {REQ_W{1'b0}};
    direct_txn = {`GHA_TXN_W{1'b0}};
    direct_grant_e = 1'b0;
    direct_bad = 1'b0;
    for (d = 0; d < N_TRK; d = d + 1) begin
      if (egr2_pick_onehot[d]) begin
        direct_tgt = direct_tgt | stash_tgt_arr[d];
        direct_txn = direct_txn | stash_txn_arr[d];
        direct_grant_e = direct_grant_e | stash_grant_e[d];
        direct_bad = direct_bad | stash_dat_bad[d];
      end
    end
  end

  // deferred Comp and CompData: pick, then fields
  always @(posedge clk) begin
    if (!rst_n) begin
      egr2_sel_valid_reg <= 1'b0;
      egr2_sel_trk_reg <= {TRK_W{1'b0}};
      egr2_sel_dbid_reg <= 1'b0;
      egr2_valid <= 1'b0;
      egr2_kind <= `GHA_EGR_COMP;
      egr2_trk <= {TRK_W{1'b0}};
      egr2_tgt <= {REQ_W{1'b0}};
      egr2_txn_id <= {`GHA_TXN_W{1'b0}};
      egr2_state <= {ST_W{1'b0}};
      egr2_ack_cnt <= {ACK_W{1'b0}};
      egr2_fwd <= 1'b0;
      egr2_err <= {ERR_W{1'b0}};
      egr2_single <= 1'b0;
      egr2_beat <= 1'b0;
      egr2_stash <= 1'b0;
      egr2_sel_stash_reg <= 1'b0;
    end else begin
      if (egr2_sel_load) begin
        egr2_sel_valid_reg <= egr2_pick_valid && !egr2_stash_direct;
        egr2_sel_trk_reg   <= egr2_pick_index;
        egr2_sel_dbid_reg  <= |(egr2_pick_onehot & dbid_req);
        egr2_sel_stash_reg <= |(egr2_pick_onehot & stash_dat_only);
      end
      if (egr2_out_load) begin
        egr2_valid <= egr2_sel_valid_reg || egr2_stash_direct;
        if (egr2_sel_dbid_reg) begin
          egr2_kind <= `GHA_EGR_DBID;
        end else begin
          egr2_kind <= egr2_is_data[egr2_sel_trk_reg] ? `GHA_EGR_COMP_DATA : `GHA_EGR_COMP;
        end
        egr2_trk <= egr2_sel_trk_reg;
        egr2_tgt <= src_arr[egr2_sel_trk_reg];
        egr2_txn_id <= txn_arr[egr2_sel_trk_reg];
        egr2_state <= dat_state_arr[egr2_sel_trk_reg];
        egr2_ack_cnt <= ack_cnt_arr[egr2_sel_trk_reg];
        egr2_fwd <= fwd_vec[egr2_sel_trk_reg];
        egr2_err <= err_arr[egr2_sel_trk_reg];
        egr2_single <= atomic_live[egr2_sel_trk_reg];
        egr2_beat <= atomic_beat[egr2_sel_trk_reg];
        egr2_stash <= egr2_sel_stash_reg;
        // T's CompData. A write stash takes its poison and err from the data buffer in egress.
        if (egr2_sel_stash_reg) begin
          egr2_kind <= `GHA_EGR_COMP_DATA;
          egr2_tgt <= stash_tgt_arr[egr2_sel_trk_reg];
          egr2_txn_id <= stash_txn_arr[egr2_sel_trk_reg];
          egr2_state <= stash_grant_e[egr2_sel_trk_reg] ? `GHA_ST_E : `GHA_ST_S;
          egr2_ack_cnt <= {ACK_W{1'b0}};
          egr2_fwd <= 1'b0;
          egr2_err <= stash_dat_bad[egr2_sel_trk_reg] ? `GHA_ERR_DATA : `GHA_ERR_OK;
          egr2_single <= 1'b0;
          egr2_beat <= 1'b0;
        end
        if (egr2_stash_direct) begin
          egr2_kind <= `GHA_EGR_COMP_DATA;
          egr2_trk <= egr2_pick_index;
          egr2_tgt <= direct_tgt;
          egr2_txn_id <= direct_txn;
          egr2_state <= direct_grant_e ? `GHA_ST_E : `GHA_ST_S;
          egr2_ack_cnt <= {ACK_W{1'b0}};
          egr2_fwd <= 1'b0;
          egr2_err <= direct_bad ? `GHA_ERR_DATA : `GHA_ERR_OK;
          egr2_single <= 1'b0;
          egr2_beat <= 1'b0;
          egr2_stash <= 1'b1;
        end
      end
    end
  end

  // Recall done takes three stages, the miss being looked up through the
  // recall entry.
  always @(posedge clk) begin
    if (!rst_n) begin
      rc_sel_valid_reg <= 1'b0;
      rc_sel_trk_reg <= {TRK_W{1'b0}};
      rc_mid_valid_reg <= 1'b0;
      rc_mid_trk_reg <= {TRK_W{1'b0}};
      rc_mid_miss_reg <= {TRK_W{1'b0}};
      rc_done_valid <= 1'b0;
      rc_done_recall_trk <= {TRK_W{1'b0}};
      rc_done_miss_trk <= {TRK_W{1'b0}};
    end else begin
      rc_sel_valid_reg <= rc_pick_valid;
      rc_sel_trk_reg <= rc_pick_index;
      rc_mid_valid_reg <= rc_sel_valid_reg;
      rc_mid_trk_reg <= rc_sel_trk_reg;
      rc_mid_miss_reg <= miss_trk_arr[rc_sel_trk_reg];
      rc_done_valid <= rc_mid_valid_reg;
      rc_done_recall_trk <= rc_mid_trk_reg;
      rc_done_miss_trk <= rc_mid_miss_reg;
    end
  end

  // retries
  // A finished broadcast also clears its data buffer slot, long before the retry's decision can
  // ask for WrData or a read. A direct retry keeps its slot, whose read has already left.
  always @(posedge clk) begin
    if (!rst_n) begin
      retry_sel_valid_reg <= 1'b0;
      retry_sel_trk_reg <= {TRK_W{1'b0}};
      retry_sel_wild_reg <= 1'b0;
      retry_valid <= 1'b0;
      retry_trk <= {TRK_W{1'b0}};
      slot_reset_valid <= 1'b0;
      slot_reset_trk <= {TRK_W{1'b0}};
    end else begin
      retry_sel_valid_reg <= direct_retry || wc_pick_valid;
      retry_sel_trk_reg <= direct_retry ? upd_trk : wc_pick_index;
      retry_sel_wild_reg <= !direct_retry && wc_pick_valid;
      retry_valid <= retry_sel_valid_reg;
      retry_trk <= retry_sel_trk_reg;
      slot_reset_valid <= retry_sel_wild_reg;
      slot_reset_trk <= retry_sel_trk_reg;
    end
  end

  // unexpected CompAck
  // T's CompAck to a stash is expected only after T's CompData has left.
  wire ack_expected = (ack_pend[ack_trk] || stash_ack_ok[ack_trk]) && busy[ack_trk];
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_error_valid <= 1'b0;
      ack_error_trk   <= {TRK_W{1'b0}};
    end else begin
      ack_error_valid <= ack_valid && !ack_expected;
      ack_error_trk   <= ack_trk;
    end
  end

endmodule
