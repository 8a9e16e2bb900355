// Read misses with a full snoop filter, so that every miss recalls a victim
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  int ways;
  int sets;
  int next_cache;

  // a random line of the given set that no cache holds
  function automatic line_t line_in_set(int set);
    line_t line;
    do begin
      line = caches[0].pick_line();
      line = line ^ line_t'(set_of(line) ^ set);
    end while (global_state.exists(line));
    return line;
  endfunction

  function automatic line_t fresh_line();
    line_t line;
    do line = caches[0].pick_line(); while (global_state.exists(line));
    return line;
  endfunction

  // Hand the line to the next cache with room, round robin.
  function automatic bit issue_miss(line_t line);
    for (int tries = 0; tries < cfg.n_req; tries++) begin
      int cache;
      cache = (next_cache + tries) % cfg.n_req;
      if (caches[cache].has_room() && caches[cache].load(line)) begin
        next_cache = cache + 1;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic longint lines_held();
    longint held;
    held = 0;
    for (int r = 0; r < cfg.n_req; r++) held += caches[r].state.num();
    return held;
  endfunction

  function automatic int full_sets();
    int count;
    count = 0;
    foreach (set_lines[set]) if (set_lines[set].num() == ways) count++;
    return count;
  endfunction

  task automatic run();
    longint entries;
    longint start_beats;
    longint start_cycle;
    longint start_requests;
    longint start_snoops;
    longint misses;
    longint evicts;
    longint snoops;
    real busy;
    line_t line;
    int clean_inv;

    ways = gha_tb.SF_WAYS;
    sets = 1 << cfg.set_w;
    entries = longint'(ways) * sets;

    // Caches together hold an eighth more lines than the filter, so the
    // filter runs out of ways before any cache runs out of room.
    cfg.capacity = int'(entries / cfg.n_req + entries / (8 * cfg.n_req));
    cfg.lat_min = 2;
    cfg.lat_max = 2;
    cfg.miss_queue = 12;
    cfg.evict_buffers = 8;
    cfg.random_lines = 1;
    gha_tb.u_axi.read_latency = 150;
    gha_tb.u_axi.latency_jitter = 0;
    wait_ready();
    next_cache = 0;

    // warm-up
    // One miss to each set in turn fills every way with no recall.
    line = line_in_set(0);
    for (longint filled = 0; filled < entries;) begin
      if (issue_miss(line)) begin
        filled++;
        if (filled % 16384 == 0) note($sformatf("warm-up: %0d of %0d entries", filled, entries));
        if (filled < entries) line = line_in_set(int'(filled % sets));
      end
      wait_cycles(2);
    end
    wait_idle();
    expect_equal("snoops during warm-up", snoop_log.size(), 0);
    expect_equal("sets holding a line", set_lines.num(), sets);
    expect_equal("full sets", full_sets(), sets);
    expect_equal("lines held after warm-up", lines_held(), entries);
    note($sformatf("warm-up done, %0d lines in %0d full sets", lines_held(), full_sets()));
    clear_logs();

    // steady state
    start_requests = stat_requests;
    misses = 0;
    line = fresh_line();
    for (int step = 0; step < 7000; step++) begin
      if (step == 2000) begin
        start_beats = gha_tb.u_axi.r_beats;
        start_cycle = cycle;
        start_snoops = snoop_log.size();
      end
      if (issue_miss(line)) begin
        misses++;
        line = fresh_line();
      end
      wait_cycles(2);
    end
    busy = 100.0 * real'(gha_tb.u_axi.r_beats - start_beats) / real'(cycle - start_cycle);
    snoops = snoop_log.size() - start_snoops;
    figure_info(cfg.n_req > 4 ? "r_busy_full_sf" : "r_busy_full_sf_small", busy, "%");
    note($sformatf("window of %0d cycles: %0d snoops", cycle - start_cycle, snoops));
    wait_idle();

    // With every set full and no Evict, each miss recalls exactly one
    // victim with one SnpCleanInv to its only holder.
    evicts = longint'(stat_requests - start_requests) - misses;
    clean_inv = 0;
    foreach (snoop_log[i]) if (snoop_log[i].opcode == `GHA_SNP_CLEAN_INV) clean_inv++;
    note($sformatf("after warm-up: %0d misses, %0d Evicts, %0d snoops", misses, evicts, snoop_log.size()));
    if (evicts == 0) begin
      expect_equal("snoops after warm-up", snoop_log.size(), misses);
      expect_equal("SnpCleanInv after warm-up", clean_inv, misses);
      expect_equal("lines held at the end", lines_held(), entries);
      expect_equal("full sets at the end", full_sets(), sets);
    end
    finish_test_no_flush();
  endtask
endmodule
