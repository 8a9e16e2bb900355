// Formal harness for the close pick of gha_trk_chain
`default_nettype none
`include "gha_defs.vh"

module gha_trk_close_formal #(
    parameter N_TRK = 32,
    parameter SF_SETS = 16,
    parameter CHECK = 0,
    parameter READY_DELAY = 0,
    parameter WAKE_DELAY = READY_DELAY,
    parameter UNLINKED_DELAY = READY_DELAY,
    parameter LINE_GAP = 0,
    parameter REUSE_DELAY = 0,
    parameter RC_BASE = 0,
    parameter LINE_BITS = 1,
    parameter SCHEDULE = 0,
    parameter SCHEDULE_START = 16,
    parameter SCHEDULE_HEAD = 10,
    parameter COVER_HOLD = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [N_TRK-1:0] ready,

    // victim recalls
    input wire rc_alloc,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire rc_chain,
    input wire [LINE_BITS-1:0] rc_line_sel
);

  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam LINE_W = `GHA_LINE_W;
  localparam WAIT_W = $clog2(N_TRK + 2);

  // what the run checks
  localparam PROOF = 0;
  localparam COVER = 1;
  localparam PLAIN = 2;
  localparam HOLD = 3;

  wire [N_TRK-1:0] closing;
  wire free_valid;
  wire [TRK_W-1:0] free_trk;

  // Recalls are the only members, which is enough to chain one recall behind another and so
  // to meet a recall wake with a free wake. Requests, handoffs and wake grants are tied off.
  reg [N_TRK-1:0] busy_reg;
  localparam LINES = 1 << LINE_BITS;
  reg [N_TRK*LINE_BITS-1:0] line_sel_reg;
  reg [N_TRK*LINE_W-1:0] line_flat;
  integer t;
  always @(*) begin
    for (t = 0; t < N_TRK; t = t + 1) line_flat[t*LINE_W+:LINE_W] = {{(LINE_W - LINE_BITS) {1'b0}}, line_sel_reg[t*LINE_BITS+:LINE_BITS]};
  end

  wire [LINE_W-1:0] rc_line = {{(LINE_W - LINE_BITS) {1'b0}}, rc_line_sel};

  gha_trk_chain #(
      .N_TRK  (N_TRK),
      .SF_SETS(SF_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s2_valid(1'b0),
      .s2_type({`GHA_OP_TYPE_W{1'b0}}),
      .s2_line({LINE_W{1'b0}}),
      .new_trk({TRK_W{1'b0}}),
      .s3_chained(),
      .busy(busy_reg),
      .line_flat(line_flat),
      .set_flat({(N_TRK * SET_W) {1'b0}}),
      .rc_alloc(rc_alloc),
      .rc_trk(rc_trk),
      .rc_chain(rc_chain),
      .rc_line(rc_line),
      .rc_set({SET_W{1'b0}}),
      .ready(ready),
      .ack_exp({N_TRK{1'b0}}),
      .snp_pend({N_TRK{1'b0}}),
      .ack_pend({N_TRK{1'b0}}),
      .final_pend({N_TRK{1'b0}}),
      .hf_wait({N_TRK{1'b0}}),
      .stash_live({N_TRK{1'b0}}),
      .stash_fin_valid(1'b0),
      .stash_fin_trk({TRK_W{1'b0}}),
      .stash_fin_ready(),
      .snp_done_valid(1'b0),
      .snp_done_trk({TRK_W{1'b0}}),
      .ack_valid(1'b0),
      .ack_trk({TRK_W{1'b0}}),
      .resp_valid(1'b0),
      .resp_one_left({N_TRK{1'b0}}),
      .hf_set_free({N_TRK{1'b0}}),
      .pass_go(1'b0),
      .pass_from({TRK_W{1'b0}}),
      .pass_to({TRK_W{1'b0}}),
      .exec_started({N_TRK{1'b0}}),
      .pass_wait(),
      .has_next(),
      .next_flat(),
      .closing(closing),
      .free_valid(free_valid),
      .free_trk(free_trk),
      .inherit_valid(),
      .inherit_trk(),
      .inherit_from(),
      .hf_req_a(),
      .hf_req_a_trk(),
      .hf_req_b(),
      .hf_req_b_trk(),
      .hf_valid(),
      .hf_type(),
      .hf_trk(),
      .hf_trk2(),
      .hf_line(),
      .hf_set(),
      .hf_grant(1'b0),
      .hf_now(),
      .hf_queue_valid(),
      .hf_queue_set(),
      .wake_valid(),
      .wake_trk(),
      .wake_line(),
      .wake_set(),
      .wake_grant(1'b0),
      .first_live(),
      .evt_append(),
      .evt_handoff()
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // tracker model
  // A recall takes a tracker that holds nothing and keeps it to its free. A linked recall starts
  // when its wake is pushed, and only a started recall can be ready. Any other tracker stands for
  // a request, which is not modelled here, and may be ready at will.
  // The delays are the cycles a recall needs from its start to ready, which stand for the wake op
  // and the recall's own messages: READY_DELAY for a recall woken by a free, WAKE_DELAY for one
  // woken at once because it found no live member, and UNLINKED_DELAY for an unlinked recall,
  // counted from its allocation. A tracker that stands for a request is not ready within
  // REUSE_DELAY cycles of its free, the time a new request needs to be allocated and decided.
  localparam MAX_LINKED = READY_DELAY > WAKE_DELAY ? READY_DELAY : WAKE_DELAY;
  localparam MAX_DELAY = MAX_LINKED > UNLINKED_DELAY ? MAX_LINKED : UNLINKED_DELAY;
  localparam AGE_W = $clog2(MAX_DELAY + 2);
  localparam REUSE_W = $clog2(REUSE_DELAY + 2);
  reg [N_TRK-1:0] begun_reg;
  reg [N_TRK-1:0] unlinked_reg;
  reg [N_TRK-1:0] by_free_reg;
  reg [N_TRK*AGE_W-1:0] begun_age;
  reg [N_TRK*REUSE_W-1:0] reuse_age;
  always @(posedge clk) begin
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (!begun_reg[t]) begun_age[t*AGE_W+:AGE_W] <= 0;
      else if (begun_age[t*AGE_W+:AGE_W] < MAX_DELAY) begun_age[t*AGE_W+:AGE_W] <= begun_age[t*AGE_W+:AGE_W] + 1'b1;

      if (!rst_n) reuse_age[t*REUSE_W+:REUSE_W] <= REUSE_DELAY;
      else if (free_valid && free_trk == t) reuse_age[t*REUSE_W+:REUSE_W] <= 0;
      else if (reuse_age[t*REUSE_W+:REUSE_W] < REUSE_DELAY)
        reuse_age[t*REUSE_W+:REUSE_W] <= reuse_age[t*REUSE_W+:REUSE_W] + 1'b1;

      if (!rst_n || (free_valid && free_trk == t)) begin
        busy_reg[t]  <= 1'b0;
        begun_reg[t] <= 1'b0;
      end else begin
        if (rc_alloc && rc_trk == t) begin
          busy_reg[t] <= 1'b1;
          begun_reg[t] <= !rc_chain;
          unlinked_reg[t] <= !rc_chain;
          line_sel_reg[t*LINE_BITS+:LINE_BITS] <= rc_line_sel;
        end
        if (dut.wake_push && dut.wake_push_trk == t) begin
          begun_reg[t] <= 1'b1;
          by_free_reg[t] <= dut.free_wake;
        end
      end
    end
  end

  // Two recalls of one line come from two ops of its set at S5, which the set interlock keeps
  // at least LINE_GAP cycles apart.
  localparam GAP_W = $clog2(LINE_GAP + 2);
  reg [LINES*GAP_W-1:0] line_gap;
  integer l;
  always @(posedge clk) begin
    for (l = 0; l < LINES; l = l + 1) begin
      if (!rst_n) line_gap[l*GAP_W+:GAP_W] <= LINE_GAP;
      else if (rc_alloc && rc_line_sel == l) line_gap[l*GAP_W+:GAP_W] <= 1;
      else if (line_gap[l*GAP_W+:GAP_W] < LINE_GAP) line_gap[l*GAP_W+:GAP_W] <= line_gap[l*GAP_W+:GAP_W] + 1'b1;
    end
  end

  // An unlinked recall is made only when no tracker holds its line.
  reg rc_line_busy;
  always @(*) begin
    rc_line_busy = 1'b0;
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (busy_reg[t] && line_sel_reg[t*LINE_BITS+:LINE_BITS] == rc_line_sel) rc_line_busy = 1'b1;
    end
  end

  // A closing tracker is not ready, and a ready one stays ready until it closes.
  reg [N_TRK-1:0] ready_last;
  always @(posedge clk) ready_last <= ready & ~closing;

  // The timing assumptions are left out at their zero defaults, so that the proofs get the same
  // model as before them and keep no state for the ages.
  always @(*) begin
    if (!started) assume (!rst_n);
    if (rc_alloc) assume (!busy_reg[rc_trk] && !ready[rc_trk] && !closing[rc_trk] && (rc_chain || !rc_line_busy));
    if (rc_alloc && (LINE_GAP > 0 || RC_BASE > 0))
      assume (line_gap[rc_line_sel*GAP_W+:GAP_W] >= LINE_GAP && rc_trk >= RC_BASE);
    for (t = 0; t < N_TRK; t = t + 1) begin
      assume (!ready[t] || !closing[t]);
      assume (!ready[t] || !busy_reg[t] || (begun_reg[t] && (MAX_DELAY == 0 ||
          begun_age[t*AGE_W+:AGE_W] >= (unlinked_reg[t] ? UNLINKED_DELAY : (by_free_reg[t] ? READY_DELAY : WAKE_DELAY)))));
      if (REUSE_DELAY > 0) assume (!ready[t] || busy_reg[t] || reuse_age[t*REUSE_W+:REUSE_W] >= REUSE_DELAY);
      if (started && rst_n) assume (!ready_last[t] || ready[t] || closing[t]);
    end
  end

  // fixed schedule
  // One run that exceeds the plain bound, given in full so that the solver only confirms it against
  // the assumptions above. Lines are numbered by rc_line_sel, which needs LINE_BITS of 3.
  // * Step 1: recall H of line 0 takes tracker SCHEDULE_HEAD, finds no live member and is woken.
  // * Steps 2 to 5: recalls of lines 1 to 4 take the four recall trackers from RC_BASE and are
  //   woken the same way.
  // * From SCHEDULE_START the last tracker and tracker 0 are ready, and every other tracker i from
  //   SCHEDULE_START + i, one a cycle just ahead of the pick.
  // * Recall A of line 0 takes tracker RC_BASE once it is freed and links behind H.
  // * In the cycle after H's pick, recall C of line 2 takes tracker RC_BASE + 1, which held that
  //   line's recall, finds no live member, and its wake meets the wake of A at H's free.
  localparam STEP_W = 9;
  localparam [TRK_W-1:0] LAST = N_TRK - 1;
  localparam [TRK_W-1:0] HEAD = SCHEDULE_HEAD;
  localparam [TRK_W-1:0] FIRST_FREED = RC_BASE;
  localparam [TRK_W-1:0] SECOND_FREED = RC_BASE + 1;
  reg [STEP_W-1:0] step_reg;
  reg [N_TRK-1:0] closed_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg   <= 1;
      closed_reg <= '0;
    end else begin
      step_reg   <= step_reg + 1'b1;
      closed_reg <= closed_reg | closing;
    end
  end

  wire head_alloc = step_reg == 1;
  wire pool_alloc = step_reg >= 2 && step_reg <= 5;
  wire [TRK_W-1:0] pool_trk = RC_BASE + step_reg - 2;
  wire [LINE_BITS-1:0] pool_line = step_reg - 1;
  wire after_alloc = step_reg == SCHEDULE_START + RC_BASE + 3;
  wire third_alloc = step_reg == SCHEDULE_START + SCHEDULE_HEAD + 1;
  reg [N_TRK-1:0] pool_reg;

  always @(posedge clk) begin
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (!rst_n) pool_reg[t] <= 1'b0;
      else if (pool_alloc && pool_trk == t) pool_reg[t] <= 1'b1;
    end
  end

  always @(*) begin
    if (SCHEDULE != 0 && started) assume (rst_n);
    if (SCHEDULE != 0 && started && rst_n) begin
      assume (rc_alloc == (head_alloc || pool_alloc || after_alloc || third_alloc));
      if (head_alloc) assume (rc_trk == HEAD && rc_chain && rc_line_sel == 0);
      if (pool_alloc) assume (rc_trk == pool_trk && rc_chain && rc_line_sel == pool_line);
      if (after_alloc) assume (rc_trk == FIRST_FREED && rc_chain && rc_line_sel == 0);
      if (third_alloc) assume (rc_trk == SECOND_FREED && rc_chain && rc_line_sel == 2);
      for (t = 0; t < N_TRK; t = t + 1) begin
        if (closed_reg[t] || closing[t]) assume (!ready[t]);
        else if (t == HEAD || pool_reg[t]) assume (ready[t] == (step_reg >= SCHEDULE_START + t));
        else if (busy_reg[t]) assume (!ready[t]);
        else if (t == LAST) assume (ready[t] == (step_reg >= SCHEDULE_START));
        else assume (ready[t] == (step_reg >= SCHEDULE_START + t));
      end
    end
  end

  // A held recall wake stops the close pick. We count the cycles that a ready tracker waits
  // without such a stop, and separately every cycle that it waits.
  wire close_stop = dut.link_held_any;
  reg [N_TRK*WAIT_W-1:0] wait_count;
  reg [N_TRK*WAIT_W-1:0] wait_all;
  always @(posedge clk) begin
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (!rst_n || !ready[t] || closing[t]) begin
        wait_count[t*WAIT_W+:WAIT_W] <= 0;
        wait_all[t*WAIT_W+:WAIT_W]   <= 0;
      end else begin
        if (!close_stop && wait_count[t*WAIT_W+:WAIT_W] != {WAIT_W{1'b1}})
          wait_count[t*WAIT_W+:WAIT_W] <= wait_count[t*WAIT_W+:WAIT_W] + 1'b1;
        if (wait_all[t*WAIT_W+:WAIT_W] != {WAIT_W{1'b1}})
          wait_all[t*WAIT_W+:WAIT_W] <= wait_all[t*WAIT_W+:WAIT_W] + 1'b1;
      end
    end
  end

  // The pick takes the lowest ready entry from a pointer up, and the mask above the last pick
  // holds that pointer. Every cycle that a ready tracker waits without a stop, the pointer moves
  // towards it, so its wait and its distance from the pointer add up to at most N_TRK - 1.
  reg link_fail;
  reg close_late;
  reg close_late_all;
  reg [TRK_W-1:0] close_ptr;
  reg [TRK_W-1:0] distance;
  integer entry;
  always @(*) begin
    link_fail = 1'b0;
    close_late = 1'b0;
    close_late_all = 1'b0;
    close_ptr = 0;
    for (entry = 0; entry < N_TRK; entry = entry + 1) begin
      if (entry < N_TRK - 1 && dut.close_above_reg[entry] && !dut.close_above_reg[entry+1]) link_fail = 1'b1;
      if (!dut.close_above_reg[entry]) close_ptr = entry[TRK_W-1:0] + 1'b1;
    end

    // A tracker closes for exactly the two cycles from its pick to its free, and the close and free
    // registers hold it one-hot.
    if (dut.close_valid_reg && free_valid && dut.close_trk == free_trk) link_fail = 1'b1;
    for (t = 0; t < N_TRK; t = t + 1) begin
      if (dut.close_onehot_reg[t] != (dut.close_valid_reg && dut.close_trk == t)) link_fail = 1'b1;
      if (dut.free_onehot_reg[t] != (free_valid && free_trk == t)) link_fail = 1'b1;
      if (closing[t] != ((dut.close_valid_reg && dut.close_trk == t) || (free_valid && free_trk == t)))
        link_fail = 1'b1;
    end

    // N_TRK is a power of two, so the distance wraps by itself.
    for (t = 0; t < N_TRK; t = t + 1) begin
      distance = t[TRK_W-1:0] - close_ptr;
      if (!closing[t] && {1'b0, wait_count[t*WAIT_W+:WAIT_W]} + distance > N_TRK - 1) link_fail = 1'b1;
      if (wait_count[t*WAIT_W+:WAIT_W] > N_TRK) close_late = 1'b1;
      if (wait_all[t*WAIT_W+:WAIT_W] > N_TRK) close_late_all = 1'b1;
    end
  end

  a_link :
  assert property (@(posedge clk) !rst_n || !started || CHECK != PROOF || !link_fail);

  // a ready tracker is closing within N_TRK cycles without a held recall wake
  a_close_bound :
  assert property (@(posedge clk) !rst_n || !started || CHECK != PROOF || !close_late);

  // held recall wake, and a ready tracker kept from closing by it
  c_held :
  cover property (@(posedge clk) rst_n && CHECK == COVER && dut.link_held_reg != 0);
  c_held_stop :
  cover property (@(posedge clk) rst_n && CHECK == COVER && close_stop && dut.ready_any);

  // every cycle counted, stops included
  a_close_bound_all :
  assert property (@(posedge clk) !rst_n || !started || CHECK != PLAIN || !close_late_all);

  // cycles of the present stop before this one, up to two
  reg [1:0] hold_run;
  always @(posedge clk) begin
    if (!rst_n || !close_stop) hold_run <= 2'd0;
    else if (hold_run != 2'd2) hold_run <= hold_run + 2'd1;
  end

  // From the third cycle of a stop on, a held recall wake is pushed in every cycle.
  a_hold_push :
  assert property (@(posedge clk) !rst_n || !started || CHECK != HOLD || !(close_stop && hold_run == 2'd2 && !dut.link_held_push));

  // A stop that reaches its third cycle. It has a task of its own at 8 trackers, because the search
  // at 32 trackers does not reach it within the limit.
  generate
    if (COVER_HOLD != 0) begin : g_cover_hold
      c_hold_third :
      cover property (@(posedge clk) rst_n && CHECK == COVER && close_stop && hold_run == 2'd2);
    end
  endgenerate

endmodule
