// The model's counterexample of a declined stash ending before its entry
// write, for every kind of stash into a set whose every way is busy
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
    for (int kind = 0; kind < 4; kind++) begin
      busy_set_stash({stash_kind_name(kind), ", target declines, read behind"}, 42'h3_6000 + kind * 64, kind, 0, 0,
                     data_wait);
      busy_set_stash({stash_kind_name(kind), ", target declines, nothing behind"}, 42'h3_6800 + kind * 64, kind, 0, -1,
                     data_wait);
    end
    stash_counters_check("full set, decline", 0, 8);
    finish_test();
  endtask
endmodule
