// Every kind of snoop once, with the port checker holding unlisted fields at 0
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  // snoop kinds seen so far, by name
  int reached[string];

  function automatic bit is_recall_htid(logic [`GHA_HTID_W-1:0] htid);
    return int'(htid) >= cfg.n_req && int'(htid) < cfg.n_req + 4;
  endfunction

  function automatic string kind_of(snoop_record_t s);
    case (s.opcode)
      `GHA_SNP_FWD_SHARED: return "SnpFwdShared";
      `GHA_SNP_FWD_UNIQUE: return "SnpFwdUnique";
      `GHA_SNP_INV: return s.ack_to_req ? "SnpInv with acks to the requester" : "SnpInv with acks to home";
      `GHA_SNP_CLEAN_INV: return "SnpCleanInv";
      `GHA_SNP_CLEAN_SHARED: return "SnpCleanShared";
      `GHA_SNP_STASH_UNIQUE: return "SnpStashUnique";
      `GHA_SNP_STASH_SHARED: return "SnpStashShared";
      default: return "unknown snoop";
    endcase
  endfunction

  // Tally the snoop log under the step's name, and ask for the kinds the step must reach.
  function automatic void tally(string step, string wanted[$]);
    int seen[string];
    foreach (snoop_log[i]) begin
      string kind;
      kind = kind_of(snoop_log[i]);
      if (is_recall_htid(snoop_log[i].htid)) kind = {"recall ", kind};
      seen[kind]++;
      reached[kind]++;
    end
    foreach (wanted[i]) begin
      if (!seen.exists(wanted[i])) tb_error($sformatf("%s: no %s on the port", step, wanted[i]));
    end
    foreach (seen[kind]) note($sformatf("%s: %0d x %s", step, seen[kind], kind));
  endfunction

  // every online requester got a snoop of the line with the opcode
  function automatic void expect_broadcast(string step, line_t line, int opcode);
    for (int r = 0; r < cfg.n_req; r++) begin
      if (snoops_seen(line, opcode, r, 0) == 0) begin
        tb_error($sformatf("%s: no snoop opcode %0d of line %h to requester %0d", step, opcode, line, r));
      end
    end
    reached[$sformatf("broadcast opcode %0d", opcode)]++;
  endfunction

  // Send a request under a chosen txn_id, and note the cycle of its first snoop from its arrival.
  task automatic with_txn(int cache, logic [`GHA_TXN_W-1:0] txn, line_t line, int op);
    longint arrival;
    caches[cache].next_txn = int'(txn);
    clear_logs();
    case (op)
      `GHA_REQ_WRITE_UNIQUE_PTL: do_write_unique(cache, line, 0);
      `GHA_REQ_CLEAN_INVALID: do_clean(cache, line, 1);
      default: tb_error($sformatf("no sender for opcode %0d", op));
    endcase
    arrival = -1;
    while (arrival < 0 && caches[cache].pending.exists(line)) begin
      arrival = arrival_of(cache, line);
      if (arrival < 0) wait_cycles(1);
    end
    wait_line(cache, line);
    if (snoop_log.size() > 0) begin
      note($sformatf("opcode %0d of requester %0d txn 0x%h: first snoop to %0d at t + %0d", op, cache, txn,
                     snoop_log[0].tgt, snoop_log[0].when - arrival));
    end
  endtask

  task automatic run();
    line_t line;
    line_t other;
    int set;
    int ways;
    int leaving;
    logic [31:0] value;
    string all_kinds[$];
    ways = reg_ways();

    // Raise the error limit, so that a home that fills unlisted fields still runs every step.
    error_limit = 1000;
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    stash_counters_start();

    // owner's SnpCleanInv for a partial write and for a CleanInvalid
    line = 42'h7A_0000;
    write_line(1, line);
    with_txn(3, 8'h5A, line, `GHA_REQ_WRITE_UNIQUE_PTL);
    expect_equal("WriteUniquePtl: SnpCleanInv to the owner", snoops_seen(line, `GHA_SNP_CLEAN_INV, 1, 0), 1);
    tally("WriteUniquePtl over an owner", '{"SnpCleanInv"});
    read_line(2, line);
    with_txn(0, 8'h80, line, `GHA_REQ_CLEAN_INVALID);
    expect_equal("CleanInvalid: SnpCleanInv to the owner", snoops_seen(line, `GHA_SNP_CLEAN_INV, 2, 0), 1);
    tally("CleanInvalid over an owner", '{"SnpCleanInv"});

    // forwards, and SnpInv with acks to the requester
    line = 42'h7A_0100;
    clear_logs();
    write_line(0, line);
    read_line(1, line);
    write_line(2, line);
    tally("forwards", '{"SnpFwdShared", "SnpFwdUnique", "SnpInv with acks to the requester"});

    // SnpInv with acks to home: a full write over an owner and a sharer, then a CleanInvalid over sharers
    line = 42'h7A_0200;
    read_line(0, line);
    read_line(1, line);
    clear_logs();
    do_write_unique(3, line, 1);
    wait_line(3, line);
    read_line(0, line);
    read_line(1, line);
    evict_line(0, line);
    do_clean(2, line, 1);
    wait_line(2, line);
    tally("SnpInv with acks to home", '{"SnpInv with acks to home"});

    // SnpCleanShared to a dirty owner
    line = 42'h7A_0300;
    write_line(1, line);
    clear_logs();
    do_clean(3, line, 0);
    wait_line(3, line);
    tally("CleanShared over an owner", '{"SnpCleanShared"});

    // stash snoops, and the sharers' SnpInv of a StashOnceUnique
    line = 42'h7A_0400;
    caches[2].pull_pct = 100;
    clear_logs();
    stash_request(0, line, STASH_WRITE_FULL, 2);
    wait_stash_done(line);
    evict_line(2, line);
    stash_request(1, line + 1, STASH_ONCE_SHARED, 2);
    wait_stash_done(line + 1);
    evict_line(2, line + 1);
    read_line(0, line + 2);
    read_line(3, line + 2);
    evict_line(0, line + 2);
    stash_request(1, line + 2, STASH_ONCE_UNIQUE, 2);
    wait_stash_done(line + 2);
    evict_line(2, line + 2);
    caches[2].pull_pct = -1;
    tally("stashes", '{"SnpStashUnique", "SnpStashShared", "SnpInv with acks to home"});

    // victim recall: one line more than the set has ways, each held dirty
    line = 42'h7A_5000;
    clear_logs();
    for (int i = 0; i <= ways; i++) write_line(i % cfg.n_req, same_set_line(line, i));
    tally("victim recall", '{"recall SnpCleanInv"});

    // forced broadcast of a full write's SnpInv
    line = 42'h7A_0500;
    read_line(1, line);
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
    clear_logs();
    do_write_unique(0, line, 1);
    wait_line(0, line);
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h0);
    expect_broadcast("forced broadcast", line, `GHA_SNP_INV);
    tally("forced broadcast", '{"SnpInv with acks to home"});

    // an exit walk recalls a shared line of the leaving requester
    leaving = cfg.n_req - 1;
    line = 42'h7A_0600;
    read_line(0, line);
    read_line(leaving, line);
    clear_logs();
    exit_domain(leaving, 100);
    tally("exit walk", '{"recall SnpCleanInv"});
    enter_domain(leaving);

    // wildcard broadcast: a double-bit error in way 0 of an empty set
    line = 42'h7A_9123;
    other = same_set_line(line, 1);
    set = set_of(line);
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, 0, 1));
    write_line(1, line);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal("injection applied", value[0], 0);
    clear_logs();
    read_line(3, line);
    read_line(0, other);
    expect_broadcast("wildcard broadcast", other, `GHA_SNP_CLEAN_INV);
    tally("wildcard broadcast", '{"SnpCleanInv"});

    all_kinds = '{"SnpFwdShared", "SnpFwdUnique", "SnpInv with acks to the requester", "SnpInv with acks to home",
                  "SnpCleanInv", "SnpCleanShared", "SnpStashUnique", "SnpStashShared", "recall SnpCleanInv"};
    foreach (all_kinds[i]) if (!reached.exists(all_kinds[i])) tb_error($sformatf("no %s in the whole run", all_kinds[i]));
    finish_test();
  endtask
endmodule
