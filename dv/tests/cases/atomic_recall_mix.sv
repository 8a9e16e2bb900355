// Random atomics, reads and writes on lines that crowd two snoop filter sets
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_atomic_mix.svh"

  task automatic run();
    line_t pool[$];
    line_t hot[$];
    int ways;
    int recalls;
    int recalls_on_runs;
    int hits;
    int misses;
    ways = reg_ways();

    // twice as many lines as ways in each set, the first three of a set hot
    for (int set = 0; set < 2; set++) begin
      for (int i = 0; i < ways * 2; i++) begin
        pool.push_back(same_set_line(42'h24_0000 + set * 7, i));
        if (i < 3) hot.push_back(pool[$]);
      end
    end
    cfg.capacity = ways * 2;
    cfg.miss_queue = 6;
    cfg.pct_silent_drop = 20;
    cfg.snp_delay_min = 0;
    cfg.snp_delay_max = 24;
    cfg.home_in_stall_pct = 10;
    cfg.crd_stall_pct = 10;
    gha_tb.u_axi.ready_stall_pct = 10;
    gha_tb.u_axi.latency_jitter = 20;
    keep_done_log = 0;
    wait_ready();

    // Lines stay in the caches unless a snoop or a victim takes them, so the
    // sets fill up at once and every miss recalls a victim.
    for (int step = 0; step < 30000; step++) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        line_t line;
        int roll;
        if (!chance(30)) continue;
        roll = $urandom % 100;
        if (roll < 45) begin
          line = hot[$urandom % hot.size()];
          if (atomic_allowed(r, line)) void'(send_mixed_atomic(r, line, 0));
          continue;
        end
        line = pool[$urandom % pool.size()];
        if (roll < 50) void'(caches[r].evict(line, 0));
        else if (roll < 55) void'(caches[r].write_unique(line, chance(50)));
        else if (roll < 75) void'(caches[r].store(line));
        else void'(caches[r].load(line));
      end
      wait_cycles(1);
    end
    wait_idle();

    // recalls take trackers of the recall pool, above the reserved ones
    recalls = 0;
    recalls_on_runs = 0;
    foreach (snoop_log[k]) begin
      bit waiting;
      if (snoop_log[k].htid < cfg.n_req || snoop_log[k].htid >= cfg.n_req + 4) continue;
      recalls++;
      waiting = 0;
      foreach (atomic_log[i]) begin
        if (atomic_log[i].line == snoop_log[k].line && atomic_log[i].arrival <= snoop_log[k].when
            && atomic_log[i].completed > snoop_log[k].when) waiting = 1;
      end
      if (waiting) recalls_on_runs++;
    end
    compare_outcomes(hits, misses);
    note($sformatf("%0d atomics, %0d recall snoops, %0d of them while an atomic of the line waited, compares %0d hit %0d missed",
                   atomic_log.size(), recalls, recalls_on_runs, hits, misses));
    if (atomic_log.size() < 300) tb_error($sformatf("only %0d atomics completed", atomic_log.size()));
    if (recalls_on_runs == 0) tb_error("no recall met a waiting atomic");
    finish_test();
  endtask
endmodule
