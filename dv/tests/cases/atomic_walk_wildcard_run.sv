// Exit walks that meet runs of atomics in a set with a wildcard way
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_atomic_mix.svh"

  localparam int SLOW_SNOOP = 150;

  bit streaming;

  // Every requester but the leaving one keeps two atomics in flight on the
  // rebuilt line and one on the shared line, so runs are nearly always open.
  task automatic stream(int leaving, line_t rebuilt, line_t shared);
    while (streaming) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        if (r == leaving) continue;
        if (atomics_of(r, rebuilt) < 2 && chance(40)) void'(send_mixed_atomic(r, rebuilt, 40));
        if (atomics_of(r, shared) < 1 && chance(15)) void'(send_mixed_atomic(r, shared, 40));
      end
      wait_cycles(1);
    end
  endtask

  task automatic run();
    int leaving;
    int set;
    int met;
    int broadcasts;
    line_t line;
    line_t other;
    line_t shared;
    line_t rebuilt;
    longint from;
    leaving = 0;
    quiet_mesh(4);
    cfg.miss_queue = 8;
    max_cycles = 1000000;
    wait_ready();

    // a set that the walk reaches within a few cycles of a pass start
    line = 42'h52_0000;
    while (set_of(line) != 2) line++;
    set = set_of(line);
    other = same_set_line(line, 2);
    shared = same_set_line(line, 3);

    rebuild_wildcard_line(1, leaving, line, other, rebuilt);
    if (rebuilt == other || rebuilt == shared) tb_error($sformatf("rebuilt line %h is a line in a good way", rebuilt));
    enter_domain(leaving);

    met = 0;
    for (int round = 0; round < 3; round++) begin
      // the leaving requester and one other share a line in a good way
      read_line(leaving, shared);
      read_line(2, shared);
      clear_logs();
      from = cycle;

      // The first atomic of the shared line waits on the leaving cache's slow
      // SnpInv while the walk looks at the set. In the first round streaming
      // starts ahead of it, so the leaving cache usually loses the line before
      // its exit. Later rounds start streaming behind it, so the cache still
      // holds the line when it sends DomainExit.
      streaming = 1;
      if (round == 0) begin
        fork
          stream(leaving, rebuilt, shared);
        join_none
        wait_cycles(60);
      end
      mesh.cache_extra_lat[CLS_SNP][leaving] = SLOW_SNOOP;
      do_atomic_arrived(1, `GHA_REQ_ATOMIC_LOAD, shared, COUNTER_OFFSET, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 1);
      if (round > 0) begin
        fork
          stream(leaving, rebuilt, shared);
        join_none
        wait_cycles(round * 40);
      end
      exit_domain(leaving, 100);
      wait_cycles(200);
      streaming = 0;
      mesh.cache_extra_lat[CLS_SNP][leaving] = 0;
      for (int r = 0; r < cfg.n_req; r++) wait_atomics(r);
      wait_idle();
      wait_memory_quiet(50);

      // the walk broadcast the rebuilt line at least once
      broadcasts = 0;
      foreach (snoop_log[k]) begin
        if (snoop_log[k].line == rebuilt && snoop_log[k].tgt == leaving && snoop_log[k].opcode == `GHA_SNP_CLEAN_INV
            && !snoop_of_atomic(snoop_log[k])) broadcasts++;
      end
      if (broadcasts == 0) tb_error($sformatf("round %0d: the walk sent no recall of rebuilt line %h", round, rebuilt));
      met += check_recall_order(rebuilt, from, $sformatf("round %0d", round));
      met += check_recall_order(shared, from, $sformatf("round %0d", round));
      check_counter(rebuilt, $sformatf("round %0d", round));
      check_counter(shared, $sformatf("round %0d", round));
      note($sformatf("round %0d: %0d atomics on the rebuilt line, %0d on the shared line, %0d walk snoops of the rebuilt line",
                     round, atomics_on(rebuilt), atomics_on(shared), broadcasts));
      enter_domain(leaving);
    end
    note($sformatf("%0d recall snoops met waiting atomics", met));
    if (met == 0) tb_error("no recall snoop fell while an atomic of its line was waiting");
    finish_test();
  endtask
endmodule
