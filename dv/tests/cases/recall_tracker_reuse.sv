// A recall tracker used again, linked behind a member that arrived while its earlier recall was live
`include "gha_defs.vh"

// Every way of a set is a busy line with a read waiting on a slow forward,
// and a second read of every line arrives around a miss into the set. The
// miss recalls a busy victim, and the chained read of that victim later
// misses into the full set and recalls a second line on the same recall
// tracker. That recall is linked behind a member that arrived while the
// tracker served the first recall, and it is started by that member. The
// chain checker must not count the recall's earlier use as an older member
// of the line. The probes of the tracker chain count such starts.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_SNOOP = 300;

  // recall allocations and links, new members, frees and starts of the tracker chain
  typedef struct {
    longint when;
    int trk;
    int member;
  } chain_record_t;
  chain_record_t recalls[$];
  chain_record_t links[$];
  chain_record_t arrivals[$];
  chain_record_t starts[$];
  longint freed_at[int][$];

  always @(posedge gha_tb.clk) begin
    if (gha_tb.rst_n) begin
      if (gha_tb.u_dut.u_trk.u_chain.rc_alloc) begin
        recalls.push_back('{when: cycle, trk: int'(gha_tb.u_dut.u_trk.u_chain.rc_trk), member: -1});
      end
      if (gha_tb.u_dut.u_trk.u_chain.link_valid_reg) begin
        links.push_back('{when: cycle, trk: int'(gha_tb.u_dut.u_trk.u_chain.link_rc_reg),
                        member: int'(gha_tb.u_dut.u_trk.u_chain.link_index)});
      end
      if (gha_tb.u_dut.u_trk.u_chain.s3_new) begin
        arrivals.push_back('{when: cycle, trk: int'(gha_tb.u_dut.u_trk.u_chain.s3_trk), member: -1});
      end
      if (gha_tb.u_dut.u_trk.u_chain.free_valid) begin
        freed_at[int'(gha_tb.u_dut.u_trk.u_chain.free_trk)].push_back(cycle);
      end
      if (gha_tb.u_dut.u_trk.u_chain.handoff_go) begin
        starts.push_back('{when: cycle, trk: int'(gha_tb.u_dut.u_trk.u_chain.hf_trk2),
                         member: int'(gha_tb.u_dut.u_trk.u_chain.hf_sel)});
      end
      if (gha_tb.u_dut.u_trk.u_chain.free_wake) begin
        starts.push_back('{when: cycle, trk: int'(gha_tb.u_dut.u_trk.u_chain.free_next),
                         member: int'(gha_tb.u_dut.u_trk.u_chain.free_trk)});
      end
    end
  end

  // first free of a tracker after a cycle, -1 for none
  function automatic longint free_after(int trk, longint after);
    if (freed_at.exists(trk)) begin
      foreach (freed_at[trk][k]) if (freed_at[trk][k] > after) return freed_at[trk][k];
    end
    return -1;
  endfunction

  // Starts of a linked recall by the member it follows, where that member
  // arrived while the same tracker served an earlier recall.
  function automatic int reuse_starts();
    int count;
    count = 0;
    foreach (starts[s]) begin
      bit found;
      found = 0;
      foreach (links[l]) begin
        if (links[l].trk != starts[s].trk || links[l].member != starts[s].member || links[l].when > starts[s].when)
          continue;
        foreach (recalls[r]) begin
          longint last_free;
          if (recalls[r].trk != links[l].trk || recalls[r].when >= links[l].when - 1) continue;
          last_free = free_after(recalls[r].trk, recalls[r].when);
          if (last_free < 0 || last_free >= links[l].when) continue;
          foreach (arrivals[a]) begin
            bit during;
            during = arrivals[a].trk == links[l].member && arrivals[a].when > recalls[r].when &&
                arrivals[a].when < last_free;
            if (during && free_after(links[l].member, arrivals[a].when) > links[l].when) found = 1;
          end
        end
      end
      if (found) count++;
    end
    return count;
  endfunction

  task automatic run_case(line_t base, int offset);
    int ways;
    int reader;
    int chained;
    int misser;
    int recalled;
    longint first_recall;
    line_t victim;
    line_t miss_line;
    ways = reg_ways();
    reader = 1;
    chained = 2;
    misser = 3 % cfg.n_req;
    miss_line = same_set_line(base, ways);

    // the owner holds every way, and a read of every line waits on a slow forward
    for (int i = 0; i < ways; i++) read_line(0, same_set_line(base, i));
    mesh.cache_extra_lat[CLS_SNP][0] = SLOW_SNOOP;
    clear_logs();
    for (int i = 0; i < ways; i++) do_load(reader, same_set_line(base, i));
    for (int i = 0; i < ways; i++) begin
      while (snoops_seen(same_set_line(base, i), `GHA_SNP_FWD_SHARED, 0) == 0) wait_cycles(1);
    end

    // the miss, and a second read of every line
    fork
      begin
        if (offset > 0) wait_cycles(offset);
        do_load(misser, miss_line);
      end
      begin
        if (offset < 0) wait_cycles(-offset);
        for (int i = 0; i < ways; i++) do_load(chained, same_set_line(base, i));
      end
    join
    wait_idle();
    mesh.cache_extra_lat[CLS_SNP][0] = 0;
    wait_memory_quiet(50);
    expect_state(misser, miss_line, `GHA_ST_E);
    first_recall = -1;
    foreach (snoop_log[k]) begin
      if (snoop_log[k].opcode != `GHA_SNP_CLEAN_INV || snoop_log[k].line == miss_line) continue;
      if (first_recall < 0) begin
        first_recall = snoop_log[k].when;
        victim = snoop_log[k].line;
      end
    end
    recalled = 0;
    for (int i = 0; i < ways; i++) if (snoops_seen(same_set_line(base, i), `GHA_SNP_CLEAN_INV) > 0) recalled++;
    expect_equal($sformatf("offset %0d: lines recalled", offset), recalled, 2);
    if (first_recall < 0) begin
      tb_error($sformatf("offset %0d: no recall", offset));
    end else begin
      expect_state(chained, victim, `GHA_ST_E);
      expect_state(reader, victim, `GHA_ST_I);
      expect_state(0, victim, `GHA_ST_I);
    end
    note($sformatf("offset %0d: %0d starts of a reused recall tracker so far", offset, reuse_starts()));

    // leave the set empty for the next case
    for (int i = 0; i <= ways; i++) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        if (caches[r].get_state(same_set_line(base, i)) != `GHA_ST_I) evict_line(r, same_set_line(base, i));
      end
    end
    wait_idle();
  endtask

  task automatic run();
    int reused;
    quiet_mesh(4);
    cfg.capacity   = 1000;
    cfg.miss_queue = 64;
    wait_ready();
    for (int offset = -6; offset <= 4; offset += 2) run_case(42'h5_2000 + line_t'(offset + 8) * 42'h100, offset);
    reused = reuse_starts();
    note($sformatf("%0d recalls, %0d links, %0d reused trackers started", recalls.size(), links.size(), reused));
    if (reused == 0) tb_error("no linked recall started by a member that arrived during the last use of its tracker");
    finish_test();
  endtask
endmodule
