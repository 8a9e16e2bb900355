// WI_WAY_DISABLE and WI_SNOOP.FORCE_BCAST changed by the APB master while
// random traffic runs, with the SnpInv targets of every transaction decided
// under a forced broadcast checked
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  // Snoops within this many cycles of a FORCE_BCAST write may belong to
  // ops issued on either side of it, so they are not judged.
  localparam int SETTLE = 100;

  longint on_from[$];
  longint on_to[$];

  function automatic bit in_forced_window(longint first, longint last);
    foreach (on_from[i]) if (first >= on_from[i] + SETTLE && last < on_to[i]) return 1;
    return 0;
  endfunction

  // One transaction's snoops: every online requester gets SnpInv, except
  // the requester of a ReadUnique or Upgrade (the fwd_id of acks sent to
  // it) and the owner that gets a forwarding or cleaning snoop.
  function automatic int check_group(snoop_record_t group[$]);
    logic [MAX_REQ-1:0] targets;
    logic [MAX_REQ-1:0] expected;
    bit has_inv;
    targets = '0;
    has_inv = 0;
    expected = cfg.online_mask & ((MAX_REQ'(1) << cfg.n_req) - 1);
    foreach (group[i]) begin
      if (group[i].opcode == `GHA_SNP_INV) begin
        has_inv = 1;
        targets[group[i].tgt] = 1'b1;
        if (group[i].ack_to_req) expected[group[i].fwd_id] = 1'b0;
      end else begin
        expected[group[i].tgt] = 1'b0;
      end
    end
    if (!has_inv || !in_forced_window(group[0].when, group[$].when)) return 0;
    if (targets != expected) begin
      tb_error($sformatf("forced broadcast by tracker %0d on line %h in cycle %0d: SnpInv to %b, expected %b",
                         group[0].htid, group[0].line, group[0].when, targets, expected));
    end
    return 1;
  endfunction

  // Whether a snoop can belong to the same transaction as a group: same
  // line, a new target, no long gap, and a mix of opcodes that one row of
  // the outcome table sends (SnpFwdUnique with SnpInv acked to the
  // requester, SnpCleanInv with SnpInv acked to the home, or SnpInv alone).
  function automatic bit same_transaction(snoop_record_t group[$], snoop_record_t snoop);
    if (group[0].line != snoop.line || snoop.when - group[$].when > 40) return 0;
    foreach (group[i]) begin
      if (group[i].tgt == snoop.tgt) return 0;
      if (group[i].opcode == `GHA_SNP_INV && snoop.opcode == `GHA_SNP_INV) begin
        if (group[i].ack_to_req != snoop.ack_to_req || group[i].fwd_id != snoop.fwd_id) return 0;
      end else if (group[i].opcode != `GHA_SNP_INV && snoop.opcode != `GHA_SNP_INV) begin
        return 0;
      end else if (group[i].opcode == `GHA_SNP_INV) begin
        if (!((snoop.opcode == `GHA_SNP_FWD_UNIQUE && group[i].ack_to_req)
              || (snoop.opcode == `GHA_SNP_CLEAN_INV && !group[i].ack_to_req))) return 0;
      end else begin
        if (!((group[i].opcode == `GHA_SNP_FWD_UNIQUE && snoop.ack_to_req)
              || (group[i].opcode == `GHA_SNP_CLEAN_INV && !snoop.ack_to_req))) return 0;
      end
    end
    return 1;
  endfunction

  // Split the snoop log into transactions, one open group a tracker.
  function automatic int check_broadcasts();
    snoop_record_t open_groups[int][$];
    int checked;
    checked = 0;
    foreach (snoop_log[i]) begin
      int key;
      key = int'(snoop_log[i].htid);
      if (open_groups.exists(key) && !same_transaction(open_groups[key], snoop_log[i])) begin
        checked += check_group(open_groups[key]);
        open_groups.delete(key);
      end
      open_groups[key].push_back(snoop_log[i]);
    end
    foreach (open_groups[key]) checked += check_group(open_groups[key]);
    return checked;
  endfunction

  task automatic run();
    int ways;
    int checked;
    line_t set_base;
    ways = (cfg.n_req > 4) ? 16 : 8;
    set_base = 42'h4_4000;
    cfg.line_pool = 48;
    cfg.capacity = 12;
    cfg.traffic_pct = 20;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 6;
    cfg.pct_clean = 6;
    cfg.home_in_stall_pct = 10;
    cfg.out_credits = 12;
    cfg.snp_delay_max = 10;
    cfg.watchdog = 5000;
    max_cycles = 60000;
    keep_done_log = 0;
    wait_ready();
    clear_logs();

    fork
      run_traffic(9000);

      // the APB master changes the overrides while traffic runs
      begin
        for (int round = 0; round < 5; round++) begin
          logic [31:0] mask;
          gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
          on_from.push_back(cycle);
          wait_cycles(700);
          mask = (round == 2) ? 32'hffff : ($urandom & 32'hffff);
          gha_tb.u_apb.write(REG_WI_WAY_DISABLE, mask);
          wait_cycles(700);
          on_to.push_back(cycle);
          gha_tb.u_apb.write(REG_WI_SNOOP, 32'h0);
          wait_cycles(300);
          gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'h0);
        end
      end

      // misses to one set, so that disabled ways and recalls come into play
      begin
        for (int i = 0; i < 6 * ways; i++) begin
          int cache;
          cache = $urandom % cfg.n_req;
          if (caches[cache].can_issue(same_set_line(set_base, i % (ways + 6)))) begin
            void'(caches[cache].load(same_set_line(set_base, i % (ways + 6))));
          end
          wait_cycles(60);
        end
      end
    join
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h0);
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'h0);

    checked = check_broadcasts();
    note($sformatf("%0d transactions with SnpInv checked under a forced broadcast", checked));
    if (checked < 20) tb_error($sformatf("only %0d transactions with SnpInv under a forced broadcast", checked));
    finish_test();
  endtask
endmodule
