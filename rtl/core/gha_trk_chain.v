// Same-line chains: append, recall link, two-step close, wake and handoff
//
// A new request that matches a live tracker at S2 is linked behind the
// chain's tail at S3. A recall of a busy victim is linked at the miss's own
// S5 behind the first live member of the victim's chain, the member whose
// predecessor has closed or handed off, or behind the tail when a started
// atomic leaves the line no such member. Trackers close one a cycle (out of the compare from
// the next cycle) and are freed a cycle later, when the successor linked
// by then is woken. Handoff and finalize requests come from CompAck and the
// last SnpResp, and either can issue in its own port cycle. We work out
// ahead of time which entries such an answer would start and whether their
// set and bank are free, so the port only selects precomputed bits. Both
// op queues keep their oldest entry in registers for the issue pick.
`include "gha_defs.vh"

module gha_trk_chain #(
    parameter N_TRK   = 128,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    // new requests at S2 and S3
    input wire s2_valid,
    input wire [`GHA_OP_TYPE_W-1:0] s2_type,
    input wire [`GHA_LINE_W-1:0] s2_line,
    input wire [$clog2(N_TRK)-1:0] new_trk,
    output wire s3_chained,

    // entries
    input wire [N_TRK-1:0] busy,
    input wire [N_TRK*`GHA_LINE_W-1:0] line_flat,
    input wire [N_TRK*$clog2(SF_SETS)-1:0] set_flat,

    // recall allocated at S5
    input wire rc_alloc,
    input wire [$clog2(N_TRK)-1:0] rc_trk,
    input wire rc_chain,
    input wire [`GHA_LINE_W-1:0] rc_line,
    input wire [$clog2(SF_SETS)-1:0] rc_set,

    // waits
    input wire [N_TRK-1:0] ready,
    input wire [N_TRK-1:0] ack_exp,
    input wire [N_TRK-1:0] snp_pend,
    input wire [N_TRK-1:0] ack_pend,
    input wire [N_TRK-1:0] final_pend,
    input wire [N_TRK-1:0] hf_wait,
    input wire [N_TRK-1:0] stash_live,
    input wire stash_fin_valid,
    input wire [$clog2(N_TRK)-1:0] stash_fin_trk,
    output wire stash_fin_ready,
    input wire snp_done_valid,
    input wire [$clog2(N_TRK)-1:0] snp_done_trk,
    input wire ack_valid,
    input wire [$clog2(N_TRK)-1:0] ack_trk,
    input wire resp_valid,
    input wire [N_TRK-1:0] resp_one_left,
    input wire [N_TRK-1:0] hf_set_free,

    // line passed from an atomic to its atomic successor
    input wire pass_go,
    input wire [$clog2(N_TRK)-1:0] pass_from,
    input wire [$clog2(N_TRK)-1:0] pass_to,
    input wire [N_TRK-1:0] exec_started,
    output wire [N_TRK-1:0] pass_wait,
    output wire [N_TRK-1:0] has_next,
    output wire [N_TRK*$clog2(N_TRK)-1:0] next_flat,

    // close and free
    output wire [N_TRK-1:0] closing,
    output reg free_valid,
    output reg [$clog2(N_TRK)-1:0] free_trk,
    output wire inherit_valid,
    output wire [$clog2(N_TRK)-1:0] inherit_trk,
    output wire [$clog2(N_TRK)-1:0] inherit_from,

    // handoff and finalize requests
    output wire hf_req_a,
    output wire [$clog2(N_TRK)-1:0] hf_req_a_trk,
    output wire hf_req_b,
    output wire [$clog2(N_TRK)-1:0] hf_req_b_trk,

    // op sources
    output wire hf_valid,
    output wire [`GHA_OP_TYPE_W-1:0] hf_type,
    output wire [$clog2(N_TRK)-1:0] hf_trk,
    output wire [$clog2(N_TRK)-1:0] hf_trk2,
    output wire [`GHA_LINE_W-1:0] hf_line,
    output wire [$clog2(SF_SETS)-1:0] hf_set,
    input wire hf_grant,
    output wire hf_now,
    output wire hf_queue_valid,
    output wire [$clog2(SF_SETS)-1:0] hf_queue_set,
    output wire wake_valid,
    output wire [$clog2(N_TRK)-1:0] wake_trk,
    output wire [`GHA_LINE_W-1:0] wake_line,
    output wire [$clog2(SF_SETS)-1:0] wake_set,
    input wire wake_grant,

    output wire [N_TRK-1:0] first_live,
    output wire evt_append,
    output wire evt_handoff
);

  localparam TRK_W = $clog2(N_TRK);
  localparam SET_W = $clog2(SF_SETS);
  localparam LINE_W = `GHA_LINE_W;
  localparam CNT_W = $clog2(N_TRK + 1);

  wire [N_TRK-1:0] linked;
  wire [N_TRK-1:0] tail;
  wire [N_TRK-1:0] handed_off;
  wire [N_TRK-1:0] has_next_save;
  wire [N_TRK*TRK_W-1:0] next_save_flat;

  // entry fields by index
  wire [TRK_W-1:0] next_arr[0:N_TRK-1];
  wire [LINE_W-1:0] line_arr[0:N_TRK-1];
  wire [SET_W-1:0] set_arr[0:N_TRK-1];

  // S2 compare and S3 append
  wire s3_new;
  wire [TRK_W-1:0] s3_trk;
  wire [N_TRK-1:0] s3_match;

  gha_trk_match #(
      .N_TRK(N_TRK)
  ) u_match (
      .clk(clk),
      .rst_n(rst_n),
      .s2_valid(s2_valid),
      .s2_type(s2_type),
      .s2_line(s2_line),
      .new_trk(new_trk),
      .match_en(busy & linked & ~closing & ~handed_off),
      .line_flat(line_flat),
      .s3_new(s3_new),
      .s3_trk(s3_trk),
      .s3_match(s3_match)
  );

  // A chain has one tail, so the masked match is one-hot.
  wire [N_TRK-1:0] tail_hit = s3_match & tail;
  wire append = s3_new && |s3_match;
  wire tail_gone = |(tail_hit & (closing | handed_off));
  reg [TRK_W-1:0] tail_index;
  integer k;
  always @(*) begin
    tail_index = {TRK_W{1'b0}};
    for (k = 0; k < N_TRK; k = k + 1) begin
      if (tail_hit[k]) begin
        tail_index = tail_index | k[TRK_W-1:0];
      end
    end
  end

  assign s3_chained = append;
  assign evt_append = append;

  // close one ready tracker a cycle, free it the cycle after
  // The pick takes the lowest ready entry above the one closed last, and
  // the lowest one when none is above it. A plain lowest-first pick let
  // low entries that keep becoming ready hold a high one back without bound,
  // while this way every ready entry closes within N_TRK cycles.
  //
  // We search the ready entries twice over, masked above the last pick and
  // then whole, so that one prefix OR gives both cases and no select follows
  // it. The pick is registered one-hot, and the closing entry's index is
  // encoded from that register in the close cycle.
  localparam PICK_W = 2 * N_TRK;
  localparam PICK_LEVELS = TRK_W + 1;

  wire close_pick_valid;
  wire [N_TRK-1:0] close_pick_onehot;
  reg close_valid_reg;
  reg [N_TRK-1:0] close_onehot_reg;
  reg [N_TRK-1:0] free_onehot_reg;
  reg [N_TRK-1:0] close_above_reg;
  reg [TRK_W-1:0] close_trk;
  // verilator lint_off UNUSEDSIGNAL
  reg [TRK_W-1:0] close_pick_index;
  // verilator lint_on UNUSEDSIGNAL

  // Every level of the prefix is kept as a net. Left free, synthesis folds the
  // tree into a chain of single bits whenever its own estimate has time for it,
  // and the ideal-clock figure then fails on some 20 cells of that chain.
  wire [PICK_W-1:0] close_req = {ready, ready & close_above_reg};
  (* keep *) wire [(PICK_LEVELS+1)*PICK_W-1:0] close_seen;
  assign close_seen[PICK_W-1:0] = close_req;
  genvar level;
  generate
    for (level = 0; level < PICK_LEVELS; level = level + 1) begin : g_close_prefix
      wire [PICK_W-1:0] seen_in = close_seen[level*PICK_W+:PICK_W];
      assign close_seen[(level+1)*PICK_W+:PICK_W] = seen_in | (seen_in << (1 << level));
    end
  endgenerate

  wire [PICK_W-1:0] close_seen_all = close_seen[PICK_LEVELS*PICK_W+:PICK_W];
  wire [PICK_W-1:0] close_above_wide = close_seen_all << 1;
  wire [PICK_W-1:0] close_pick_wide = close_req & ~close_above_wide;

  // bit N_TRK of the wide mask: some entry above the last pick was ready
  wire close_masked_any = close_above_wide[N_TRK];
  wire ready_any = close_seen_all[PICK_W-1];
  wire [N_TRK-1:0] close_above_next = close_above_wide[N_TRK-1:0] |
      (close_above_wide[PICK_W-1:N_TRK] & {N_TRK{!close_masked_any}});

  // A held recall wake stops the closes, so that the frees behind them
  // leave the wake queue's push port to it within two cycles.
  wire link_held_any;
  assign close_pick_valid  = ready_any && !link_held_any;
  assign close_pick_onehot = (close_pick_wide[N_TRK-1:0] | close_pick_wide[PICK_W-1:N_TRK]) &
      {N_TRK{!link_held_any}};

  always @(posedge clk) begin
    if (!rst_n) begin
      close_above_reg <= {N_TRK{1'b1}};
    end else if (close_pick_valid) begin
      close_above_reg <= close_above_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      close_valid_reg <= 1'b0;
      close_onehot_reg <= {N_TRK{1'b0}};
      free_onehot_reg <= {N_TRK{1'b0}};
      free_valid <= 1'b0;
      free_trk <= {TRK_W{1'b0}};
    end else begin
      close_valid_reg <= close_pick_valid;
      close_onehot_reg <= close_pick_onehot;
      free_onehot_reg <= close_onehot_reg;
      free_valid <= close_valid_reg;
      free_trk <= close_trk;
    end
  end

  // index of the closing entry, and of the pick for the proofs
  integer c;
  always @(*) begin
    close_trk = {TRK_W{1'b0}};
    close_pick_index = {TRK_W{1'b0}};
    for (c = 0; c < N_TRK; c = c + 1) begin
      if (close_onehot_reg[c]) begin
        close_trk = close_trk | c[TRK_W-1:0];
      end
      if (close_pick_onehot[c]) begin
        close_pick_index = close_pick_index | c[TRK_W-1:0];
      end
    end
  end

  // Recall link at S5: compare the victim line against the live entries
  // and take the first live member. The new recall's own links are filled
  // in the next cycle from the saved successor, which nothing reads before.
  // When an S3 append lands on the same member in this cycle, the appended
  // request is saved as that successor, so it ends up behind the recall.
  reg [N_TRK-1:0] rc_line_match;
  integer v;
  always @(*) begin
    for (v = 0; v < N_TRK; v = v + 1) begin
      rc_line_match[v] = line_flat[v*LINE_W+:LINE_W] == rc_line;
    end
  end
  // The compare and its reduction run on early inputs, and the decision's
  // late recall grant only gates their results.
  wire [N_TRK-1:0] rc_live_match = rc_line_match & first_live;
  wire rc_live_any = |rc_live_match;

  // A started atomic is no first live member, and neither is a member that
  // waits behind it, so such a line has none. The recall then goes behind the
  // chain's tail, which is the atomic itself when it is alone. A place nearer
  // the head could fall between two members that pass the line.
  wire [N_TRK-1:0] rc_tail_match = rc_line_match & busy & linked & tail & ~closing & ~handed_off;
  wire rc_tail_any = |rc_tail_match;
  wire [N_TRK-1:0] rc_place = rc_live_any ? rc_live_match : rc_tail_match;

  wire rc_link = rc_alloc && rc_chain;
  wire [N_TRK-1:0] rc_sel = rc_place & {N_TRK{rc_link}};
  wire rc_sel_any = rc_link && (rc_live_any || rc_tail_any);

  reg link_valid_reg;
  reg link_wake_reg;
  reg [N_TRK-1:0] link_sel_reg;
  reg [TRK_W-1:0] link_rc_reg;
  reg [LINE_W-1:0] link_line_reg;
  reg [SET_W-1:0] link_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_valid_reg <= 1'b0;
      link_wake_reg <= 1'b0;
      link_sel_reg <= {N_TRK{1'b0}};
      link_rc_reg <= {TRK_W{1'b0}};
      link_line_reg <= {LINE_W{1'b0}};
      link_set_reg <= {SET_W{1'b0}};
    end else begin
      link_valid_reg <= rc_sel_any;
      link_wake_reg <= rc_link && !rc_live_any && !rc_tail_any;
      link_sel_reg <= rc_sel;
      link_rc_reg <= rc_trk;
      link_line_reg <= rc_line;
      link_set_reg <= rc_set;
    end
  end

  reg [TRK_W-1:0] link_index;
  reg [TRK_W-1:0] link_next;
  integer j;
  always @(*) begin
    link_index = {TRK_W{1'b0}};
    link_next  = {TRK_W{1'b0}};
    for (j = 0; j < N_TRK; j = j + 1) begin
      if (link_sel_reg[j]) begin
        link_index = link_index | j[TRK_W-1:0];
        link_next  = link_next | next_save_flat[j*TRK_W+:TRK_W];
      end
    end
  end
  wire link_has_next = |(link_sel_reg & has_next_save);
  wire link_tail = |(link_sel_reg & tail);
  wire link_pred_closing = close_valid_reg && (close_trk == link_index);

  // handoff and finalize requests
  // A CompAck, or the last SnpResp, to an armed entry raises its request.
  // Arming and the issue checks use registers only, so the response port
  // drives nothing but the selects of a few bits. ack_trk is the HTID of
  // either answer. The gathered snoop results reach the entry a cycle after
  // the SnpResp, which is still two cycles ahead of the op's S5.
  wire [N_TRK-1:0] ack_armed;
  wire [N_TRK-1:0] ack_issue_ok;
  wire [N_TRK-1:0] snp_armed;
  wire [N_TRK-1:0] snp_issue_ok;
  genvar a;
  generate
    for (a = 0; a < N_TRK; a = a + 1) begin : g_arm
      wire snp_same = snp_done_valid && (snp_done_trk == a[TRK_W-1:0]);
      assign ack_armed[a] = busy[a] && ack_pend[a] && !hf_wait[a] &&
          (final_pend[a] ? (!snp_pend[a] || snp_same) : has_next[a]);
      assign ack_issue_ok[a] = ack_armed[a] && hf_set_free[a];
      assign snp_armed[a] = resp_one_left[a] && busy[a] && final_pend[a] && !ack_pend[a] && !hf_wait[a] &&
          !stash_live[a];
      assign snp_issue_ok[a] = snp_armed[a] && hf_set_free[a];
    end
  endgenerate

  wire ack_trigger = ack_valid && ack_armed[ack_trk];
  wire snp_trigger = resp_valid && snp_armed[ack_trk];
  wire rsp_trigger = ack_trigger || snp_trigger;

  // A live stash raises its own FINAL from registers once T and memory are done. The picked
  // request enters the queue at once in a cycle with no answer on the port, and otherwise waits
  // one cycle in a hold register. In that next cycle the held op goes in as the queue's lead
  // push, ahead of whatever the port brings, so answers to other lines cannot keep it out.
  // The tests are on the port's valid bits rather than the answer's raise, which would put the
  // armed lookup in front of the select of the head's set. The op always goes through the head
  // register.
  reg stash_hold_valid_reg;
  reg [TRK_W-1:0] stash_hold_trk_reg;
  reg [SET_W-1:0] stash_hold_set_reg;
  wire port_busy = ack_valid || resp_valid;
  wire stash_in_valid = stash_hold_valid_reg || stash_fin_valid;
  wire [TRK_W-1:0] stash_in_trk = stash_hold_valid_reg ? stash_hold_trk_reg : stash_fin_trk;

  // The picked entry's set is selected by a decoded AND-OR rather than a mux on the index,
  // since it follows the round-robin pick within the cycle.
  reg [SET_W-1:0] stash_fin_set;
  integer m;
  always @(*) begin
    stash_fin_set = {SET_W{1'b0}};
    for (m = 0; m < N_TRK; m = m + 1) begin
      if (stash_fin_trk == m[TRK_W-1:0]) begin
        stash_fin_set = stash_fin_set | set_arr[m];
      end
    end
  end
  wire stash_push = stash_in_valid && !port_busy;
  wire stash_spill = stash_hold_valid_reg && port_busy;
  assign stash_fin_ready = !stash_hold_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stash_hold_valid_reg <= 1'b0;
    end else begin
      stash_hold_valid_reg <= stash_fin_valid && !stash_hold_valid_reg && port_busy;
    end
  end

  always @(posedge clk) begin
    if (!stash_hold_valid_reg) begin
      stash_hold_trk_reg <= stash_fin_trk;
      stash_hold_set_reg <= stash_fin_set;
    end
  end

  // The oldest queued op waits in a head register with its set, so the
  // issue pick compares flops. Behind it is a queue of indices.
  reg hf_head_valid_reg;
  reg [TRK_W-1:0] hf_head_trk_reg;
  reg [SET_W-1:0] hf_head_set_reg;
  wire hf_rest_empty;
  wire [TRK_W-1:0] hf_rest_head;
  // verilator lint_off UNUSEDSIGNAL
  // Queue fill levels are read by the bound checker only.
  wire [CNT_W-1:0] hf_count;
  wire [CNT_W-1:0] wake_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [TRK_W-1:0] hf_sel = hf_head_valid_reg ? hf_head_trk_reg : ack_trk;
  wire hf_is_handoff = ack_exp[hf_sel] && has_next[hf_sel];

  // An op raised with nothing queued and granted at once is never stored.
  wire hf_load = !hf_head_valid_reg || hf_grant;
  wire hf_push = (rsp_trigger || stash_push) && hf_head_valid_reg;
  wire hf_raise_held = (rsp_trigger && !hf_grant) || stash_push;
  wire hf_raise_store = hf_head_valid_reg ? (rsp_trigger || stash_push) : hf_raise_held;

  // A spilled stash op takes an empty head before the answer's op, which then queues.
  wire hf_head_direct = hf_load && hf_rest_empty && !stash_spill;
  wire hf_to_rest = hf_raise_store && !hf_head_direct;
  wire [TRK_W-1:0] hf_push_trk = port_busy ? ack_trk : stash_in_trk;

  // The tail slot is written in every cycle that could push, picked by the port's valid bits
  // alone, or the slot after it behind a spilled stash op. The answer's raise is late and only
  // moves the write pointer. A write without a push lands in a free slot, since every op queued
  // belongs to its own tracker and the head or the hold keeps one of them out of the queue.
  wire hf_tail_write = port_busy || stash_in_valid;

  gha_trk_queue #(
      .WIDTH(TRK_W),
      .DEPTH(N_TRK)
  ) u_hf_queue (
      .clk(clk),
      .rst_n(rst_n),
      .lead_push(stash_spill),
      .lead_data(stash_hold_trk_reg),
      .write(hf_tail_write),
      .push(hf_to_rest),
      .push_data(hf_push_trk),
      .pop(hf_load),
      .pop_data(hf_rest_head),
      .empty(hf_rest_empty),
      .count(hf_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      hf_head_valid_reg <= 1'b0;
    end else if (hf_load) begin
      hf_head_valid_reg <= !hf_rest_empty || stash_spill || hf_push || hf_raise_held;
    end
  end

  // The picked stash's set arrives last, so it goes to the final select.
  wire head_from_pick = hf_rest_empty && !port_busy && !stash_hold_valid_reg;

  always @(posedge clk) begin
    if (hf_load) begin
      if (!hf_rest_empty) begin
        hf_head_trk_reg <= hf_rest_head;
      end else if (stash_hold_valid_reg) begin
        hf_head_trk_reg <= stash_hold_trk_reg;
      end else begin
        hf_head_trk_reg <= hf_push_trk;
      end
      if (head_from_pick) begin
        hf_head_set_reg <= stash_fin_set;
      end else if (!hf_rest_empty) begin
        hf_head_set_reg <= set_arr[hf_rest_head];
      end else begin
        hf_head_set_reg <= stash_hold_valid_reg ? stash_hold_set_reg : set_arr[ack_trk];
      end
    end
  end

  assign hf_req_a = ack_trigger;
  assign hf_req_a_trk = ack_trk;
  assign hf_req_b = snp_trigger;
  assign hf_req_b_trk = ack_trk;

  // The head is checked by the issue stage, an op raised by an answer here.
  assign hf_valid = hf_head_valid_reg || rsp_trigger;
  assign hf_now = !hf_head_valid_reg && ((ack_valid && ack_issue_ok[ack_trk]) || (resp_valid && snp_issue_ok[ack_trk]));
  assign hf_queue_valid = hf_head_valid_reg;
  assign hf_queue_set = hf_head_set_reg;
  assign hf_type = hf_is_handoff ? `GHA_OP_HANDOFF : `GHA_OP_FINAL;
  assign hf_trk = hf_sel;
  assign hf_trk2 = next_arr[hf_sel];
  assign hf_line = line_arr[hf_sel];
  assign hf_set = hf_head_valid_reg ? hf_head_set_reg : set_arr[hf_sel];
  wire handoff_go = hf_grant && hf_is_handoff;
  assign evt_handoff = handoff_go;

  // wake on free, or at once for a recall that found no live member
  // The wake of a free is worked out a cycle ahead from the closing entry,
  // so the free cycle reads registers. Only an S3 append to that entry can
  // still change its successor in the close cycle, and it is taken here.
  wire close_append = append && |(tail_hit & close_onehot_reg);
  reg free_wake_reg;
  reg [TRK_W-1:0] free_next_reg;
  reg [LINE_W-1:0] free_line_reg;
  reg [SET_W-1:0] free_set_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_wake_reg <= 1'b0;
    end else begin
      free_wake_reg <= close_valid_reg && (|(has_next & close_onehot_reg) || close_append) &&
          !(|(handed_off & close_onehot_reg));
    end
  end

  always @(posedge clk) begin
    if (close_valid_reg) begin
      free_next_reg <= close_append ? s3_trk : next_arr[close_trk];
      free_line_reg <= line_arr[close_trk];
      free_set_reg  <= set_arr[close_trk];
    end
  end

  wire free_wake = free_wake_reg;
  wire [TRK_W-1:0] free_next = free_next_reg;

  // The queue takes one wake a cycle, a free's first. A recall wake that
  // meets one is held as a bit of its tracker and pushed, lowest first, in
  // a later cycle without a free wake.
  reg [N_TRK-1:0] link_held_reg;
  wire link_held_pick_any;
  wire [N_TRK-1:0] link_held_onehot;
  wire [TRK_W-1:0] link_held_index;
  // verilator lint_off UNUSEDSIGNAL
  // Held wakes go lowest first, with no mask above.
  wire [N_TRK-1:0] link_held_above;
  // verilator lint_on UNUSEDSIGNAL

  gha_trk_pick #(
      .N(N_TRK)
  ) u_link_held_pick (
      .req(link_held_reg),
      .valid(link_held_pick_any),
      .onehot(link_held_onehot),
      .above(link_held_above),
      .index(link_held_index)
  );

  assign link_held_any = link_held_pick_any;
  wire link_held_push = !free_wake && link_held_any;
  wire link_new_push = !free_wake && !link_held_any && link_wake_reg;
  wire link_new_hold = link_wake_reg && !link_new_push;
  wire [N_TRK-1:0] link_new_onehot = {{(N_TRK - 1) {1'b0}}, 1'b1} << link_rc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      link_held_reg <= {N_TRK{1'b0}};
    end else begin
      link_held_reg <= (link_held_reg & ~(link_held_push ? link_held_onehot : {N_TRK{1'b0}})) |
          (link_new_hold ? link_new_onehot : {N_TRK{1'b0}});
    end
  end

  wire wake_push = free_wake || link_held_push || link_new_push;
  wire [TRK_W-1:0] wake_push_trk = free_wake ? free_next : (link_held_push ? link_held_index : link_rc_reg);

  // The queue holds tracker indices only. The oldest wake waits in a head
  // register with its line and set, loaded from the queue, or straight from
  // a free or a new recall wake when the queue is empty, so the issue pick
  // reads flops.
  wire wake_empty;
  wire [TRK_W-1:0] wake_queue_head;
  reg wake_head_valid_reg;
  reg [TRK_W-1:0] wake_head_trk_reg;
  reg [LINE_W-1:0] wake_head_line_reg;
  reg [SET_W-1:0] wake_head_set_reg;

  wire wake_load = !wake_head_valid_reg || wake_grant;
  wire wake_direct = wake_load && wake_empty && (free_wake || link_new_push);

  gha_trk_queue #(
      .WIDTH(TRK_W),
      .DEPTH(N_TRK)
  ) u_wake_queue (
      .clk(clk),
      .rst_n(rst_n),
      .lead_push(1'b0),
      .lead_data({TRK_W{1'b0}}),
      .write(wake_push),
      .push(wake_push && !wake_direct),
      .push_data(wake_push_trk),
      .pop(wake_load && !wake_empty),
      .pop_data(wake_queue_head),
      .empty(wake_empty),
      .count(wake_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wake_head_valid_reg <= 1'b0;
    end else if (wake_load) begin
      wake_head_valid_reg <= !wake_empty || wake_direct;
    end
  end

  // a woken member has the line and set of the entry that wakes it
  always @(posedge clk) begin
    if (wake_load) begin
      if (!wake_empty) begin
        wake_head_trk_reg  <= wake_queue_head;
        wake_head_line_reg <= line_arr[wake_queue_head];
        wake_head_set_reg  <= set_arr[wake_queue_head];
      end else if (free_wake) begin
        wake_head_trk_reg  <= free_next;
        wake_head_line_reg <= free_line_reg;
        wake_head_set_reg  <= free_set_reg;
      end else begin
        wake_head_trk_reg  <= link_rc_reg;
        wake_head_line_reg <= link_line_reg;
        wake_head_set_reg  <= link_set_reg;
      end
    end
  end

  assign wake_valid = wake_head_valid_reg;
  assign wake_trk = wake_head_trk_reg;
  assign wake_line = wake_head_line_reg;
  assign wake_set = wake_head_set_reg;

  assign inherit_valid = free_wake;
  assign inherit_trk = free_next;
  assign inherit_from = free_trk;

  // per-entry chain state
  genvar e;
  generate
    for (e = 0; e < N_TRK; e = e + 1) begin : g_entry
      wire [TRK_W-1:0] index = e[TRK_W-1:0];
      wire free_hit = free_valid && (free_trk == index);
      wire new_hit = s3_new && (s3_trk == index);
      wire rc_hit = rc_alloc && (rc_trk == index);
      wire link_rc_hit = link_valid_reg && (link_rc_reg == index);
      wire handoff_hit = handoff_go && (hf_sel == index);
      wire pass_from_hit = pass_go && (pass_from == index);
      wire pass_to_hit = pass_go && (pass_to == index);
      wire tail_append = append && tail_hit[e];

      reg linked_reg;
      reg tail_reg;
      reg has_next_reg;
      reg [TRK_W-1:0] next_reg;
      reg prev_valid_reg;
      reg [TRK_W-1:0] prev_reg;
      reg handed_off_reg;
      reg has_next_save_reg;
      reg [TRK_W-1:0] next_save_reg;
      reg pass_in_reg;

      // predecessor closed last cycle or handed off now
      wire prev_closed = close_valid_reg && (prev_reg == close_trk);
      wire prev_handoff = handoff_go && (hf_trk2 == index);
      wire prev_relink = link_valid_reg && (prev_reg == link_index) && !link_rc_hit;

      always @(posedge clk) begin
        if (!rst_n || free_hit) begin
          linked_reg <= 1'b0;
          tail_reg <= 1'b0;
          has_next_reg <= 1'b0;
          prev_valid_reg <= 1'b0;
          handed_off_reg <= 1'b0;
          has_next_save_reg <= 1'b0;
          pass_in_reg <= 1'b0;
        end else begin
          // A head that passes its line counts as handed off, so its free wakes nobody. The
          // member that takes the line keeps its link, so it closes after its predecessor.
          if (handoff_hit || pass_from_hit) begin
            handed_off_reg <= 1'b1;
          end
          if (pass_to_hit) begin
            pass_in_reg <= 1'b1;
          end

          // The link to a predecessor is dropped in the cycle after its
          // close pick, a cycle before its free, or as it hands off, so a
          // reused index can never be taken for it. A new link below
          // overrides the drop, which saw the old pointer.
          if (prev_closed || prev_handoff) begin
            prev_valid_reg <= 1'b0;
          end

          // new request at S3: head of its line, or behind the tail
          if (new_hit) begin
            linked_reg <= 1'b1;
            tail_reg <= 1'b1;
            has_next_reg <= 1'b0;
            prev_valid_reg <= append && !tail_gone;
          end
          if (tail_append) begin
            tail_reg <= 1'b0;
            has_next_reg <= 1'b1;
          end

          // recall allocated at S5
          if (rc_hit) begin
            linked_reg <= 1'b1;
            has_next_reg <= 1'b0;
            tail_reg <= !rc_sel_any;
            prev_valid_reg <= rc_sel_any;
          end
          if (rc_sel[e]) begin
            has_next_save_reg <= has_next_reg || tail_append;
            has_next_reg <= 1'b1;
          end

          // recall link completed
          if (link_rc_hit) begin
            has_next_reg <= link_has_next;
            tail_reg <= link_tail;
          end
          if (link_valid_reg && link_sel_reg[e]) begin
            tail_reg <= 1'b0;
          end

          // A handoff to this recall in the link cycle drops the link it completes.
          if (link_rc_hit) begin
            prev_valid_reg <= !link_pred_closing && !prev_handoff;
          end
          if (prev_valid_reg && prev_relink) begin
            prev_valid_reg <= 1'b1;
          end
        end
      end

      // link fields
      always @(posedge clk) begin
        if (new_hit) begin
          prev_reg <= tail_index;
        end
        if (tail_append) begin
          next_reg <= s3_trk;
        end
        if (rc_sel[e]) begin
          next_save_reg <= tail_append ? s3_trk : next_reg;
          next_reg <= rc_trk;
        end
        if (link_rc_hit) begin
          next_reg <= link_next;
          prev_reg <= link_index;
        end
        if (prev_valid_reg && prev_relink) begin
          prev_reg <= link_rc_reg;
        end
      end

      assign linked[e] = linked_reg;
      assign tail[e] = tail_reg;
      assign has_next[e] = has_next_reg;
      assign next_arr[e] = next_reg;
      assign next_flat[e*TRK_W+:TRK_W] = next_reg;
      assign pass_wait[e] = pass_in_reg && prev_valid_reg;
      assign line_arr[e] = line_flat[e*LINE_W+:LINE_W];
      assign set_arr[e] = set_flat[e*SET_W+:SET_W];
      assign handed_off[e] = handed_off_reg;
      assign closing[e] = close_onehot_reg[e] || free_onehot_reg[e];
      assign has_next_save[e] = has_next_save_reg;
      assign next_save_flat[e*TRK_W+:TRK_W] = next_save_reg;
      // A predecessor that closed last cycle still shows in prev_valid_reg. An atomic that has
      // been picked for execution or holds a passed line is no place for a recall, because its
      // entry is written already and it may pass its line on.
      assign first_live[e] = busy[e] && linked_reg && !closing[e] && !handed_off_reg &&
          !exec_started[e] && !pass_in_reg && (!prev_valid_reg || prev_closed);
    end
  endgenerate

endmodule
