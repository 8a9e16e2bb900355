// Assertions of the same-line chains: one tail and one first live member a
// line, every member woken exactly once
`include "gha_defs.vh"

module gha_trk_chain_checker #(
    parameter N_TRK = 128
) (
    input wire clk,
    input wire rst_n,
    input wire [N_TRK-1:0] busy,
    input wire [N_TRK-1:0] linked,
    input wire [N_TRK*`GHA_LINE_W-1:0] line_flat,
    input wire [N_TRK-1:0] first_live,
    input wire [N_TRK-1:0] closing,
    input wire s3_new,
    input wire [$clog2(N_TRK)-1:0] s3_trk,
    input wire [N_TRK-1:0] s3_match,
    input wire [N_TRK-1:0] tail,
    input wire append,
    input wire rc_alloc,
    input wire rc_chain,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire [`GHA_LINE_W-1:0] rc_line,
    input wire [N_TRK-1:0] rc_sel,
    input wire link_valid_reg,
    input wire [N_TRK-1:0] link_sel_reg,
    input wire link_wake_reg,
    input wire [$clog2(N_TRK)-1:0] link_rc_reg,
    input wire close_valid_reg,
    input wire [$clog2(N_TRK)-1:0] close_trk,
    input wire free_valid,
    input wire [$clog2(N_TRK)-1:0] free_trk,
    input wire free_wake,
    input wire [$clog2(N_TRK)-1:0] free_next,
    input wire handoff_go,
    input wire [$clog2(N_TRK)-1:0] hf_trk2,
    input wire [$clog2(N_TRK+1)-1:0] hf_count,
    input wire [$clog2(N_TRK+1)-1:0] wake_count,
    input wire [$clog2(N_TRK)-1:0] hf_sel,
    input wire pass_go,
    input wire [$clog2(N_TRK)-1:0] pass_from,
    input wire [$clog2(N_TRK)-1:0] pass_to,
    input wire [N_TRK-1:0] ready,
    input wire link_held_any,
    input wire link_held_push,
    input wire link_has_next,
    input wire [$clog2(N_TRK)-1:0] link_next,
    input wire rsp_trigger,
    input wire stash_push,
    input wire [$clog2(N_TRK)-1:0] stash_in_trk,
    input wire stash_hold_valid_reg,
    input wire stash_spill,
    input wire [N_TRK-1:0] stash_live,
    input wire [N_TRK-1:0] snp_armed,
    input wire [N_TRK-1:0] final_pend,
    input wire [N_TRK-1:0] hf_wait,
    input wire hf_grant,
    input wire hf_is_handoff
);

  localparam LINE_W = `GHA_LINE_W;
  localparam TRK_W = $clog2(N_TRK);
  localparam CNT_W = $clog2(N_TRK + 1);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // S3 append and S5 recall link find one place
  a_one_tail :
  assert property (s3_new |-> $onehot0(s3_match & tail));
  a_append_tail :
  assert property (append |-> |(s3_match & tail));
  a_one_link :
  assert property ($onehot0(rc_sel));

  // The member linked last cycle still shows as tail until the link is
  // done. The set interlock keeps a same-line append out of that cycle.
  a_append_linking :
  assert property (append && link_valid_reg |-> !(|(s3_match & tail & link_sel_reg)));

  // two-step end
  a_close_free :
  assert property (close_valid_reg |=> free_valid && (free_trk == $past(close_trk)));
  a_free_closing :
  assert property (free_valid |-> closing[free_trk] && busy[free_trk]);
  a_close_live :
  assert property (close_valid_reg |-> busy[close_trk]);

  // The free wake is worked out in the close cycle, so a closing entry
  // must not hand off.
  a_closing_no_handoff :
  assert property (handoff_go |-> !closing[hf_sel]);

  // Each queue keeps its oldest entry in a head register, so the queue
  // behind it never fills and its tail slot can be written ahead.
  a_hf_depth :
  assert property (hf_count < N_TRK[CNT_W-1:0]);
  a_wake_depth :
  assert property (wake_count < N_TRK[CNT_W-1:0]);

  // Every member starts exactly once: as a new head at S3, as a recall that
  // starts at once, or by a wake, a handoff or a passed line. A free never wakes a started
  // member, and nothing linked is freed without having started. A DomainExit
  // request is never linked.
  reg [N_TRK-1:0] started_reg;
  reg start_twice;
  reg free_unstarted;
  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= {N_TRK{1'b0}};
      start_twice <= 1'b0;
      free_unstarted <= 1'b0;
    end else begin
      start_twice <= 1'b0;
      free_unstarted <= 1'b0;
      if (s3_new && !append) begin
        start_twice <= start_twice | started_reg[s3_trk];
        started_reg[s3_trk] <= 1'b1;
      end
      if (rc_alloc && !rc_chain) begin
        started_reg[rc_trk] <= 1'b1;
      end
      if (free_wake) begin
        start_twice <= start_twice | started_reg[free_next];
        started_reg[free_next] <= 1'b1;
      end
      if (link_wake_reg) begin
        start_twice <= start_twice | started_reg[link_rc_reg];
        started_reg[link_rc_reg] <= 1'b1;
      end
      if (handoff_go) begin
        start_twice <= start_twice | started_reg[hf_trk2];
        started_reg[hf_trk2] <= 1'b1;
      end
      if (pass_go) begin
        start_twice <= start_twice | started_reg[pass_to];
        started_reg[pass_to] <= 1'b1;
      end
      if (free_valid) begin
        free_unstarted <= !started_reg[free_trk] && linked[free_trk];
        started_reg[free_trk] <= 1'b0;
      end
    end
  end

  a_started_once :
  assert property (!start_twice);
  a_free_started :
  assert property (!free_unstarted);

  // One first live member a line. The pairwise compare is kept to the small
  // build to hold simulation time down.
  reg two_heads;
  integer a;
  integer b;
  always @(*) begin
    two_heads = 1'b0;
    if (N_TRK <= 32) begin
      for (a = 0; a < N_TRK; a = a + 1) begin
        for (b = a + 1; b < N_TRK; b = b + 1) begin
          if (first_live[a] && first_live[b] && !(link_valid_reg && ((link_rc_reg == a[TRK_W-1:0]) || (link_rc_reg == b[TRK_W-1:0]))) &&
              (line_flat[a*LINE_W+:LINE_W] == line_flat[b*LINE_W+:LINE_W])) begin
            two_heads = 1'b1;
          end
        end
      end
    end
  end

  a_one_head :
  assert property (!two_heads);

  // Arrival order of the members of each line, taken at S3. A member starts as a new head, by
  // the free of its predecessor or by a handoff. A recall linked behind the first live member of
  // its line takes the place right after it, ahead of the members that wait, and one that finds
  // no live member starts at once.
  reg [N_TRK-1:0] member_reg;
  reg [N_TRK-1:0] began_reg;
  reg [N_TRK-1:0] handed_reg;
  reg [N_TRK-1:0] before_reg[N_TRK];
  wire start_new = s3_new && !append;
  reg [TRK_W-1:0] rc_link_member;
  wire [N_TRK-1:0] rc_onehot = rc_alloc ? ({{(N_TRK - 1) {1'b0}}, 1'b1} << rc_trk) : {N_TRK{1'b0}};
  wire [N_TRK-1:0] new_onehot = s3_new ? ({{(N_TRK - 1) {1'b0}}, 1'b1} << s3_trk) : {N_TRK{1'b0}};
  always @(*) begin
    rc_link_member = '0;
    for (int trk = 0; trk < N_TRK; trk++) begin
      if (rc_sel[trk]) rc_link_member = rc_link_member | trk[TRK_W-1:0];
    end
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      member_reg <= '0;
      began_reg <= '0;
      handed_reg <= '0;
    end else begin
      // A reused index is younger than every member, so its old column goes. A request appended
      // in the cycle of a recall link to the same member ends up behind the recall, and it is
      // younger than the recall in any case.
      if (s3_new) begin
        member_reg[s3_trk] <= 1'b1;
        for (int trk = 0; trk < N_TRK; trk++) before_reg[trk][s3_trk] <= 1'b0;
        before_reg[s3_trk] <= member_reg | rc_onehot;
      end
      if (start_new) began_reg[s3_trk] <= 1'b1;
      if (free_wake) began_reg[free_next] <= 1'b1;
      if (handoff_go) begin
        began_reg[hf_trk2] <= 1'b1;
        handed_reg[hf_sel] <= 1'b1;
      end
      if (pass_go) begin
        began_reg[pass_to] <= 1'b1;
        handed_reg[pass_from] <= 1'b1;
      end
      if (rc_alloc) begin
        member_reg[rc_trk] <= 1'b1;
        if (|rc_sel) begin
          // The member's row can still hold the recall's index from an earlier use of it, so
          // the recall's own bit is cleared.
          before_reg[rc_trk] <= (before_reg[rc_link_member] | rc_sel) & ~new_onehot & ~rc_onehot;
          for (int trk = 0; trk < N_TRK; trk++) begin
            if (trk != rc_trk && !(s3_new && trk == s3_trk)) before_reg[trk][rc_trk] <= before_reg[trk][rc_link_member];
          end
        end else begin
          before_reg[rc_trk] <= member_reg & ~new_onehot;
          for (int trk = 0; trk < N_TRK; trk++) begin
            if (!(s3_new && trk == s3_trk)) before_reg[trk][rc_trk] <= 1'b0;
          end
          began_reg[rc_trk] <= 1'b1;
        end
      end
      if (free_valid) begin
        member_reg[free_trk] <= 1'b0;
        began_reg[free_trk] <= 1'b0;
        handed_reg[free_trk] <= 1'b0;
      end
    end
  end

  // Order faults of this cycle. The assertions read these flags only, because the registers
  // above are not sampled inside a function called from an assertion, and one simulator read
  // them after the edge's own updates, where the starting member already shows as begun.
  reg new_order_fault;
  reg recall_order_fault;
  reg wake_order_fault;
  reg handoff_order_fault;
  reg pass_order_fault;
  always_comb begin
    logic [LINE_W-1:0] other_line;
    new_order_fault = 1'b0;
    recall_order_fault = 1'b0;
    wake_order_fault = free_wake && member_reg[free_next] &&
        (line_flat[free_next*LINE_W+:LINE_W] != line_flat[free_trk*LINE_W+:LINE_W]);
    handoff_order_fault = handoff_go && member_reg[hf_trk2] &&
        (line_flat[hf_trk2*LINE_W+:LINE_W] != line_flat[hf_sel*LINE_W+:LINE_W]);
    pass_order_fault = pass_go && member_reg[pass_to] &&
        (line_flat[pass_to*LINE_W+:LINE_W] != line_flat[pass_from*LINE_W+:LINE_W]);
    for (int other = 0; other < N_TRK; other++) begin
      other_line = line_flat[other*LINE_W+:LINE_W];
      if (member_reg[other] && !began_reg[other]) begin
        if (start_new && other_line == line_flat[s3_trk*LINE_W+:LINE_W]) new_order_fault = 1'b1;
        if (rc_alloc && !(|rc_sel) && other_line == rc_line) recall_order_fault = 1'b1;
        if (free_wake && member_reg[free_next] && before_reg[free_next][other] &&
            other_line == line_flat[free_next*LINE_W+:LINE_W])
          wake_order_fault = 1'b1;
        if (handoff_go && member_reg[hf_trk2] && before_reg[hf_trk2][other] &&
            other_line == line_flat[hf_trk2*LINE_W+:LINE_W])
          handoff_order_fault = 1'b1;
        if (pass_go && member_reg[pass_to] && before_reg[pass_to][other] &&
            other_line == line_flat[pass_to*LINE_W+:LINE_W])
          pass_order_fault = 1'b1;
      end
    end
  end

  a_start_order_new :
  assert property (!new_order_fault);
  a_start_order_recall :
  assert property (!recall_order_fault);
  a_start_order_wake :
  assert property (!wake_order_fault);
  a_start_order_handoff :
  assert property (!handoff_order_fault);
  a_start_order_pass :
  assert property (!pass_order_fault);

  // A recall waits for every transaction of its line that had started by its allocation, a
  // lone atomic under way included. Such a transaction is done once it is ready, closing or
  // freed, or once it has handed off or passed its line. Each recall keeps the transactions it
  // may wait for as a row of tracker bits, and the free of a transaction clears its bit in every
  // row, so a tracker taken again by a later transaction never stands in for the one the
  // recall waits for. The row holds every started member, and the lines are compared at the
  // start from the tracker entries, so the check does not rest on the line the chain was given.
  reg [N_TRK-1:0] recall_reg;
  reg [N_TRK-1:0] waits_for_reg[N_TRK];
  wire [N_TRK-1:0] done_now = ready | closing | handed_reg;
  wire [N_TRK-1:0] free_onehot = free_valid ? ({{(N_TRK - 1) {1'b0}}, 1'b1} << free_trk) : {N_TRK{1'b0}};
  wire [N_TRK-1:0] handoff_onehot = handoff_go ? ({{(N_TRK - 1) {1'b0}}, 1'b1} << hf_sel) : {N_TRK{1'b0}};
  wire [N_TRK-1:0] started_open = member_reg & began_reg & ~done_now & ~free_onehot;

  always @(posedge clk) begin
    if (!rst_n) begin
      recall_reg <= '0;
    end else begin
      for (int trk = 0; trk < N_TRK; trk++) begin
        if (rc_alloc && trk == rc_trk) waits_for_reg[trk] <= started_open;
        else if (free_valid) waits_for_reg[trk] <= waits_for_reg[trk] & ~free_onehot;
      end
      if (free_valid) recall_reg[free_trk] <= 1'b0;
      if (rc_alloc) recall_reg[rc_trk] <= 1'b1;
    end
  end

  // A recall that starts in this cycle while a transaction of its line that it waits for is
  // not done. The member whose free or handoff starts the recall is done by then. A recall that
  // starts at once has no entry line yet, so its own line is used.
  reg recall_live_fault;
  reg [TRK_W-1:0] recall_live_trk;
  always_comb begin
    logic [N_TRK-1:0] open_now;
    logic [LINE_W-1:0] link_line;
    logic [LINE_W-1:0] free_line;
    logic [LINE_W-1:0] handoff_line;
    open_now = ~done_now & ~free_onehot & ~handoff_onehot;
    link_line = line_flat[link_rc_reg*LINE_W+:LINE_W];
    free_line = line_flat[free_next*LINE_W+:LINE_W];
    handoff_line = line_flat[hf_trk2*LINE_W+:LINE_W];
    recall_live_fault = 1'b0;
    recall_live_trk = '0;
    for (int trk = 0; trk < N_TRK; trk++) begin
      if (open_now[trk]) begin
        if (rc_alloc && !rc_chain && started_open[trk] && line_flat[trk*LINE_W+:LINE_W] == rc_line) begin
          recall_live_fault = 1'b1;
          recall_live_trk = rc_trk;
        end
        if (link_wake_reg && recall_reg[link_rc_reg] && waits_for_reg[link_rc_reg][trk] &&
            line_flat[trk*LINE_W+:LINE_W] == link_line) begin
          recall_live_fault = 1'b1;
          recall_live_trk = link_rc_reg;
        end
        if (free_wake && recall_reg[free_next] && waits_for_reg[free_next][trk] &&
            line_flat[trk*LINE_W+:LINE_W] == free_line) begin
          recall_live_fault = 1'b1;
          recall_live_trk = free_next;
        end
        if (handoff_go && recall_reg[hf_trk2] && waits_for_reg[hf_trk2][trk] &&
            line_flat[trk*LINE_W+:LINE_W] == handoff_line) begin
          recall_live_fault = 1'b1;
          recall_live_trk = hf_trk2;
        end
      end
    end
  end

  a_recall_after_live :
  assert property (!recall_live_fault)
  else $error("recall on tracker %0d starts before a started transaction of its line is done", $sampled(recall_live_trk));

  // The member that takes a passed line closes after the member that passed it.
  reg [N_TRK-1:0] pred_open_reg;
  reg [TRK_W-1:0] pred_reg[N_TRK];
  always @(posedge clk) begin
    if (!rst_n) begin
      pred_open_reg <= '0;
    end else begin
      for (int trk = 0; trk < N_TRK; trk++) begin
        if (close_valid_reg && pred_open_reg[trk] && (pred_reg[trk] == close_trk)) pred_open_reg[trk] <= 1'b0;
      end
      if (pass_go) begin
        pred_open_reg[pass_to] <= 1'b1;
        pred_reg[pass_to] <= pass_from;
      end
    end
  end

  a_pass_close_order :
  assert property (close_valid_reg |-> !pred_open_reg[close_trk]);

  // Every member that has not started has an older member of its line that has not handed off.
  // The scan is kept to the small build, as for the head check above.
  reg lost;
  always_comb begin
    lost = 1'b0;
    if (N_TRK <= 32) begin
      for (int trk = 0; trk < N_TRK; trk++) begin
        if (member_reg[trk] && !began_reg[trk]) begin
          lost = 1'b1;
          for (int other = 0; other < N_TRK; other++) begin
            if (member_reg[other] && before_reg[trk][other] && !handed_reg[other] &&
                line_flat[other*LINE_W+:LINE_W] == line_flat[trk*LINE_W+:LINE_W])
              lost = 1'b0;
          end
        end
      end
    end
  end

  a_nothing_lost :
  assert property (!lost);

  // close and recall link proofs, simulation twins

  // A ready tracker is closing within N_TRK cycles in which no recall wake is held. A held wake
  // stops the close pick, so those cycles are not counted. The wait is kept as a counter a
  // tracker rather than as a sequence, which Verilator would build into one state for every
  // cycle of delay of every tracker.
  localparam CLOSE_WAIT_W = $clog2(N_TRK + 2);
  reg [CLOSE_WAIT_W-1:0] close_wait[N_TRK];
  always @(posedge clk) begin
    for (int trk = 0; trk < N_TRK; trk++) begin
      if (!rst_n || !ready[trk] || closing[trk]) close_wait[trk] <= '0;
      else if (!link_held_any && close_wait[trk] != '1) close_wait[trk] <= close_wait[trk] + 1'b1;
    end
  end

  genvar trk_index;
  generate
    for (trk_index = 0; trk_index < N_TRK; trk_index++) begin : g_close_run
      a_close_bound_run :
      assert property (close_wait[trk_index] <= N_TRK[CLOSE_WAIT_W-1:0]);
    end
  endgenerate

  // A stop of the close pick by held recall wakes pushes one of them in every cycle from its
  // third on. Only the frees of the two picks before the stop can still take the push port.
  reg [1:0] hold_run;
  always @(posedge clk) begin
    if (!rst_n || !link_held_any) hold_run <= 2'd0;
    else if (hold_run != 2'd2) hold_run <= hold_run + 2'd1;
  end

  a_hold_push :
  assert property (link_held_any && hold_run == 2'd2 |-> link_held_push);

  // An append and a recall link on the same member in one cycle: the request becomes the recall's successor.
  a_append_link_next :
  assert property (append && rc_alloc && rc_chain && |(rc_sel & s3_match & tail) |=>
      link_valid_reg && link_has_next && link_next == $past(s3_trk));

  // end of close and recall link proofs

  // A stash FINAL pushed with the port idle meets no answer's raise, and is for a live stash that
  // waits for it. A live stash neither arms on its last SnpResp nor hands off.
  a_stash_push_alone :
  assert property (stash_push |-> !rsp_trigger);
  a_stash_push_due :
  assert property (stash_push |-> busy[stash_in_trk] && stash_live[stash_in_trk] && final_pend[stash_in_trk] &&
      (hf_wait[stash_in_trk] || !stash_hold_valid_reg));
  // A held stash FINAL enters the queue in the next cycle, as the lead push when the port is
  // busy again, so the hold never lasts two cycles.
  a_stash_hold_once :
  assert property (stash_hold_valid_reg |=> !stash_hold_valid_reg);
  a_stash_hold_leaves :
  assert property (stash_hold_valid_reg |-> stash_push || stash_spill);
  a_stash_spill_room :
  assert property (stash_spill |-> hf_count < N_TRK[CNT_W-1:0] - 1'b1);
  a_stash_not_armed :
  assert property ((snp_armed & stash_live) == '0);
  a_stash_no_handoff :
  assert property (hf_grant && hf_is_handoff |-> !stash_live[hf_sel]);

endmodule

bind gha_trk_chain gha_trk_chain_checker #(
    .N_TRK(N_TRK)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy),
    .linked(linked),
    .line_flat(line_flat),
    .first_live(first_live),
    .closing(closing),
    .s3_new(s3_new),
    .s3_trk(s3_trk),
    .s3_match(s3_match),
    .tail(tail),
    .append(append),
    .rc_alloc(rc_alloc),
    .rc_chain(rc_chain),
    .rc_trk(rc_trk),
    .rc_line(rc_line),
    .rc_sel(rc_sel),
    .link_valid_reg(link_valid_reg),
    .link_sel_reg(link_sel_reg),
    .link_wake_reg(link_wake_reg),
    .link_rc_reg(link_rc_reg),
    .close_valid_reg(close_valid_reg),
    .close_trk(close_trk),
    .free_valid(free_valid),
    .free_trk(free_trk),
    .free_wake(free_wake),
    .free_next(free_next),
    .handoff_go(handoff_go),
    .hf_trk2(hf_trk2),
    .hf_count(hf_count),
    .wake_count(wake_count),
    .hf_sel(hf_sel),
    .pass_go(pass_go),
    .pass_from(pass_from),
    .pass_to(pass_to),
    .ready(ready),
    .link_held_any(link_held_any),
    .link_held_push(link_held_push),
    .link_has_next(link_has_next),
    .link_next(link_next),
    .rsp_trigger(rsp_trigger),
    .stash_push(stash_push),
    .stash_in_trk(stash_in_trk),
    .stash_hold_valid_reg(stash_hold_valid_reg),
    .stash_spill(stash_spill),
    .stash_live(stash_live),
    .snp_armed(snp_armed),
    .final_pend(final_pend),
    .hf_wait(hf_wait),
    .hf_grant(hf_grant),
    .hf_is_handoff(hf_is_handoff)
);
