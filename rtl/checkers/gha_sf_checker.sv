// Assertions of the snoop filter pipeline
`include "gha_defs.vh"

module gha_sf_checker #(
    parameter N_REQ   = 16,
    parameter SF_WAYS = 16,
    parameter SF_SETS = 4096
) (
    input wire clk,
    input wire rst_n,

    input wire sweep_done,
    input wire sweeping,
    input wire sweep_last,

    input wire                       hf_valid,
    input wire [$clog2(SF_SETS)-1:0] hf_set,
    input wire                       hf_grant,
    input wire                       wake_valid,
    input wire [$clog2(SF_SETS)-1:0] wake_set,
    input wire                       wake_grant,
    input wire                       bi_valid,
    input wire [$clog2(SF_SETS)-1:0] bi_set,
    input wire                       bi_grant,
    input wire                       new_valid,
    input wire [$clog2(SF_SETS)-1:0] new_set,
    input wire                       new_grant,
    input wire                       walk_grant,

    input wire [                  3:0] issue_bank_ok,
    input wire [                  3:0] pipe_set_valid,
    input wire [4*$clog2(SF_SETS)-1:0] pipe_set,

    input wire                       s2_valid,
    input wire [$clog2(SF_SETS)-1:0] s2_set,
    input wire                       s3_valid,
    input wire [$clog2(SF_SETS)-1:0] s3_set,
    input wire [                3:0] s3_bank,
    input wire                       s3_chained,
    input wire                       s4_valid,
    input wire                       s5_valid,
    input wire [$clog2(SF_SETS)-1:0] s5_set,
    input wire                       s6_write,
    input wire [$clog2(SF_SETS)-1:0] s6_set,

    input wire                     s5_hit,
    input wire                     s5_wildcard,
    input wire                     s5_no_good_way,
    input wire                     s5_way_valid,
    input wire                     s5_way_free,
    input wire                     s5_victim_busy,
    input wire [  `GHA_LINE_W-1:0] s5_victim_line,
    input wire [        N_REQ-1:0] s5_victim_presence,
    input wire                     s5_victim_owner_valid,
    input wire [$clog2(N_REQ)-1:0] s5_victim_owner,
    input wire [      SF_WAYS-1:0] s4_way_match,

    input wire wr_en,
    input wire ecc_corr_valid,
    input wire ecc_uncorr_valid,
    input wire inj_arm,
    input wire inj_done,
    input wire evt_op_issue,
    input wire evt_hit,
    input wire evt_miss,
    input wire evt_victim,
    input wire evt_bank_block,
    input wire victim_taken
);

  localparam SET_W = $clog2(SF_SETS);

  wire [4:0] grants = {walk_grant, new_grant, bi_grant, wake_grant, hf_grant};

  // Every operand is an argument, so that the assertions see sampled values.
  function automatic logic locked(input logic [3:0] lock_valid, input logic [4*SET_W-1:0] lock_set,
                                  input logic [SET_W-1:0] set);
    logic clash;
    clash = 1'b0;
    for (int stage = 0; stage < 4; stage++) begin
      if (lock_valid[stage] && lock_set[stage*SET_W+:SET_W] == set) clash = 1'b1;
    end
    return clash;
  endfunction

  // issue handshakes
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants));

  a_hf_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hf_grant |-> hf_valid);

  a_wake_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wake_grant |-> wake_valid);

  a_bi_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) bi_grant |-> bi_valid);

  a_new_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) new_grant |-> new_valid);

  a_hf_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hf_valid && issue_bank_ok[hf_set[1:0]] && !locked(
      pipe_set_valid, pipe_set, hf_set
  ) && !walk_grant) |-> hf_grant);

  a_wake_before_bi_and_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wake_valid && issue_bank_ok[wake_set[1:0]] && !locked(
      pipe_set_valid, pipe_set, wake_set
  ) && !hf_grant && !walk_grant) |-> wake_grant);

  a_bi_before_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bi_valid && issue_bank_ok[bi_set[1:0]] && !locked(
      pipe_set_valid, pipe_set, bi_set
  ) && !hf_grant && !wake_grant && !walk_grant) |-> bi_grant);

  a_hf_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      hf_grant |-> issue_bank_ok[hf_set[1:0]] && !locked(
      pipe_set_valid, pipe_set, hf_set
  ));

  a_wake_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      wake_grant |-> issue_bank_ok[wake_set[1:0]] && !locked(
      pipe_set_valid, pipe_set, wake_set
  ));

  a_bi_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      bi_grant |-> issue_bank_ok[bi_set[1:0]] && !locked(
      pipe_set_valid, pipe_set, bi_set
  ));

  a_new_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      new_grant |-> issue_bank_ok[new_set[1:0]] && !locked(
      pipe_set_valid, pipe_set, new_set
  ));

  // reset sweep
  a_no_issue_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> grants == 5'd0 && issue_bank_ok == 4'd0);

  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !s2_valid && !s6_write);

  a_sweep_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done |=> sweep_done);

  // The sweep runs in cycles 0 to SWEEP_CYCLES - 1, counted from the first cycle out of reset.
  localparam SWEEP_CYCLES = SF_SETS / 4;
  localparam SWEEP_COUNT_W = $clog2(SWEEP_CYCLES) + 1;
  logic [SWEEP_COUNT_W-1:0] since_reset;
  always @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != SWEEP_COUNT_W'(SWEEP_CYCLES)) since_reset <= since_reset + 1'b1;
  end

  a_sweep_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) sweeping == (since_reset != SWEEP_COUNT_W'(SWEEP_CYCLES)));
  a_sweep_last_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_last == (since_reset == SWEEP_COUNT_W'(SWEEP_CYCLES - 1)));
  a_sweep_done_after :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_done == !sweeping);

  // bank slots: the write of the op in S5 owns its bank in the next cycle
  for (genvar bank = 0; bank < 4; bank++) begin : g_bank
    a_bank_ok :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_bank_ok[bank] == (sweep_done && !(s5_valid && s5_set[1:0] == bank)));
  end

  a_port_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s2_valid && s6_write && s2_set[1:0] == s6_set[1:0]));

  // set interlock
  a_s5_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      s5_valid |-> pipe_set[3*SET_W+:SET_W] == s5_set);

  a_lock_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_set_valid == {s5_valid, s4_valid, s3_valid, s2_valid});

  for (genvar first = 0; first < 4; first++) begin : g_lock
    for (genvar second = first + 1; second < 4; second++) begin : g_pair
      a_sets_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(pipe_set_valid[first] && pipe_set_valid[second] &&
            pipe_set[first*SET_W+:SET_W] == pipe_set[second*SET_W+:SET_W]));
    end
  end

  a_writer_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(s6_write && s2_valid && s6_set == s2_set));

  // The S3 row select is the one-hot bank of the S2 read, and zero for a bubble.
  a_s3_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_bank == (s3_valid ? 4'd1 << s3_set[1:0] : 4'd0));

  a_chained_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) (s3_valid && s3_chained) |=> !s4_valid);

  // S5 record
  a_one_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> $onehot0(s4_way_match));

  a_hit_not_wildcard :
  assert property (@(posedge clk) disable iff (!rst_n) (s5_valid && s5_hit) |-> !s5_wildcard);

  a_no_good_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s5_valid && s5_no_good_way) |-> s5_wildcard && !s5_way_valid);

  a_free_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (s5_valid && s5_way_free) |-> s5_way_valid);

  a_busy_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s5_valid && s5_victim_busy) |-> s5_way_valid && !s5_way_free);

  a_victim_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s5_valid && (s5_way_free || !s5_way_valid)) |->
      s5_victim_line == '0 && s5_victim_presence == '0 && !s5_victim_owner_valid &&
      s5_victim_owner == '0);

  a_write_needs_op :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> s5_valid);

  // error log and injection
  a_ecc_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(ecc_corr_valid && ecc_uncorr_valid));

  a_ecc_needs_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ecc_corr_valid || ecc_uncorr_valid) |-> s5_valid);

  a_inj_needs_arm :
  assert property (@(posedge clk) disable iff (!rst_n) inj_done |-> $past(inj_arm));

  // events
  a_evt_issue :
  assert property (@(posedge clk) disable iff (!rst_n) evt_op_issue == s2_valid);

  a_evt_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      (evt_hit || evt_miss || evt_victim) |-> s5_valid && !(evt_hit && evt_miss));

  a_evt_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_victim |-> victim_taken && !s5_hit && s5_way_valid && !s5_way_free);

  // known control outputs
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        grants,
        issue_bank_ok,
        pipe_set_valid,
        sweep_done,
        s2_valid,
        s4_valid,
        s5_valid,
        ecc_corr_valid,
        ecc_uncorr_valid,
        inj_done,
        evt_op_issue,
        evt_hit,
        evt_miss,
        evt_victim,
        evt_bank_block
      }
  ));

endmodule

bind gha_sf gha_sf_checker #(
    .N_REQ  (N_REQ),
    .SF_WAYS(SF_WAYS),
    .SF_SETS(SF_SETS)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sweep_done           (sweep_done),
    .sweeping             (sweeping),
    .sweep_last           (sweep_last),
    .hf_valid             (hf_valid),
    .hf_set               (hf_set),
    .hf_grant             (hf_grant),
    .wake_valid           (wake_valid),
    .wake_set             (wake_set),
    .wake_grant           (wake_grant),
    .bi_valid             (bi_valid),
    .bi_set               (bi_set),
    .bi_grant             (bi_grant),
    .new_valid            (new_valid),
    .new_set              (new_set),
    .new_grant            (new_grant),
    .walk_grant           (walk_grant),
    .issue_bank_ok        (issue_bank_ok),
    .pipe_set_valid       (pipe_set_valid),
    .pipe_set             (pipe_set),
    .s2_valid             (s2_valid),
    .s2_set               (s2_set),
    .s3_valid             (s3_valid_reg),
    .s3_set               (s3_set_reg),
    .s3_bank              (s3_bank_reg),
    .s3_chained           (s3_chained),
    .s4_valid             (s4_valid),
    .s5_valid             (s5_valid),
    .s5_set               (s5_set),
    .s6_write             (s6_write_reg),
    .s6_set               (s6_set_reg),
    .s5_hit               (s5_hit),
    .s5_wildcard          (s5_wildcard),
    .s5_no_good_way       (s5_no_good_way),
    .s5_way_valid         (s5_way_valid),
    .s5_way_free          (s5_way_free),
    .s5_victim_busy       (s5_victim_busy),
    .s5_victim_line       (s5_victim_line),
    .s5_victim_presence   (s5_victim_presence),
    .s5_victim_owner_valid(s5_victim_owner_valid),
    .s5_victim_owner      (s5_victim_owner),
    .s4_way_match         (u_lookup.way_match),
    .wr_en                (wr_en),
    .ecc_corr_valid       (ecc_corr_valid),
    .ecc_uncorr_valid     (ecc_uncorr_valid),
    .inj_arm              (inj_arm),
    .inj_done             (inj_done),
    .evt_op_issue         (evt_op_issue),
    .evt_hit              (evt_hit),
    .evt_miss             (evt_miss),
    .evt_victim           (evt_victim),
    .evt_bank_block       (evt_bank_block),
    .victim_taken         (victim_taken)
);
