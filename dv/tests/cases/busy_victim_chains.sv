// A miss whose every candidate way is a busy line with a chain behind it, for a range of chain arrival times
`include "gha_defs.vh"

// The recall joins the victim's chain directly behind its transaction and
// ahead of the waiting read, which is then decided as a miss once the
// recall has removed the line, and recalls a second line.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_SNOOP = 300;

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

    // the owner holds every way of the set
    for (int i = 0; i < ways; i++) read_line(0, same_set_line(base, i));

    // a read of every line waits on a slow forward, so every way is busy
    mesh.cache_extra_lat[CLS_SNP][0] = SLOW_SNOOP;
    clear_logs();
    for (int i = 0; i < ways; i++) do_load(reader, same_set_line(base, i));
    for (int i = 0; i < ways; i++) begin
      while (snoops_seen(same_set_line(base, i), `GHA_SNP_FWD_SHARED, 0) == 0) wait_cycles(1);
    end

    // a second read of every line joins its chain around the time of the miss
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

    // The busy victim is recalled first. Its chained read then finds no
    // entry, misses into the full set and recalls a second, idle line.
    victim = '0;
    first_recall = -1;
    recalled = 0;
    foreach (snoop_log[k]) begin
      if (snoop_log[k].opcode != `GHA_SNP_CLEAN_INV || snoop_log[k].line == miss_line) continue;
      if (first_recall < 0) begin
        first_recall = snoop_log[k].when;
        victim = snoop_log[k].line;
      end
    end
    for (int i = 0; i < ways; i++) if (snoops_seen(same_set_line(base, i), `GHA_SNP_CLEAN_INV) > 0) recalled++;
    expect_equal($sformatf("offset %0d: lines recalled", offset), recalled, 2);
    if (first_recall < 0) begin
      tb_error($sformatf("offset %0d: no recall", offset));
    end else begin
      expect_equal($sformatf("offset %0d: memory read of the chained read of the victim", offset), reads_of(victim), 1);
      expect_state(chained, victim, `GHA_ST_E);
      expect_state(reader, victim, `GHA_ST_I);
      expect_state(0, victim, `GHA_ST_I);
    end

    // leave the set empty for the next case
    for (int i = 0; i <= ways; i++) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        if (caches[r].get_state(same_set_line(base, i)) != `GHA_ST_I) evict_line(r, same_set_line(base, i));
      end
    end
    wait_idle();
  endtask

  task automatic run();
    quiet_mesh(4);
    cfg.capacity = 1000;
    cfg.miss_queue = 64;
    wait_ready();
    for (int offset = -6; offset <= 10; offset += 2) run_case(42'h7_1000 + line_t'(offset + 64) * 42'h100, offset);
    finish_test();
  endtask
endmodule
