// An Upgrade from a requester whose E line a CleanShared turned into S:
// the dataless Comp grants M and the requester completes with its own copy
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    done_record_t done;
    line = 42'h1_6800;
    quiet_mesh(4);
    wait_ready();
    read_line(1, line);
    expect_state(1, line, `GHA_ST_E);
    do_clean(2, line, 0);
    wait_line(2, line);
    expect_state(1, line, `GHA_ST_S);

    clear_logs();
    write_line(1, line);
    done = last_done(1, line);
    expect_equal("Upgrade completed without data", done.had_data, 0);
    expect_equal("Upgrade grant", done.grant, `GHA_ST_M);
    expect_equal("Upgrade AckCnt", done.ack_cnt, 0);
    expect_equal("Upgrade snoops", snoop_log.size(), 0);
    expect_state(1, line, `GHA_ST_M);
    read_line(0, line);
    finish_test();
  endtask
endmodule
