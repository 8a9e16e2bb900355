// One ReadShared of a line nobody holds
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    line = 42'h12345;
    quiet_mesh(4);
    wait_ready();
    clear_logs();
    read_line(0, line);
    expect_state(0, line, `GHA_ST_E);
    expect_equal("snoops", snoops_seen(line), 0);
    expect_equal("memory reads", reads_of(line), 1);
    do_load(0, line);
    finish_test();
  endtask
endmodule
