// Write stash with a B 300 cycles late and the target's CompAck long before
// it, with an AtomicLoad and a WriteUniqueFull of the line behind the stash
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    line_t line;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    gha_tb.u_axi.write_latency = 300;
    gha_tb.u_axi.latency_jitter = 0;
    gha_tb.u_axi.reorder = 1;
    line = 42'h5_8000;
    stash_with_late_b("atomic behind", line, 3, 1, 2, -1, 0);
    stash_with_late_b("WriteUniqueFull behind", line + 1, 3, 1, -1, 2, 0);
    stash_with_late_b("atomic and WriteUniqueFull behind", line + 2, 3, 1, 2, 0, 0);
    gha_tb.u_axi.write_latency = 20;
    gha_tb.u_axi.latency_jitter = 4;

    // the lines are read back against the image
    for (int k = 0; k < 3; k++) read_line(0, line + k);
    stash_counters_check("late B", 0, 3);
    finish_test();
  endtask
endmodule
