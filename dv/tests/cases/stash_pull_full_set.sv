// A stash into a set whose every way is busy, the target pulling: the
// CompData waits until the recall has written the target's entry
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    longint data_wait;
    longint worst;
    quiet_mesh(4);
    cfg.watchdog = 5000;
    wait_ready();
    stash_counters_start();
    worst = 0;
    for (int kind = 0; kind < 4; kind++) begin
      busy_set_stash({stash_kind_name(kind), ", target pulls"}, 42'h3_7000 + kind * 64, kind, 1, -1, data_wait);
      if (data_wait > worst) worst = data_wait;
    end
    figure_info("stash_compdata_after_pull_with_recall", real'(worst), "cycles");
    stash_counters_check("full set, pull", 0, 4);
    finish_test();
  endtask
endmodule
