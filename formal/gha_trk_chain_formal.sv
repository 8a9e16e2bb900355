// Formal harness for gha_trk_chain
`default_nettype none
`include "gha_defs.vh"

module gha_trk_chain_formal #(
    parameter N_TRK = 4,
    parameter SF_SETS = 16,
    parameter LINE_BITS = 1,
    parameter GROUP = 0,
    parameter CLOSE_BOUND = 4,
    parameter RECALL = 1
) (
    input wire clk,
    input wire rst_n,

    // issue pick
    input wire pick_new,
    input wire [LINE_BITS-1:0] pick_line,
    input wire hf_grant,
    input wire wake_grant,
    input wire [$clog2(N_TRK)-1:0] new_trk,
    input wire pick_walk,

    // victim recalls, and whether both lines share one set
    input wire share_set,
    input wire rc_want,
    input wire [$clog2(N_TRK)-1:0] rc_want_trk,
    input wire [LINE_BITS-1:0] rc_want_line,
    input wire rc_want_chain,

    // decision results and retire events
    input wire decide_ack,
    input wire decide_final,
    input wire decide_snp,
    input wire [N_TRK-1:0] ready,
    input wire snp_done_valid,
    input wire [$clog2(N_TRK)-1:0] snp_done_trk,
    input wire ack_valid,
    input wire [$clog2(N_TRK)-1:0] ack_trk,

    // stashes: accepted at a decision, FINAL raised by the tracker once the stash is done
    input wire decide_stash,
    input wire stash_raise,
    input wire [$clog2(N_TRK)-1:0] stash_raise_trk,

    // atomics: kind at allocation, execute pick, line passed
    input wire new_atomic,
    input wire [N_TRK-1:0] exec_take,
    input wire pass_go,
    input wire [$clog2(N_TRK)-1:0] pass_from,
    input wire [$clog2(N_TRK)-1:0] pass_to
);

  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam LINE_W = `GHA_LINE_W;
  localparam [LINE_W-LINE_BITS-1:0] LINE_HIGH = 0;
  localparam [SET_W-LINE_BITS-1:0] SET_HIGH = 0;

  // op kinds in the pipeline model
  localparam [1:0] KIND_NEW = 2'd0;
  localparam [1:0] KIND_WAKE = 2'd1;
  localparam [1:0] KIND_HF = 2'd2;
  localparam [1:0] KIND_WALK = 2'd3;

  // tracker fields and waits, kept by the harness
  reg [N_TRK-1:0] busy_reg;
  reg [LINE_BITS-1:0] line_reg[0:N_TRK-1];
  reg [N_TRK-1:0] decided_reg;
  reg [N_TRK-1:0] ack_exp_reg;
  reg [N_TRK-1:0] ack_pend_reg;
  reg [N_TRK-1:0] snp_pend_reg;
  reg [N_TRK-1:0] final_pend_reg;
  reg [N_TRK-1:0] hf_wait_reg;
  reg [N_TRK-1:0] stash_reg;
  wire stash_fin_ready;
  wire stash_take = stash_raise && stash_fin_ready;

  reg [N_TRK*LINE_W-1:0] line_flat;
  reg [N_TRK*SET_W-1:0] set_flat;
  integer t;
  always @(*) begin
    for (t = 0; t < N_TRK; t = t + 1) begin
      line_flat[t*LINE_W+:LINE_W] = {LINE_HIGH, line_reg[t]};
      set_flat[t*SET_W+:SET_W] = {SET_HIGH, line_reg[t]};
    end
  end

  localparam ORDER = 0;
  localparam ONCE = 1;
  localparam PROGRESS = 2;
  localparam REACH = 3;
  localparam REACH_LINK = 4;
  localparam REACH_RUN = 5;
  localparam REACH_PASS_APPEND = 6;
  localparam REACH_RUN_RECALL = 7;
  localparam PLACE = 8;
  localparam PROOF = GROUP < REACH || GROUP == PLACE;

  // pipeline S2 to S6, one op a stage
  reg [6:2] stage_valid;
  reg [1:0] stage_kind[2:6];
  reg [LINE_BITS-1:0] stage_line[2:6];
  reg [TRK_W-1:0] stage_trk[2:6];
  reg [TRK_W-1:0] stage_trk2[2:6];
  reg [6:2] stage_handoff;
  reg [6:2] stage_bubble;

  // recall start at S5
  wire rc_alloc;
  wire rc_chain;
  reg share_set_last;

  wire s3_chained;
  wire [N_TRK-1:0] closing;
  wire free_valid;
  wire [TRK_W-1:0] free_trk;
  wire inherit_valid;
  wire [TRK_W-1:0] inherit_trk;
  wire [TRK_W-1:0] inherit_from;
  wire hf_req_a;
  wire [TRK_W-1:0] hf_req_a_trk;
  wire hf_req_b;
  wire [TRK_W-1:0] hf_req_b_trk;
  wire hf_valid;
  wire [`GHA_OP_TYPE_W-1:0] hf_type;
  wire [TRK_W-1:0] hf_trk;
  wire [TRK_W-1:0] hf_trk2;
  wire [LINE_W-1:0] hf_line;
  wire [SET_W-1:0] hf_set;
  wire wake_valid;
  wire [TRK_W-1:0] wake_trk;
  wire [LINE_W-1:0] wake_line;
  wire [SET_W-1:0] wake_set;
  wire [N_TRK-1:0] first_live;
  wire evt_append;
  wire evt_handoff;
  wire [N_TRK-1:0] pass_wait;
  wire [N_TRK-1:0] has_next;
  wire [N_TRK*TRK_W-1:0] next_flat;

  // atomics and their execute picks, kept by the harness
  reg [N_TRK-1:0] atomic_reg;
  reg [N_TRK-1:0] exec_started_reg;

  wire [`GHA_OP_TYPE_W-1:0] s2_type = stage_kind[2] == KIND_NEW ? `GHA_OP_NEW :
      stage_kind[2] == KIND_WAKE ? `GHA_OP_WAKE : stage_handoff[2] ? `GHA_OP_HANDOFF : `GHA_OP_FINAL;

  gha_trk_chain #(
      .N_TRK  (N_TRK),
      .SF_SETS(SF_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s2_valid(stage_valid[2]),
      .s2_type(s2_type),
      .s2_line({LINE_HIGH, stage_line[2]}),
      .new_trk(new_trk),
      .s3_chained(s3_chained),
      .busy(busy_reg),
      .line_flat(line_flat),
      .set_flat(set_flat),
      .rc_alloc(rc_alloc),
      .rc_trk(rc_want_trk),
      .rc_chain(rc_chain),
      .rc_line({LINE_HIGH, rc_want_line}),
      .rc_set({SET_HIGH, rc_want_line}),
      .ready(ready),
      .ack_exp(ack_exp_reg),
      .snp_pend(snp_pend_reg),
      .ack_pend(ack_pend_reg),
      .final_pend(final_pend_reg),
      .hf_wait(hf_wait_reg),
      .stash_live(stash_reg & busy_reg),
      .stash_fin_valid(stash_raise),
      .stash_fin_trk(stash_raise_trk),
      .stash_fin_ready(stash_fin_ready),
      .snp_done_valid(snp_done_valid),
      .snp_done_trk(snp_done_trk),
      .ack_valid(ack_valid),
      .ack_trk(ack_trk),
      .pass_go(pass_go),
      .pass_from(pass_from),
      .pass_to(pass_to),
      .exec_started(exec_started_reg),
      .pass_wait(pass_wait),
      .has_next(has_next),
      .next_flat(next_flat),
      .closing(closing),
      .free_valid(free_valid),
      .free_trk(free_trk),
      .inherit_valid(inherit_valid),
      .inherit_trk(inherit_trk),
      .inherit_from(inherit_from),
      .hf_req_a(hf_req_a),
      .hf_req_a_trk(hf_req_a_trk),
      .hf_req_b(hf_req_b),
      .hf_req_b_trk(hf_req_b_trk),
      .hf_valid(hf_valid),
      .hf_type(hf_type),
      .hf_trk(hf_trk),
      .hf_trk2(hf_trk2),
      .hf_line(hf_line),
      .hf_set(hf_set),
      .hf_grant(hf_grant),
      .wake_valid(wake_valid),
      .wake_trk(wake_trk),
      .wake_line(wake_line),
      .wake_set(wake_set),
      .wake_grant(wake_grant),
      .first_live(first_live),
      .evt_append(evt_append),
      .evt_handoff(evt_handoff)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // S1 pick: one op a cycle, none while a non-bubble op of its line is in S2 to S5
  wire [LINE_BITS-1:0] hf_line_short = hf_line[LINE_BITS-1:0];
  wire [LINE_BITS-1:0] wake_line_short = wake_line[LINE_BITS-1:0];
  wire pick_any = pick_new || hf_grant || wake_grant || pick_walk;
  wire [LINE_BITS-1:0] pick_op_line = hf_grant ? hf_line_short : wake_grant ? wake_line_short : pick_line;
  // A new request may pass the op of the other line in S3, so that it appends at S3 while that
  // op links a recall at S5, possibly behind the same member. This is more than the set interlock
  // allows, and it keeps the case of a request saved as the recall's successor in the proofs.
  reg pick_blocked;
  integer stage;
  always @(*) begin
    pick_blocked = 1'b0;
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      if (stage_valid[stage] && !stage_bubble[stage] && (share_set || stage_line[stage] == pick_op_line) &&
          !(stage == 3 && pick_new && stage_line[stage] != pick_op_line))
        pick_blocked = 1'b1;
    end
  end

  // a ready tracker stays ready until it closes
  reg [N_TRK-1:0] ready_last;
  always @(posedge clk) ready_last <= ready & ~closing;

  always @(*) begin
    if (!started) assume (!rst_n);
    assume ((pick_new + hf_grant + wake_grant + pick_walk) <= 1);
    if (started) assume (share_set == share_set_last);
    assume (RECALL || (!share_set && !pick_walk && !rc_want));
    assume (share_set || !pick_walk);

    assume (!hf_grant || hf_valid);
    assume (!wake_grant || wake_valid);
    assume (!pick_any || !pick_blocked);
    assume (!stage_valid[2] || stage_kind[2] != KIND_NEW || !busy_reg[new_trk]);
    for (t = 0; t < N_TRK; t = t + 1) begin
      assume (!ready[t] || (busy_reg[t] && !closing[t] && decided_reg[t] && !ack_pend_reg[t] &&
          !snp_pend_reg[t] && !final_pend_reg[t] && !hf_wait_reg[t] && !pass_wait[t]));
      if (started && rst_n) assume (!ready_last[t] || ready[t] || closing[t]);
    end
  end

  // pipeline model and waits
  wire s5_new = stage_valid[5] && stage_kind[5] == KIND_NEW && !stage_bubble[5];
  wire s5_wake = stage_valid[5] && stage_kind[5] == KIND_WAKE;
  wire s5_hf = stage_valid[5] && stage_kind[5] == KIND_HF;
  wire decide_valid = s5_new || s5_wake || (s5_hf && stage_handoff[5]);
  wire [TRK_W-1:0] decide_trk = s5_hf ? stage_trk2[5] : stage_trk[5];
  wire s2_alloc = stage_valid[2] && stage_kind[2] == KIND_NEW;

  // A deciding op or a walk op at S5 may start a recall of another line of its set, in a free
  // tracker. A walk recall is always linked. An unlinked recall is decided by its miss at once,
  // and it is only made when no tracker holds its line, because its victim way is not busy.
  wire s5_walk = stage_valid[5] && stage_kind[5] == KIND_WALK;
  assign rc_alloc = rc_want && (decide_valid || s5_walk);
  assign rc_chain = rc_want_chain || s5_walk;
  reg rc_line_busy;
  always @(posedge clk) share_set_last <= share_set;
  always @(*) begin
    rc_line_busy = 1'b0;
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (busy_reg[t] && line_reg[t] == rc_want_line) rc_line_busy = 1'b1;
    end
    if (rc_want) begin
      assume (share_set);
      assume (!busy_reg[rc_want_trk] && !(s2_alloc && new_trk == rc_want_trk));
      assume (s5_walk || rc_want_line != stage_line[5]);
      assume (rc_chain || !rc_line_busy);
    end

    // A request that passed the op in S3 must append if that op makes a recall, and the recall
    // must link.
    if (rc_alloc && stage_valid[3] && stage_kind[3] == KIND_NEW) assume (s3_chained && dut.rc_sel_any);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 0;
      stage_bubble <= 0;
      busy_reg <= 0;
      decided_reg <= 0;
      ack_exp_reg <= 0;
      ack_pend_reg <= 0;
      snp_pend_reg <= 0;
      final_pend_reg <= 0;
      hf_wait_reg <= 0;
      stash_reg <= 0;
      atomic_reg <= 0;
      exec_started_reg <= 0;
    end else begin
      // stages
      stage_valid[2] <= pick_any;
      stage_kind[2] <= hf_grant ? KIND_HF : wake_grant ? KIND_WAKE : pick_walk ? KIND_WALK : KIND_NEW;
      stage_line[2] <= pick_op_line;
      stage_trk[2] <= hf_grant ? hf_trk : wake_trk;
      stage_trk2[2] <= hf_trk2;
      stage_handoff[2] <= hf_grant && hf_type == `GHA_OP_HANDOFF;
      stage_bubble[2] <= 1'b0;
      for (stage = 3; stage <= 6; stage = stage + 1) begin
        stage_valid[stage] <= stage_valid[stage-1];
        stage_kind[stage] <= stage_kind[stage-1];
        stage_line[stage] <= stage_line[stage-1];
        stage_trk[stage] <= stage_trk[stage-1];
        stage_trk2[stage] <= stage_trk2[stage-1];
        stage_handoff[stage] <= stage_handoff[stage-1];
        stage_bubble[stage] <= stage_bubble[stage-1];
      end
      if (s2_alloc) stage_trk[3] <= new_trk;
      if (s3_chained) stage_bubble[4] <= 1'b1;

      // allocation at S2
      if (s2_alloc) begin
        busy_reg[new_trk] <= 1'b1;
        line_reg[new_trk] <= stage_line[2];
        atomic_reg[new_trk] <= new_atomic;
      end

      // decision at S5
      if (decide_valid) begin
        decided_reg[decide_trk] <= 1'b1;
        ack_exp_reg[decide_trk] <= decide_ack;
        ack_pend_reg[decide_trk] <= decide_ack;
        final_pend_reg[decide_trk] <= decide_final;
        snp_pend_reg[decide_trk] <= decide_snp;
        stash_reg[decide_trk] <= decide_stash;
      end
      if (s5_hf) begin
        final_pend_reg[stage_trk[5]] <= 1'b0;
        hf_wait_reg[stage_trk[5]] <= 1'b0;
      end

      // recall allocation, decided at once when it is not linked
      if (rc_alloc) begin
        busy_reg[rc_want_trk] <= 1'b1;
        line_reg[rc_want_trk] <= rc_want_line;
        atomic_reg[rc_want_trk] <= 1'b0;
        stash_reg[rc_want_trk] <= 1'b0;
        if (!rc_chain) begin
          decided_reg[rc_want_trk] <= 1'b1;
          ack_exp_reg[rc_want_trk] <= 1'b0;
          ack_pend_reg[rc_want_trk] <= 1'b0;
          final_pend_reg[rc_want_trk] <= decide_final;
          snp_pend_reg[rc_want_trk] <= decide_snp;
        end
      end

      // answers and handoff requests
      if (ack_valid) ack_pend_reg[ack_trk] <= 1'b0;
      if (snp_done_valid) snp_pend_reg[snp_done_trk] <= 1'b0;
      if (hf_req_a) hf_wait_reg[hf_req_a_trk] <= 1'b1;
      if (hf_req_b) hf_wait_reg[hf_req_b_trk] <= 1'b1;
      if (stash_take) hf_wait_reg[stash_raise_trk] <= 1'b1;

      // execute pick, and a member that takes a passed line is decided without an op
      exec_started_reg <= exec_started_reg | exec_take;
      if (pass_go) decided_reg[pass_to] <= 1'b1;

      if (free_valid) begin
        atomic_reg[free_trk] <= 1'b0;
        exec_started_reg[free_trk] <= 1'b0;
        busy_reg[free_trk] <= 1'b0;
        decided_reg[free_trk] <= 1'b0;
        ack_exp_reg[free_trk] <= 1'b0;
        ack_pend_reg[free_trk] <= 1'b0;
        snp_pend_reg[free_trk] <= 1'b0;
        final_pend_reg[free_trk] <= 1'b0;
        hf_wait_reg[free_trk] <= 1'b0;
        stash_reg[free_trk] <= 1'b0;
      end
    end
  end

  // Model of the chains: the members of each line in S3 arrival order, which of them have
  // started, and which have handed off.
  reg [N_TRK-1:0] member_reg;
  reg [N_TRK-1:0] began_reg;
  reg [N_TRK-1:0] handed_reg;
  reg [N_TRK-1:0] passed_out_reg;
  reg [N_TRK-1:0] passed_in_reg;
  reg [N_TRK-1:0] pass_open_reg;
  reg [TRK_W-1:0] pass_pred_reg[0:N_TRK-1];
  reg [N_TRK*N_TRK-1:0] before_reg;
  // wide enough to count past the bound before it saturates
  localparam WAIT_W = $clog2(CLOSE_BOUND + 2);
  reg [WAIT_W-1:0] wait_count[0:N_TRK-1];
  reg [N_TRK-1:0] pick_seen;
  reg [N_TRK*TRK_W-1:0] pick_trk;

  wire s3_new = stage_valid[3] && stage_kind[3] == KIND_NEW;
  wire [TRK_W-1:0] s3_trk = stage_trk[3];
  wire start_new = s3_new && !s3_chained;
  wire start_handoff = hf_grant && hf_type == `GHA_OP_HANDOFF;

  // A recall linked behind a live member of its line takes the place right after it in the
  // arrival order, ahead of the members that wait. One that finds none starts at once.
  wire rc_linked = rc_alloc && dut.rc_sel_any;
  wire start_recall = rc_alloc && !dut.rc_sel_any;
  reg [TRK_W-1:0] rc_member;
  always @(*) begin
    rc_member = 0;
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (dut.rc_sel[t]) rc_member = rc_member | t[TRK_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      member_reg <= 0;
      began_reg <= 0;
      handed_reg <= 0;
      passed_out_reg <= 0;
      passed_in_reg <= 0;
      pass_open_reg <= 0;
      before_reg <= 0;
      pick_seen <= 0;
      for (t = 0; t < N_TRK; t = t + 1) wait_count[t] <= 0;
    end else begin
      if (s3_new) begin
        member_reg[s3_trk] <= 1'b1;
        for (t = 0; t < N_TRK; t = t + 1) begin
          before_reg[t*N_TRK+s3_trk] <= member_reg[t];
          before_reg[s3_trk*N_TRK+t] <= 1'b0;
        end
      end
      if (start_new) began_reg[s3_trk] <= 1'b1;
      if (rc_alloc) begin
        member_reg[rc_want_trk] <= 1'b1;
        for (t = 0; t < N_TRK; t = t + 1) begin
          if (t == rc_want_trk) begin
            before_reg[t*N_TRK+rc_want_trk] <= 1'b0;
          end else if (rc_linked) begin
            before_reg[t*N_TRK+rc_want_trk] <= before_reg[t*N_TRK+rc_member] || t == rc_member;
            before_reg[rc_want_trk*N_TRK+t] <= before_reg[rc_member*N_TRK+t];
          end else begin
            before_reg[t*N_TRK+rc_want_trk] <= member_reg[t];
            before_reg[rc_want_trk*N_TRK+t] <= 1'b0;
          end
        end
      end
      // A request appended as the recall links is saved as the recall's successor.
      if (s3_new && rc_linked) begin
        before_reg[rc_want_trk*N_TRK+s3_trk] <= 1'b1;
        before_reg[s3_trk*N_TRK+rc_want_trk] <= 1'b0;
      end
      if (start_recall) began_reg[rc_want_trk] <= 1'b1;
      if (inherit_valid) began_reg[inherit_trk] <= 1'b1;
      if (start_handoff) begin
        began_reg[hf_trk2] <= 1'b1;
        handed_reg[hf_trk] <= 1'b1;
      end

      // passed line: the head counts as handed off, and its successor stays open behind it
      for (t = 0; t < N_TRK; t = t + 1) begin
        if (dut.close_valid_reg && pass_open_reg[t] && pass_pred_reg[t] == dut.close_trk) pass_open_reg[t] <= 1'b0;
      end
      if (pass_go) begin
        began_reg[pass_to] <= 1'b1;
        handed_reg[pass_from] <= 1'b1;
        passed_out_reg[pass_from] <= 1'b1;
        passed_in_reg[pass_to] <= 1'b1;
        pass_open_reg[pass_to] <= 1'b1;
        pass_pred_reg[pass_to] <= pass_from;
      end

      if (free_valid) begin
        member_reg[free_trk] <= 1'b0;
        began_reg[free_trk] <= 1'b0;
        handed_reg[free_trk] <= 1'b0;
        passed_out_reg[free_trk] <= 1'b0;
        passed_in_reg[free_trk] <= 1'b0;
        pass_open_reg[free_trk] <= 1'b0;
      end

      // the last N_TRK close picks, newest first
      pick_seen <= {pick_seen[N_TRK-2:0], dut.close_pick_valid};
      pick_trk <= {pick_trk[(N_TRK-1)*TRK_W-1:0], dut.close_pick_index};

      // cycles a tracker has been ready without closing
      for (t = 0; t < N_TRK; t = t + 1) begin
        if (ready[t] && !closing[t] && wait_count[t] != {WAIT_W{1'b1}}) wait_count[t] <= wait_count[t] + 1'b1;
        else if (!ready[t] || closing[t]) wait_count[t] <= 0;
      end
    end
  end

  // A start is in order when every older member of the line has started, and once when the
  // member has not started before.
  reg start_bad;
  reg start_twice;
  integer other;
  task check_start(input [TRK_W-1:0] trk);
    begin
      if (!member_reg[trk] || began_reg[trk]) start_twice = 1'b1;
      for (other = 0; other < N_TRK; other = other + 1) begin
        if (member_reg[other] && before_reg[other*N_TRK+trk] && line_reg[other] == line_reg[trk] &&
            !began_reg[other])
          start_bad = 1'b1;
      end
    end
  endtask

  always @(*) begin
    start_bad = 1'b0;
    start_twice = 1'b0;
    // A new head is younger than every member, and its own row is written in this cycle.
    if (start_new) begin
      if (began_reg[s3_trk]) start_twice = 1'b1;
      for (other = 0; other < N_TRK; other = other + 1) begin
        if (member_reg[other] && line_reg[other] == line_reg[s3_trk] && !began_reg[other]) start_bad = 1'b1;
      end
    end
    if (start_recall) begin
      if (member_reg[rc_want_trk] || began_reg[rc_want_trk]) start_twice = 1'b1;
      for (other = 0; other < N_TRK; other = other + 1) begin
        if (member_reg[other] && line_reg[other] == rc_want_line && !began_reg[other]) start_bad = 1'b1;
      end
    end
    if (inherit_valid) begin
      check_start(inherit_trk);
      if (line_reg[inherit_trk] != line_reg[inherit_from]) start_bad = 1'b1;
    end
    if (start_handoff) begin
      check_start(hf_trk2);
      if (line_reg[hf_trk2] != line_reg[hf_trk]) start_bad = 1'b1;
    end
    if (start_new && inherit_valid && s3_trk == inherit_trk) start_twice = 1'b1;
    if (start_new && start_handoff && s3_trk == hf_trk2) start_twice = 1'b1;
    if (pass_go) begin
      check_start(pass_to);
      if (line_reg[pass_to] != line_reg[pass_from]) start_bad = 1'b1;
      if (start_new && s3_trk == pass_to) start_twice = 1'b1;
      if (start_recall && rc_want_trk == pass_to) start_twice = 1'b1;
      if (inherit_valid && inherit_trk == pass_to) start_twice = 1'b1;
      if (start_handoff && hf_trk2 == pass_to) start_twice = 1'b1;
    end
    if (inherit_valid && start_handoff && inherit_trk == hf_trk2) start_twice = 1'b1;
  end

  // One live head a line, every member that has not started has an older member of its line that
  // has not handed off, and no member is freed before it has started.
  reg two_heads;
  reg lost;
  reg found;
  always @(*) begin
    two_heads = 1'b0;
    lost = 1'b0;
    for (t = 0; t < N_TRK; t = t + 1) begin
      found = 1'b0;
      for (other = 0; other < N_TRK; other = other + 1) begin
        if (other != t && began_reg[t] && began_reg[other] && !closing[t] && !closing[other] &&
            !handed_reg[t] && !handed_reg[other] && line_reg[t] == line_reg[other])
          two_heads = 1'b1;
        if (member_reg[other] && before_reg[other*N_TRK+t] && line_reg[other] == line_reg[t] &&
            !handed_reg[other])
          found = 1'b1;
      end
      if (member_reg[t] && !began_reg[t] && !found) lost = 1'b1;
    end
  end

  wire free_unstarted = free_valid && member_reg[free_trk] && !began_reg[free_trk];

  // Atomics expect no CompAck. The execute pick takes a decided atomic after its final entry write,
  // and the pass goes from a picked member that has not passed yet to its current successor, when
  // that one is an atomic that has not been picked. The result of the head comes after the pass,
  // so the head is not closing then. A recall of the line may still come while a member is picked
  // or holds a passed line (the exit walk's recall of a wildcard way).
  // A stash waits for a FINAL of its own and never for a CompAck. Its FINAL is raised once its
  // snoop answers are in, while it waits for that op and for nothing it has raised already.
  always @(*) begin
    if (decide_valid && decide_stash) assume (decide_final && !decide_ack && !atomic_reg[decide_trk]);
    if (stash_raise) begin
      assume (rst_n);
      assume (busy_reg[stash_raise_trk] && stash_reg[stash_raise_trk] && decided_reg[stash_raise_trk] &&
          final_pend_reg[stash_raise_trk] && !hf_wait_reg[stash_raise_trk] && !snp_pend_reg[stash_raise_trk]);
    end
  end

  always @(*) begin
    assume (!decide_valid || !atomic_reg[decide_trk] || !decide_ack);
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (exec_take[t]) assume (busy_reg[t] && atomic_reg[t] && decided_reg[t] && !final_pend_reg[t]);
    end
    if (pass_go) begin
      assume (rst_n);
      assume (exec_started_reg[pass_from] && !dut.handed_off[pass_from] && !closing[pass_from]);
      assume (has_next[pass_from] && next_flat[pass_from*TRK_W+:TRK_W] == pass_to);
      assume (busy_reg[pass_to] && atomic_reg[pass_to] && !exec_started_reg[pass_to]);
    end
  end

  // A line runs from the pick of its first atomic until the last member that was picked or took a
  // passed line is picked to close. A recall made then must go behind the line's youngest member.
  reg run_line_busy;
  reg run_place_bad;
  always @(*) begin
    run_line_busy = 1'b0;
    run_place_bad = 1'b0;
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (member_reg[t] && line_reg[t] == rc_want_line && (exec_started_reg[t] || passed_in_reg[t]) && !closing[t])
        run_line_busy = 1'b1;
      if (member_reg[t] && line_reg[t] == rc_want_line && before_reg[rc_member*N_TRK+t]) run_place_bad = 1'b1;
    end
    run_place_bad = run_place_bad && rc_linked && run_line_busy;
  end

  reg close_late;
  integer close_ptr;
  always @(*) begin
    close_late = 1'b0;
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (wait_count[t] > CLOSE_BOUND) close_late = 1'b1;
    end
  end

  // Link between the model and the chain state. These checks run in every task and make the
  // properties inductive.
  localparam QUEUE_W = $clog2(N_TRK + 1);
  wire [TRK_W-1:0] hf_rd_ptr = dut.u_hf_queue.rd_ptr_reg;
  wire [QUEUE_W-1:0] hf_count = dut.u_hf_queue.count;
  wire [TRK_W-1:0] wake_rd_ptr = dut.u_wake_queue.rd_ptr_reg;
  wire [QUEUE_W-1:0] wake_count = dut.u_wake_queue.count;

  // queue storage, read at constant indices
  wire [N_TRK*TRK_W-1:0] hf_store;
  wire [N_TRK*TRK_W-1:0] wake_store;
  genvar word;
  generate
    for (word = 0; word < N_TRK; word = word + 1) begin : g_store
      assign hf_store[word*TRK_W+:TRK_W] = dut.u_hf_queue.store_reg[word];
      assign wake_store[word*TRK_W+:TRK_W] = dut.u_wake_queue.store_reg[word];
    end
  endgenerate

  // In the cycle after a recall link, the recall's own links are still being filled in from the
  // saved successor of the member it follows. We take them as done.
  wire [TRK_W-1:0] link_member = dut.link_index;
  wire [TRK_W-1:0] link_recall = dut.link_rc_reg;
  reg [N_TRK-1:0] eff_has_next;
  reg [N_TRK-1:0] eff_tail;
  reg [TRK_W-1:0] eff_next[0:N_TRK-1];
  always @(*) begin
    for (t = 0; t < N_TRK; t = t + 1) begin
      eff_has_next[t] = dut.has_next[t];
      eff_tail[t] = dut.tail[t];
      eff_next[t] = dut.next_arr[t];
      if (dut.link_valid_reg && link_recall == t) begin
        eff_has_next[t] = dut.link_has_next;
        eff_tail[t] = dut.link_tail;
        eff_next[t] = dut.link_next;
      end
      if (dut.link_valid_reg && link_member == t) eff_tail[t] = 1'b0;
    end
  end

  // predecessor links of the entries
  wire [N_TRK-1:0] prev_valid;
  wire [N_TRK*TRK_W-1:0] prev_flat;
  wire [N_TRK-1:0] pass_in;
  generate
    for (word = 0; word < N_TRK; word = word + 1) begin : g_prev
      assign prev_valid[word] = dut.g_entry[word].prev_valid_reg;
      assign prev_flat[word*TRK_W+:TRK_W] = dut.g_entry[word].prev_reg;
      assign pass_in[word] = dut.g_entry[word].pass_in_reg;
    end
  endgenerate

  reg [51:0] link_fail;
  reg [3*N_TRK-1:0] place_counts;
  reg [QUEUE_W+1:0] queued_wakes;
  reg [2:0] place_count;
  reg [2:0] hf_places;
  reg [2:0] pred_count;
  reg [TRK_W-1:0] slot;
  reg pred_live;
  reg [TRK_W-1:0] pred_index;
  always @(*) begin
    link_fail = 0;
    if (hf_count > N_TRK || wake_count > N_TRK) link_fail[1] = 1'b1;
    if (dut.u_hf_queue.wr_ptr_reg[TRK_W-1:0] != hf_rd_ptr + hf_count[TRK_W-1:0]) link_fail[1] = 1'b1;
    if (dut.u_wake_queue.wr_ptr_reg[TRK_W-1:0] != wake_rd_ptr + wake_count[TRK_W-1:0]) link_fail[1] = 1'b1;
    if (dut.close_valid_reg && !closing[dut.close_trk]) link_fail[2] = 1'b1;
    if (free_valid && !closing[free_trk]) link_fail[3] = 1'b1;
    if (dut.close_valid_reg && free_valid && dut.close_trk == free_trk) link_fail[4] = 1'b1;
    if (dut.close_onehot_reg != ({{(N_TRK - 1) {1'b0}}, dut.close_valid_reg} << dut.close_trk) ||
        dut.free_onehot_reg != ({{(N_TRK - 1) {1'b0}}, free_valid} << free_trk))
      link_fail[10] = 1'b1;

    for (int t = 0; t < N_TRK; t = t + 1) begin
      // tracker state
      if (dut.linked[t] != member_reg[t]) link_fail[5] = 1'b1;
      if (member_reg[t] && !busy_reg[t]) link_fail[6] = 1'b1;
      if (busy_reg[t] && !member_reg[t] && !(stage_valid[3] && stage_kind[3] == KIND_NEW && stage_trk[3] == t))
        link_fail[7] = 1'b1;
      if (dut.handed_off[t] != handed_reg[t]) link_fail[8] = 1'b1;
      if (closing[t] && !decided_reg[t]) link_fail[9] = 1'b1;
      if (closing[t] != ((dut.close_valid_reg && dut.close_trk == t) || (free_valid && free_trk == t)))
        link_fail[10] = 1'b1;
      if (handed_reg[t] && !decided_reg[t]) link_fail[11] = 1'b1;
      if ((handed_reg[t] || hf_wait_reg[t]) && ack_pend_reg[t]) link_fail[34] = 1'b1;
      if (handed_reg[t] && !hf_wait_reg[t] && final_pend_reg[t]) link_fail[35] = 1'b1;
      if (closing[t] && (ack_pend_reg[t] || snp_pend_reg[t] || final_pend_reg[t] || hf_wait_reg[t]))
        link_fail[27] = 1'b1;
      if (began_reg[t] && !member_reg[t]) link_fail[12] = 1'b1;
      if (decided_reg[t] && !began_reg[t]) link_fail[13] = 1'b1;
      if ((ack_exp_reg[t] || ack_pend_reg[t] || snp_pend_reg[t] || final_pend_reg[t] || hf_wait_reg[t]) &&
          !decided_reg[t])
        link_fail[14] = 1'b1;
      if (eff_tail[t] != (member_reg[t] && !eff_has_next[t])) link_fail[15] = 1'b1;
      // A successor link stays after a handoff, and is only followed while the member has not handed off.
      if (eff_has_next[t] && !handed_reg[t] && !(member_reg[eff_next[t]] &&
          line_reg[eff_next[t]] == line_reg[t] && before_reg[t*N_TRK+eff_next[t]] &&
          !began_reg[eff_next[t]]))
        link_fail[16] = 1'b1;
      if (eff_has_next[t] && !member_reg[t]) link_fail[17] = 1'b1;

      // every member that has not started has one predecessor, the youngest older member of its line
      pred_count = 0;
      for (int other = 0; other < N_TRK; other = other + 1) begin
        if (eff_has_next[other] && !handed_reg[other] && eff_next[other] == t) pred_count = pred_count + 1'b1;
      end
      if (member_reg[t] && !began_reg[t] && pred_count != 1) link_fail[18] = 1'b1;
      if (pred_count > 1) link_fail[19] = 1'b1;
      for (int other = 0; other < N_TRK; other = other + 1) begin
        if (eff_has_next[other] && !handed_reg[other] && eff_next[other] == t) begin
          for (int third = 0; third < N_TRK; third = third + 1) begin
            if (member_reg[third] && line_reg[third] == line_reg[t] && before_reg[other*N_TRK+third] &&
                before_reg[third*N_TRK+t])
              link_fail[20] = 1'b1;
          end
        end
      end

      // A member's predecessor link is set exactly while a member that has not handed off, or has
      // passed its line, points to it, and was not picked to close before the last cycle. A member
      // that the recall link moves behind the recall still names the member it followed until the
      // link is done.
      pred_live = 1'b0;
      pred_index = 0;
      for (int other = 0; other < N_TRK; other = other + 1) begin
        if (member_reg[other] && eff_has_next[other] && eff_next[other] == t &&
            (!handed_reg[other] || passed_out_reg[other]) &&
            (!closing[other] || (dut.close_valid_reg && dut.close_trk == other))) begin
          pred_live = 1'b1;
          pred_index = other[TRK_W-1:0];
        end
      end
      if (member_reg[t] && !(dut.link_valid_reg && link_recall == t)) begin
        if (prev_valid[t] != pred_live) link_fail[45] = 1'b1;
        if (pred_live && prev_flat[t*TRK_W+:TRK_W] != pred_index &&
            !(dut.link_valid_reg && pred_index == link_recall && prev_flat[t*TRK_W+:TRK_W] == link_member))
          link_fail[46] = 1'b1;
      end

      // arrival order: a total order of the members, and those of a line start in it
      for (int other = 0; other < N_TRK; other = other + 1) begin
        if (other == t && before_reg[t*N_TRK+other]) link_fail[21] = 1'b1;
        if (other != t && member_reg[t] && member_reg[other] &&
            before_reg[t*N_TRK+other] == before_reg[other*N_TRK+t])
          link_fail[22] = 1'b1;
        if (member_reg[t] && member_reg[other] && line_reg[t] == line_reg[other] &&
            before_reg[other*N_TRK+t] && began_reg[t] && !began_reg[other])
          link_fail[23] = 1'b1;
        if (member_reg[t] && member_reg[other] && line_reg[t] == line_reg[other] && before_reg[other*N_TRK+t] &&
            began_reg[t] && !handed_reg[other] && !closing[other])
          link_fail[36] = 1'b1;
        for (int third = 0; third < N_TRK; third = third + 1) begin
          if (member_reg[t] && member_reg[other] && member_reg[third] && before_reg[t*N_TRK+other] &&
              before_reg[other*N_TRK+third] && !before_reg[t*N_TRK+third])
            link_fail[42] = 1'b1;
        end
      end

      // A member that has started and has no decision yet is in exactly one place on its way to it.
      place_count = 0;
      for (int word = 0; word < N_TRK; word = word + 1) begin
        slot = word[TRK_W-1:0] - wake_rd_ptr;
        if ({1'b0, slot} < wake_count && wake_store[word*TRK_W+:TRK_W] == t[TRK_W-1:0])
          place_count = place_count + 1'b1;
      end
      if (dut.wake_head_valid_reg && dut.wake_head_trk_reg == t) place_count = place_count + 1'b1;
      if (dut.link_wake_reg && link_recall == t) place_count = place_count + 1'b1;
      if (dut.link_held_reg[t]) place_count = place_count + 1'b1;
      for (int stage = 2; stage <= 5; stage = stage + 1) begin
        if (stage_valid[stage] && stage_kind[stage] == KIND_WAKE && stage_trk[stage] == t)
          place_count = place_count + 1'b1;
        if (stage_valid[stage] && stage_kind[stage] == KIND_HF && stage_handoff[stage] && stage_trk2[stage] == t)
          place_count = place_count + 1'b1;
        if (stage >= 4 && stage_valid[stage] && stage_kind[stage] == KIND_NEW && !stage_bubble[stage] &&
            stage_trk[stage] == t)
          place_count = place_count + 1'b1;
      end
      place_counts[3*t+:3] = place_count;
      if (place_count != (began_reg[t] && !decided_reg[t])) link_fail[24] = 1'b1;
      if (dut.wake_head_valid_reg && dut.wake_head_trk_reg == t && dut.wake_head_line_reg != {LINE_HIGH, line_reg[t]})
        link_fail[25] = 1'b1;

      // A handoff or finalize request is queued or in the pipeline while the tracker waits for it.
      hf_places = 0;
      for (int word = 0; word < N_TRK; word = word + 1) begin
        slot = word[TRK_W-1:0] - hf_rd_ptr;
        if ({1'b0, slot} < hf_count && hf_store[word*TRK_W+:TRK_W] == t[TRK_W-1:0]) hf_places = hf_places + 1'b1;
      end
      if (dut.hf_head_valid_reg && dut.hf_head_trk_reg == t) hf_places = hf_places + 1'b1;
      if (dut.stash_hold_valid_reg && dut.stash_hold_trk_reg == t) hf_places = hf_places + 1'b1;
      if (handed_reg[t] && hf_places != 0) link_fail[38] = 1'b1;
      for (int stage = 2; stage <= 5; stage = stage + 1) begin
        if (stage_valid[stage] && stage_kind[stage] == KIND_HF && stage_trk[stage] == t) hf_places = hf_places + 1'b1;
      end
      if (hf_places != hf_wait_reg[t]) link_fail[26] = 1'b1;
    end

    // recall link stages
    if (rc_alloc && stage_valid[3] && stage_kind[3] == KIND_NEW && !(s3_chained && dut.rc_sel_any))
      link_fail[47] = 1'b1;
    if (dut.link_valid_reg && (dut.link_wake_reg || !member_reg[link_recall] || began_reg[link_recall] ||
        !member_reg[link_member] || handed_reg[link_member] || dut.link_sel_reg == 0 || (dut.link_sel_reg & (dut.link_sel_reg - 1'b1)) != 0 ||
        line_reg[link_member] != line_reg[link_recall] || eff_next[link_member] != link_recall ||
        !eff_has_next[link_member]))
      link_fail[47] = 1'b1;
    if (dut.link_wake_reg && (!member_reg[link_recall] || !began_reg[link_recall] || decided_reg[link_recall]))
      link_fail[47] = 1'b1;
    if (dut.link_valid_reg && (dut.link_line_reg != {LINE_HIGH, line_reg[link_recall]} ||
        dut.link_set_reg != {SET_HIGH, line_reg[link_recall]}))
      link_fail[47] = 1'b1;
    if (dut.link_wake_reg && (dut.link_line_reg != {LINE_HIGH, line_reg[link_recall]} ||
        dut.link_set_reg != {SET_HIGH, line_reg[link_recall]}))
      link_fail[47] = 1'b1;

    // atomics, execute picks and passed lines
    for (int t = 0; t < N_TRK; t = t + 1) begin
      if (pass_in[t] != passed_in_reg[t]) link_fail[48] = 1'b1;
      if (atomic_reg[t] && (ack_exp_reg[t] || ack_pend_reg[t] || (hf_wait_reg[t] && !final_pend_reg[t]) ||
          !busy_reg[t]))
        link_fail[48] = 1'b1;
      if (passed_in_reg[t] && !(member_reg[t] && began_reg[t] && decided_reg[t] && atomic_reg[t]))
        link_fail[49] = 1'b1;
      if (passed_out_reg[t] && !(member_reg[t] && handed_reg[t] && exec_started_reg[t])) link_fail[49] = 1'b1;
      if (exec_started_reg[t] && !(atomic_reg[t] && decided_reg[t] && !final_pend_reg[t])) link_fail[49] = 1'b1;

      // An atomic expects no CompAck, so its handoff op is a finalize and it hands off only by a pass.
      if (GROUP == PLACE && atomic_reg[t] && handed_reg[t] && !passed_out_reg[t]) link_fail[51] = 1'b1;
      if (passed_out_reg[t] && !closing[t] && !(eff_has_next[t] && member_reg[eff_next[t]] &&
          pass_open_reg[eff_next[t]] && pass_pred_reg[eff_next[t]] == t && line_reg[eff_next[t]] == line_reg[t] &&
          before_reg[t*N_TRK+eff_next[t]]))
        link_fail[50] = 1'b1;
      if (pass_open_reg[t] && (!passed_in_reg[t] || !passed_out_reg[pass_pred_reg[t]])) link_fail[50] = 1'b1;
      if (pass_open_reg[t] != pass_wait[t] || (pass_open_reg[t] && (closing[t] ||
          prev_flat[t*TRK_W+:TRK_W] != pass_pred_reg[t])))
        link_fail[50] = 1'b1;
    end

    // S3 and later stages of new requests
    if (stage_valid[3] && stage_kind[3] == KIND_NEW && !busy_reg[stage_trk[3]]) link_fail[28] = 1'b1;
    if (dut.u_match.s3_new != (stage_valid[3] && stage_kind[3] == KIND_NEW)) link_fail[29] = 1'b1;
    if (dut.u_match.s3_new && dut.u_match.s3_trk != stage_trk[3]) link_fail[30] = 1'b1;
    if (two_heads) link_fail[31] = 1'b1;

    // A tracker picked in the last N_TRK cycles is closing or not yet decided again, so the picks
    // that a waiting tracker has seen are of distinct trackers. Only the progress task needs this,
    // and at the induction depth of the others it is not inductive.
    for (int age = 0; age < N_TRK && GROUP == PROGRESS; age = age + 1) begin
      if (pick_seen[age] && !closing[pick_trk[age*TRK_W+:TRK_W]] && decided_reg[pick_trk[age*TRK_W+:TRK_W]])
        link_fail[43] = 1'b1;
      for (int other_age = age + 1; other_age < N_TRK; other_age = other_age + 1) begin
        if (pick_seen[age] && pick_seen[other_age] && pick_trk[age*TRK_W+:TRK_W] == pick_trk[other_age*TRK_W+:TRK_W])
          link_fail[43] = 1'b1;
      end
    end

    // The close pick is round robin from the entry after the last one picked, so its mask holds
    // the entries from the pointer up. Every cycle that a ready tracker waits, the pointer moves
    // towards it, so its wait and its distance from the pointer add up to at most N_TRK - 1.
    if (GROUP == PROGRESS) begin
      close_ptr = 0;
      for (int entry = 0; entry < N_TRK; entry = entry + 1) begin
        if (entry < N_TRK - 1 && dut.close_above_reg[entry] && !dut.close_above_reg[entry+1])
          link_fail[44] = 1'b1;
        if (!dut.close_above_reg[entry]) close_ptr = entry + 1;
      end
      if (close_ptr == N_TRK) close_ptr = 0;
      for (int t = 0; t < N_TRK; t = t + 1) begin
        if (!closing[t] && int'(wait_count[t]) + ((t - close_ptr + N_TRK) % N_TRK) > N_TRK - 1)
          link_fail[44] = 1'b1;
      end
    end

    // the set interlock, as seen in the stages
    for (int younger = 2; younger <= 6; younger = younger + 1) begin
      for (int older = younger + 1; older <= 6; older = older + 1) begin
        if (stage_valid[younger] && stage_valid[older] && !stage_bubble[older] &&
            (share_set || stage_line[younger] == stage_line[older]) &&
            !(older == younger + 2 && stage_kind[younger] == KIND_NEW && stage_line[younger] != stage_line[older]))
          link_fail[32] = 1'b1;
      end
    end
    if (!RECALL && (share_set || rc_alloc || dut.link_valid_reg || dut.link_wake_reg)) link_fail[39] = 1'b1;
    if (stage_valid[3] && stage_kind[3] == KIND_NEW && member_reg[stage_trk[3]]) link_fail[40] = 1'b1;
    for (int younger = 4; younger <= 5; younger = younger + 1) begin
      if (stage_valid[younger] && stage_kind[younger] == KIND_NEW && (!member_reg[stage_trk[younger]] ||
          (decided_reg[stage_trk[younger]] && !passed_in_reg[stage_trk[younger]]) ||
          (!stage_bubble[younger] && !began_reg[stage_trk[younger]])))
        link_fail[41] = 1'b1;
    end
    for (int younger = 3; younger <= 5; younger = younger + 1) begin
      if (stage_valid[younger] && stage_kind[younger] != KIND_WALK && (!busy_reg[stage_trk[younger]] || line_reg[stage_trk[younger]] != stage_line[younger]))
        link_fail[37] = 1'b1;
    end
    for (int younger = 2; younger <= 6; younger = younger + 1) begin
      if (stage_bubble[younger] && !(stage_valid[younger] && stage_kind[younger] == KIND_NEW && younger >= 4))
        link_fail[33] = 1'b1;
    end

    // every queued wake belongs to some tracker
    queued_wakes = 0;
    for (int t = 0; t < N_TRK; t = t + 1) queued_wakes = queued_wakes + place_counts[3*t+:3];
    if (queued_wakes < wake_count) link_fail[0] = 1'b1;
  end

  a_link :
  assert property (@(posedge clk) !rst_n || !started || !PROOF || link_fail == 0);

  // A stash expects no CompAck, and the raise waiting for the queue is for a stash that waits for
  // its FINAL.
  reg stash_fail;
  always @(*) begin
    stash_fail = 1'b0;
    for (int t = 0; t < N_TRK; t = t + 1) begin
      if (stash_reg[t] && (!busy_reg[t] || ack_exp_reg[t] || ack_pend_reg[t] || atomic_reg[t])) stash_fail = 1'b1;
    end
    if (dut.stash_hold_valid_reg && !(busy_reg[dut.stash_hold_trk_reg] && stash_reg[dut.stash_hold_trk_reg] &&
        final_pend_reg[dut.stash_hold_trk_reg] && hf_wait_reg[dut.stash_hold_trk_reg]))
      stash_fail = 1'b1;
  end

  a_stash :
  assert property (@(posedge clk) !rst_n || !started || !PROOF || !stash_fail);

  // A raise held behind an answer enters the queue or the head in the next cycle, whatever the
  // port carries then. The place count above makes sure it is not lost on the way.
  reg stash_held_last = 1'b0;
  always @(posedge clk) stash_held_last <= rst_n && dut.stash_hold_valid_reg;

  a_stash_hold_bound :
  assert property (@(posedge clk) !rst_n || !started || !PROOF || !(stash_held_last && dut.stash_hold_valid_reg));

  // a stash never hands off
  a_stash_no_handoff :
  assert property (@(posedge clk) !rst_n || !started || !PROOF || !(hf_grant && hf_type == `GHA_OP_HANDOFF &&
      stash_reg[hf_trk]));


  // same-line order by arrival
  a_start_order :
  assert property (@(posedge clk) !rst_n || GROUP != ORDER || !start_bad);

  a_one_head :
  assert property (@(posedge clk) !rst_n || GROUP != ORDER || !two_heads);

  // An append and a recall link on the same member in one cycle: the request becomes the
  // recall's successor.
  reg append_link_last;
  reg [TRK_W-1:0] append_trk_last;
  always @(posedge clk) begin
    append_link_last <= rst_n && rc_alloc && rc_chain && s3_chained && (dut.rc_sel & dut.tail_hit) != 0;
    append_trk_last <= s3_trk;
  end

  a_append_link_next :
  assert property (@(posedge clk) !rst_n || GROUP != ORDER || !append_link_last ||
      (dut.link_valid_reg && dut.link_has_next && dut.link_next == append_trk_last));

  // the member that takes a passed line closes after the one that passed it
  a_pass_close_order :
  assert property (@(posedge clk) !rst_n || GROUP != ORDER || !dut.close_valid_reg ||
      !pass_open_reg[dut.close_trk]);

  // a recall made during a run goes behind the line's last member
  a_run_recall_tail :
  assert property (@(posedge clk) !rst_n || GROUP != PLACE || !run_place_bad);

  // every member starts exactly once and is freed only after it started
  a_start_once :
  assert property (@(posedge clk) !rst_n || GROUP != ONCE || !start_twice);

  a_free_started :
  assert property (@(posedge clk) !rst_n || GROUP != ONCE || !free_unstarted);

  a_nothing_lost :
  assert property (@(posedge clk) !rst_n || GROUP != ONCE || !lost);

  // a ready tracker is closing within CLOSE_BOUND cycles
  a_close_bound :
  assert property (@(posedge clk) !rst_n || GROUP != PROGRESS || !close_late);

  // recall trackers, for the covers
  reg [N_TRK-1:0] recall_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      recall_reg <= 0;
    end else begin
      if (rc_alloc) recall_reg[rc_want_trk] <= 1'b1;
      if (free_valid) recall_reg[free_trk] <= 1'b0;
    end
  end

  generate
    if (GROUP == REACH) begin : g_reach
      // reachability of the starts, run by hand with the reach task
      c_append :
      cover property (@(posedge clk) rst_n && s3_chained);

      c_wake_start :
      cover property (@(posedge clk) rst_n && inherit_valid && member_reg[inherit_trk]);

      c_handoff_start :
      cover property (@(posedge clk) rst_n && start_handoff && member_reg[hf_trk2]);

      c_recall_link :
      cover property (@(posedge clk) rst_n && dut.link_valid_reg && dut.link_has_next);

      c_recall_wake :
      cover property (@(posedge clk) rst_n && dut.link_wake_reg);

      c_recall_handoff :
      cover property (@(posedge clk) rst_n && start_handoff && recall_reg[hf_trk2]);

      c_recall_woken :
      cover property (@(posedge clk) rst_n && inherit_valid && recall_reg[inherit_trk]);

      c_stash_final :
      cover property (@(posedge clk) rst_n && hf_grant && stash_reg[hf_trk]);

      c_stash_final_queued :
      cover property (@(posedge clk) rst_n && dut.stash_push && dut.hf_head_valid_reg);

      // a held raise going in beside an answer's raise, behind a queued op and into an empty head
      c_stash_spill_queued :
      cover property (@(posedge clk) rst_n && dut.stash_spill && dut.rsp_trigger && dut.hf_head_valid_reg);

      c_stash_spill_head :
      cover property (@(posedge clk) rst_n && dut.stash_spill && dut.rsp_trigger && !dut.hf_head_valid_reg &&
          !hf_grant);

      // the two cases of a stale predecessor link
      c_link_handoff :
      cover property (@(posedge clk) rst_n && dut.link_valid_reg && hf_grant && hf_trk == dut.link_index &&
          hf_type == `GHA_OP_HANDOFF);

      c_link_close :
      cover property (@(posedge clk) rst_n && rc_alloc && dut.rc_sel_any && dut.close_pick_valid &&
          (dut.close_pick_onehot & dut.rc_sel & dut.has_next) != 0);

      // a member that waits behind a live member but shows as first live
      reg [N_TRK-1:0] stale_first;
      always @(*) begin
        for (t = 0; t < N_TRK; t = t + 1) begin
          stale_first[t] = 1'b0;
          for (other = 0; other < N_TRK; other = other + 1) begin
            if (dut.first_live[t] && member_reg[other] && other != t && line_reg[other] == line_reg[t] &&
                before_reg[other*N_TRK+t] && !closing[other] && !handed_reg[other])
              stale_first[t] = 1'b1;
          end
        end
      end

      c_stale_first :
      cover property (@(posedge clk) rst_n && stale_first != 0);

      wire first_three_same = (line_flat[0+:LINE_BITS] == line_flat[LINE_W+:LINE_BITS]) &&
          (line_flat[LINE_W+:LINE_BITS] == line_flat[2*LINE_W+:LINE_BITS]);

      c_third_member :
      cover property (@(posedge clk) rst_n && member_reg[0] && member_reg[1] && member_reg[2] &&
          first_three_same && !began_reg[2]);
    end

    // a request appended behind the member that a recall links behind in the same cycle
    if (GROUP == REACH_LINK) begin : g_reach_link
      c_append_link :
      cover property (@(posedge clk) rst_n && rc_alloc && s3_chained && (dut.rc_sel & dut.tail_hit) != 0);
    end

    // a run of three, the second member passing the line it took
    if (GROUP == REACH_RUN) begin : g_reach_run
      c_run_three :
      cover property (@(posedge clk) rst_n && pass_go && passed_in_reg[pass_from]);
    end

    // A recall linked during a run: behind the run's tail, behind a member that took a passed line,
    // behind a picked atomic with no successor, and ahead of a member of the run.
    if (GROUP == REACH_RUN_RECALL) begin : g_reach_run_recall
      reg [N_TRK-1:0] lone_head;
      always @(*) begin
        for (t = 0; t < N_TRK; t = t + 1) begin
          lone_head[t] = exec_started_reg[t] && !passed_in_reg[t] && !has_next[t];
          for (other = 0; other < N_TRK; other = other + 1) begin
            if (other != t && member_reg[other] && line_reg[other] == line_reg[t]) lone_head[t] = 1'b0;
          end
        end
      end

      c_run_tail :
      cover property (@(posedge clk) rst_n && rc_linked && run_line_busy && (dut.rc_sel & dut.tail) != 0);

      c_run_passed_tail :
      cover property (@(posedge clk) rst_n && rc_linked && (dut.rc_sel & dut.tail & passed_in_reg) != 0);

      c_lone_head :
      cover property (@(posedge clk) rst_n && rc_linked && (dut.rc_sel & lone_head) != 0);

      c_run_ahead :
      cover property (@(posedge clk) rst_n && run_place_bad);
    end

    // a pass while a new request is appended behind the member that takes the line
    if (GROUP == REACH_PASS_APPEND) begin : g_reach_pass_append
      c_pass_append :
      cover property (@(posedge clk) rst_n && pass_go && s3_chained && dut.tail_hit[pass_to]);
    end
  endgenerate

endmodule
