// Stashes of different lines to one target and to several, sent together:
// free in order, and each target answers each stash on its own
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    line_t base;
    int count;
    quiet_mesh(4);
    cfg.lat_min = 2;
    cfg.lat_max = 12;
    cfg.snp_delay_max = 8;
    cfg.miss_queue = 8;
    cfg.stash_pull_pct = 60;
    wait_ready();
    stash_counters_start();
    count = 0;

    // twelve lines to target 3 from requesters 0 to 2, then twelve to targets 0 to 3 in turn
    for (int round = 0; round < 2; round++) begin
      base = 42'h6_E000 + round * 256;
      stash_answer_log.delete();
      for (int i = 0; i < 12; i++) begin
        int target;
        target = (round == 0) ? 3 : (i + 1) % 4;
        send_stash(round == 0 ? i % 3 : i % 4, base + i * 3, i % 4, target);
        count++;
      end
      wait_idle();
      wait_memory_quiet(20);
      for (int i = 0; i < 12; i++) begin
        if (stash_answers(base + i * 3) != 1) begin
          tb_error($sformatf("round %0d: line %h has %0d stash answers", round, base + i * 3, stash_answers(base + i * 3)));
        end
      end
    end
    stash_counters_check("stashes of different lines", 0, count);
    finish_test();
  endtask
endmodule
