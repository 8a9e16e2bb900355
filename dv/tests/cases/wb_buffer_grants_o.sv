// A forward answered from a WriteBack buffer grants O, so the first reader
// becomes the owner and the line is still dirty for the second reader
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_WRITE_BACK = 400;

  task automatic run();
    line_t line;
    line = 42'h1_6400;
    quiet_mesh(4);
    wait_ready();

    // cache 1 holds the line in M and writes it back; caches 0 and 2 read
    write_line(1, line);
    mesh.home_extra_lat[CLS_REQ][1] = SLOW_WRITE_BACK;
    do_evict(1, line);
    read_line(0, line);
    expect_state(0, line, `GHA_ST_O);
    clear_logs();
    read_line(2, line);
    expect_state(2, line, `GHA_ST_S);
    expect_equal("second read forwarded by cache 0", snoops_seen(line, `GHA_SNP_FWD_SHARED, 0), 1);
    expect_equal("second read's memory reads", reads_of(line), 0);

    // the WriteBack is stale; cache 0, the owner, writes the line back
    mesh.home_extra_lat[CLS_REQ][1] = 0;
    wait_line(1, line, 2 * SLOW_WRITE_BACK);
    expect_equal("cache 1's WriteBack answered with CompStale", last_done(1, line).stale, 1);
    evict_line(0, line);
    evict_line(2, line);
    read_line(3, line);
    finish_test();
  endtask
endmodule
