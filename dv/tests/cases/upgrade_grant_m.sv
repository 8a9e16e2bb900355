// An Upgrade from a requester that holds the line in O, after a forward
// from a WriteBack buffer, is granted M and the dirty data survives
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_WRITE_BACK = 400;

  task automatic run();
    line_t line;
    done_record_t done;
    line = 42'h1_6000;
    quiet_mesh(4);
    wait_ready();

    // cache 1 holds the line in M and writes it back; cache 0's read gets there first
    write_line(1, line);
    mesh.home_extra_lat[CLS_REQ][1] = SLOW_WRITE_BACK;
    do_evict(1, line);
    read_line(0, line);
    expect_state(0, line, `GHA_ST_O);

    // the Upgrade has no one to invalidate and is granted M
    clear_logs();
    write_line(0, line);
    done = last_done(0, line);
    expect_equal("Upgrade completed without data", done.had_data, 0);
    expect_equal("Upgrade AckCnt", done.ack_cnt, 0);
    expect_equal("Upgrade grant", done.grant, `GHA_ST_M);
    expect_equal("Upgrade snoops", snoop_log.size(), 0);

    // cache 0 must write the line back, the old WriteBack is stale
    evict_line(0, line);
    wait_memory_quiet(50);
    expect_equal("memory writes of cache 0's WriteBack", writes_of(line), 1);
    mesh.home_extra_lat[CLS_REQ][1] = 0;
    wait_line(1, line, 2 * SLOW_WRITE_BACK);
    expect_equal("cache 1's WriteBack answered with CompStale", last_done(1, line).stale, 1);

    // a third reader gets cache 0's data from memory
    read_line(2, line);
    finish_test();
  endtask
endmodule
