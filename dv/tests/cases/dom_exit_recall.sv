// Victim recalls meet the exit walk on the same lines: the leaving
// requester gets exactly one snoop a line and loses no data
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  int leaving;
  int owner;

  // Fill one set with lines that the leaving cache holds in S and the owner
  // in O, then fire misses into the set from the other requesters. With a
  // lead of a few cycles the victim recalls start ahead of the walk,
  // otherwise they meet its recalls.
  task automatic round(line_t base, int lead, output int victim_snoops);
    line_t held[$];
    int ways;
    int missers;
    ways = (cfg.n_req > 4) ? 16 : 8;
    missers = cfg.n_req - 2;
    for (int i = 0; i < ways; i++) begin
      line_t line;
      line = same_set_line(base, 16'h100 + i);
      read_line(owner, line);
      read_line(leaving, line);
      expect_state(leaving, line, `GHA_ST_S);
      held.push_back(line);
    end
    clear_logs();
    fork
      begin
        wait_cycles(lead);
        exit_domain(leaving, 100);
      end
      for (int k = 0; k < 8; k++) begin
        do_load(2 + k % missers, same_set_line(base, 16'h200 + k));
        wait_cycles(2);
      end
    join
    wait_idle();

    victim_snoops = 0;
    foreach (held[i]) begin
      expect_equal($sformatf("snoops to the leaving cache for line %h", held[i]), snoops_seen(held[i], -1, leaving), 1);
      victim_snoops += snoops_seen(held[i], `GHA_SNP_INV, leaving, 0);
    end
    note($sformatf("lead %0d: %0d of %0d lines reached the leaving cache through a victim recall", lead,
                   victim_snoops, ways));
    enter_domain(leaving);
  endtask

  task automatic run();
    int victim_snoops;
    leaving = 1;
    owner = 0;
    cfg.capacity = 64;
    quiet_mesh(4);
    wait_ready();

    // set 0 is the first set of every pass
    round(42'h0, 12, victim_snoops);
    if (victim_snoops == 0) tb_error("no victim recall reached the leaving cache ahead of the walk");
    round(42'h4, 0, victim_snoops);
    for (int i = 0; i < 8; i++) read_line(leaving, same_set_line(42'h0, 16'h200 + i));
    finish_test();
  endtask
endmodule
