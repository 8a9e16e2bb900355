// Stream of WriteUniqueFull with a stash from four requesters, one request
// every 4 cycles, each naming the next requester: lines reach their targets
// at 90% of the offered rate or more, with a cold snoop filter and with full
// sets where every stash recalls a victim
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int REQUESTS = 400;
  localparam int GAP = 4;
  localparam int WARM = 100;

  // Send the stream and return the delivered share of the offered rate in
  // the steady state, from the WARM-th request to the last.
  task automatic stream(string what, line_t lines[$], output real share, output int recalls);
    longint first;
    longint start;
    longint stop;
    int sent;
    int filled;
    int missed;
    int fills[line_t];
    stash_answer_log.delete();
    clear_logs();
    wait_cycles(20);
    first = cycle;
    start = -1;
    stop = -1;
    for (sent = 0; sent < REQUESTS; sent++) begin
      int r;
      r = sent % 4;
      if (sent == WARM) start = cycle;
      while (!caches[r].write_unique(lines[sent], 1, 1, 4'((r + 1) % 4))) wait_cycles(1);
      wait_cycles(GAP);
    end
    stop = cycle;
    wait_idle();
    wait_memory_quiet(20);

    filled = 0;
    foreach (stash_answer_log[i]) begin
      if (!stash_answer_log[i].pulled) begin
        tb_error($sformatf("%s: requester %0d declined the stash of line %h", what, stash_answer_log[i].cache,
                           stash_answer_log[i].line));
        continue;
      end
      if (fills.exists(stash_answer_log[i].line)) fills[stash_answer_log[i].line]++;
      else fills[stash_answer_log[i].line] = 1;
      if (stash_answer_log[i].filled >= start && stash_answer_log[i].filled < stop) filled++;
    end
    missed = 0;
    foreach (lines[i]) begin
      if (!fills.exists(lines[i]) || fills[lines[i]] != 1) begin
        if (missed == 0) begin
          tb_error($sformatf("%s: line %h reached its target %0d times", what, lines[i],
                             fills.exists(lines[i]) ? fills[lines[i]] : 0));
        end
        missed++;
      end
    end
    if (missed > 1) tb_error($sformatf("%s: %0d lines in all did not reach their target exactly once", what, missed));
    share = 100.0 * real'(filled) * real'(GAP) / real'(stop - start);

    // Each line is new and its write sends no snoop of its own, so every
    // snoop but the stash snoops belongs to a victim recall.
    recalls = 0;
    foreach (snoop_log[i]) if (!is_stash_snoop(5'(snoop_log[i].opcode))) recalls++;
    note($sformatf("%s: %0d lines reached their targets in %0d cycles of the steady state, %0d requests in %0d cycles", what,
                   filled, stop - start, REQUESTS, stop - first));
  endtask

  task automatic run();
    line_t lines[$];
    int ways;
    int sets;
    real cold;
    real full;
    int recalls;
    quiet_mesh(4);
    cfg.capacity = 100000;
    cfg.miss_queue = 8;
    cfg.stash_buffers = 8;
    cfg.stash_pull_pct = 100;
    wait_ready();
    stash_counters_start();
    ways = (cfg.n_req > 4) ? 16 : 8;

    // cold snoop filter, distinct lines
    for (int i = 0; i < REQUESTS; i++) lines.push_back(42'h7_0000 + i * 5);
    stream("cold snoop filter", lines, cold, recalls);

    // full sets: each line falls in a set already full of idle lines
    sets = REQUESTS / ways;
    lines.delete();
    for (int s = 0; s < sets; s++) begin
      line_t base;
      base = 42'h9_0000 + s * 3;
      for (int i = 0; i < ways; i++) read_line(s % 4, same_set_line(base, i));
    end
    wait_memory_quiet(20);
    for (int i = 0; i < REQUESTS; i++) lines.push_back(same_set_line(42'h9_0000 + (i % sets) * 3, ways + i / sets));
    stream("full sets", lines, full, recalls);
    if (recalls < REQUESTS) tb_error($sformatf("full sets: %0d recall snoops for %0d stashes", recalls, REQUESTS));

    figure("stash_stream_cold", cold, "%", cold >= 90.0);
    figure("stash_stream_full", full, "%", full >= 90.0);
    stash_counters_check("stream", 0, 2 * REQUESTS);
    finish_test();
  endtask
endmodule
