// Formal harness for the snoop filter issue rules, on gha_sf
`default_nettype none
`include "gha_defs.vh"
`include "gha_sf.vh"

module gha_sf_formal #(
    parameter N_REQ = 2,
    parameter N_TRK = 8,
    parameter SF_WAYS = 2,
    parameter SF_SETS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire new_valid,
    input wire [`GHA_REQ_OP_W-1:0] new_opcode,
    input wire [$clog2(N_REQ)-1:0] new_src,
    input wire [`GHA_TXN_W-1:0] new_txn_id,
    input wire [`GHA_QOS_W-1:0] new_qos,
    input wire [`GHA_LINE_W-1:0] new_line,
    input wire [$clog2(SF_SETS)-1:0] new_set,
    input wire hf_valid,
    input wire [`GHA_OP_TYPE_W-1:0] hf_type,
    input wire [$clog2(N_TRK)-1:0] hf_trk,
    input wire [$clog2(N_TRK)-1:0] hf_trk2,
    input wire [`GHA_LINE_W-1:0] hf_line,
    input wire [$clog2(SF_SETS)-1:0] hf_set,
    input wire hf_now,
    input wire hf_queue_valid,
    input wire [$clog2(SF_SETS)-1:0] hf_queue_set,
    input wire wake_valid,
    input wire [$clog2(N_TRK)-1:0] wake_trk,
    input wire [`GHA_LINE_W-1:0] wake_line,
    input wire [$clog2(SF_SETS)-1:0] wake_set,
    input wire bi_valid,
    input wire [`GHA_OP_TYPE_W-1:0] bi_type,
    input wire [$clog2(N_TRK)-1:0] bi_trk,
    input wire [$clog2(N_TRK)-1:0] bi_trk2,
    input wire [`GHA_LINE_W-1:0] bi_line,
    input wire [$clog2(SF_SETS)-1:0] bi_set,
    input wire walk_valid,
    input wire [$clog2(SF_SETS)-1:0] walk_set,
    input wire [$clog2(N_REQ)-1:0] walk_req,
    input wire [$clog2(SF_WAYS)-1:0] walk_cursor,
    input wire force_bcast,
    input wire [$clog2(N_TRK)-1:0] s2_alloc_trk,
    input wire s3_chained,
    input wire [SF_WAYS-1:0] s4_busy_ways,
    input wire [SF_WAYS-1:0] s4_reserved_ways,
    input wire [SF_WAYS-1:0] way_disable,
    input wire inj_arm,
    input wire inj_double,
    input wire [$clog2(SF_SETS)-1:0] inj_set,
    input wire [$clog2(SF_WAYS)-1:0] inj_way,
    input wire wr_en,
    input wire [$clog2(SF_WAYS)-1:0] wr_way,
    input wire wr_valid,
    input wire [N_REQ-1:0] wr_presence,
    input wire wr_owner_valid,
    input wire [$clog2(N_REQ)-1:0] wr_owner
);

  localparam SET_W = $clog2(SF_SETS);
  localparam BANK_W = `GHA_SF_BANK_W;
  localparam STAGES = 5;

  wire sweep_done;
  wire sweep_last;
  wire new_grant;
  wire hf_grant;
  wire wake_grant;
  wire bi_grant;
  wire walk_grant;
  wire [`GHA_SF_BANKS-1:0] issue_bank_ok;
  wire [`GHA_SF_LOCK_STAGES-1:0] pipe_set_valid;
  wire [`GHA_SF_LOCK_STAGES*SET_W-1:0] pipe_set;
  wire s2_valid;
  wire [SET_W-1:0] s2_set;
  wire s4_valid;
  wire [SET_W-1:0] s4_set;
  wire s5_valid;
  wire [SET_W-1:0] s5_set;

  gha_sf #(
      .N_REQ  (N_REQ),
      .N_TRK  (N_TRK),
      .SF_WAYS(SF_WAYS),
      .SF_SETS(SF_SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_done(sweep_done),
      .sweep_last(sweep_last),
      .new_valid(new_valid),
      .new_opcode(new_opcode),
      .new_src(new_src),
      .new_txn_id(new_txn_id),
      .new_qos(new_qos),
      .new_line(new_line),
      .new_set(new_set),
      .new_atomic_op('0),
      .new_atomic_size('0),
      .new_atomic_offset('0),
      .new_malformed(1'b0),
      .new_stash(1'b0),
      .new_stash_tgt('0),
      .new_grant(new_grant),
      .hf_valid(hf_valid),
      .hf_type(hf_type),
      .hf_trk(hf_trk),
      .hf_trk2(hf_trk2),
      .hf_line(hf_line),
      .hf_set(hf_set),
      .hf_now(hf_now),
      .hf_queue_valid(hf_queue_valid),
      .hf_queue_set(hf_queue_set),
      .hf_grant(hf_grant),
      .wake_valid(wake_valid),
      .wake_trk(wake_trk),
      .wake_line(wake_line),
      .wake_set(wake_set),
      .wake_grant(wake_grant),
      .bi_valid(bi_valid),
      .bi_type(bi_type),
      .bi_trk(bi_trk),
      .bi_trk2(bi_trk2),
      .bi_line(bi_line),
      .bi_set(bi_set),
      .bi_grant(bi_grant),
      .walk_valid(walk_valid),
      .walk_set(walk_set),
      .walk_req(walk_req),
      .walk_cursor(walk_cursor),
      .walk_grant(walk_grant),
      .force_bcast(force_bcast),
      .stash_en(1'b1),
      .issue_bank_ok(issue_bank_ok),
      .pipe_set_valid(pipe_set_valid),
      .pipe_set(pipe_set),
      .s2_valid(s2_valid),
      .s2_type(),
      .s2_trk(),
      .s2_trk2(),
      .s2_line(),
      .s2_set(s2_set),
      .s2_opcode(),
      .s2_src(),
      .s2_txn_id(),
      .s2_qos(),
      .s2_alloc_trk(s2_alloc_trk),
      .s3_chained(s3_chained),
      .s4_valid(s4_valid),
      .s4_type(),
      .s4_trk(),
      .s4_trk2(),
      .s4_set(s4_set),
      .s4_busy_ways(s4_busy_ways),
      .s4_reserved_ways(s4_reserved_ways),
      .way_disable(way_disable),
      .inj_arm(inj_arm),
      .inj_double(inj_double),
      .inj_set(inj_set),
      .inj_way(inj_way),
      .inj_done(),
      .s5_valid(s5_valid),
      .s5_type(),
      .s5_trk(),
      .s5_trk2(),
      .s5_line(),
      .s5_set(s5_set),
      .s5_hit(),
      .s5_hit_way(),
      .s5_presence(),
      .s5_owner_valid(),
      .s5_owner(),
      .s5_wildcard(),
      .s5_no_good_way(),
      .s5_way_valid(),
      .s5_way(),
      .s5_way_free(),
      .s5_victim_line(),
      .s5_victim_presence(),
      .s5_victim_owner_valid(),
      .s5_victim_owner(),
      .s5_victim_busy(),
      .wr_en(wr_en),
      .wr_way(wr_way),
      .wr_valid(wr_valid),
      .wr_presence(wr_presence),
      .wr_owner_valid(wr_owner_valid),
      .wr_owner(wr_owner),
      .ecc_corr_valid(),
      .ecc_uncorr_valid(),
      .ecc_set(),
      .ecc_way(),
      .ecc_syndrome(),
      .evt_op_issue(),
      .evt_hit(),
      .evt_miss(),
      .evt_victim(),
      .evt_bank_block()
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // The tracker offers its queue head for the checks here, or a CompAck op
  // whose set and bank it has found free itself.
  reg hf_now_free;
  integer lock;
  always @(*) begin
    hf_now_free = issue_bank_ok[hf_set[BANK_W-1:0]];
    for (lock = 0; lock < `GHA_SF_LOCK_STAGES; lock = lock + 1) begin
      if (pipe_set_valid[lock] && pipe_set[lock*SET_W+:SET_W] == hf_set) begin
        hf_now_free = 1'b0;
      end
    end
  end

  always @(*) begin
    if (hf_queue_valid) assume (hf_valid && !hf_now && hf_queue_set == hf_set);
    if (hf_now) assume (hf_valid && hf_now_free);
  end

  // A walk op stays offered with its set until it is granted, as the exit walk holds it.
  reg walk_held;
  reg [SET_W-1:0] walk_held_set;
  always @(posedge clk) begin
    walk_held <= rst_n && walk_valid && !walk_grant;
    walk_held_set <= walk_set;
  end
  always @(*) if (walk_held) assume (walk_valid && walk_set == walk_held_set);

  // cycles the walk op has waited, up to three
  reg [1:0] walk_waited;
  always @(posedge clk) begin
    if (!rst_n || !walk_valid || walk_grant) begin
      walk_waited <= 2'd0;
    end else if (walk_waited != 2'd3) begin
      walk_waited <= walk_waited + 2'd1;
    end
  end

  reg walk_free;
  integer walk_lock;
  always @(*) begin
    walk_free = issue_bank_ok[walk_set[BANK_W-1:0]];
    for (walk_lock = 0; walk_lock < `GHA_SF_LOCK_STAGES; walk_lock = walk_lock + 1) begin
      if (pipe_set_valid[walk_lock] && pipe_set[walk_lock*SET_W+:SET_W] == walk_set) begin
        walk_free = 1'b0;
      end
    end
  end

  // Stage occupancy seen from the ports. S3 follows S2, S6 follows S5, and every op at S5 is taken
  // to write its row at S6.
  wire issue = hf_grant || wake_grant || bi_grant || walk_grant || new_grant;
  reg s3_valid;
  reg [SET_W-1:0] s3_set;
  reg s6_valid;
  reg [SET_W-1:0] s6_set;
  reg issued_in_sweep;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s6_valid <= 1'b0;
      issued_in_sweep <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s6_valid <= s5_valid;
      issued_in_sweep <= issue && !sweep_done;
    end
    s3_set <= s2_set;
    s6_set <= s5_set;
  end

  wire [STAGES-1:0] stage_valid = {s6_valid, s5_valid, s4_valid, s3_valid, s2_valid};
  wire [STAGES*SET_W-1:0] stage_set = {s6_set, s5_set, s4_set, s3_set, s2_set};

  reg sets_apart;
  integer first;
  integer second;
  always @(*) begin
    sets_apart = 1'b1;
    for (first = 0; first < STAGES; first = first + 1) begin
      for (second = first + 1; second < STAGES; second = second + 1) begin
        if (stage_valid[first] && stage_valid[second] &&
            stage_set[first*SET_W+:SET_W] == stage_set[second*SET_W+:SET_W]) begin
          sets_apart = 1'b0;
        end
      end
    end
  end

  // no two ops of one set between S2 and S6
  a_sets_apart :
  assert property (@(posedge clk) !rst_n || sets_apart);

  // a bank is read at S2 or written at S6, never both in one cycle
  a_port_once :
  assert property (@(posedge clk) !rst_n ||
      !(s2_valid && s6_valid && s2_set[BANK_W-1:0] == s6_set[BANK_W-1:0]));

  // nothing issues before the reset sweep is done
  a_sweep_first :
  assert property (@(posedge clk) !rst_n || !issued_in_sweep);

  // A walk op that has waited three cycles, for any reason, takes the first slot that its bank
  // and set allow.
  a_walk_turn :
  assert property (@(posedge clk) !rst_n || !(walk_valid && walk_waited == 2'd3 && walk_free) ||
      walk_grant);

  // at most one grant a cycle
  a_one_grant :
  assert property (@(posedge clk) !rst_n ||
      ((hf_grant + wake_grant + bi_grant + walk_grant + new_grant) <= 1));

endmodule
