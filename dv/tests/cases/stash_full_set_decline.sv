// Write stash into a set whose every way is busy, the target declining at
// once and a ReadShared of the line right behind the stash
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    longint data_wait;
    quiet_mesh(4);
    cfg.watchdog = 5000;
    wait_ready();
    stash_counters_start();
    busy_set_stash("WriteUniqueFull, target declines", 42'h3_5000, STASH_WRITE_FULL, 0, 0, data_wait);
    stash_counters_check("full set, decline", 0, 1);
    finish_test();
  endtask
endmodule
