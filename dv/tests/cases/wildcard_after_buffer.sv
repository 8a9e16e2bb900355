// A wildcard broadcast reaches a WriteBack buffer that has already passed
// its dirty line on, and the new owner that wrote the line since
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_WRITE_BACK = 600;

  task automatic run();
    int ways;
    int set;
    line_t line;
    logic [31:0] value;
    ways = (cfg.n_req > 4) ? 16 : 8;
    line = 42'h2_5000;
    set = set_of(line);
    quiet_mesh(4);
    cfg.watchdog = 5000;
    max_cycles = 40000;
    wait_ready();

    // the line goes into way 0, the only way enabled while it is filled
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, ((32'h1 << ways) - 1) & ~32'h1);
    write_line(0, line);
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 0);

    // cache 0's WriteBack is slow to reach the home, so cache 1's read is
    // forwarded to the WriteBack buffer and gets the line in O
    mesh.home_extra_lat[CLS_REQ][0] = SLOW_WRITE_BACK;
    do_evict(0, line);
    read_line(1, line);
    expect_state(1, line, `GHA_ST_O);
    expect_equal("buffer answers", caches[0].buffer_answers, 1);
    wait_cycles(60);

    // cache 1 upgrades and writes; its row write turns way 0 into a wildcard
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, 0, 1));
    write_line(1, line);
    expect_state(1, line, `GHA_ST_M);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal("injection applied", value[0], 0);

    // cache 2's read misses every good way: the broadcast meets the
    // answered buffer of cache 0 and the dirty line of cache 1
    clear_logs();
    read_line(2, line);
    expect_equal("broadcast to cache 0", snoops_seen(line, `GHA_SNP_CLEAN_INV, 0), 1);
    expect_equal("broadcast to cache 1", snoops_seen(line, `GHA_SNP_CLEAN_INV, 1), 1);
    expect_equal("buffer answers", caches[0].buffer_answers, 1);
    expect_equal("memory writes of the broadcast", writes_of(line), 1);

    // the WriteBack arrives last and is stale
    mesh.home_extra_lat[CLS_REQ][0] = 0;
    wait_line(0, line, 2 * SLOW_WRITE_BACK);
    expect_equal("WriteBack answered with CompStale", last_done(0, line).stale, 1);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal("logged class", value[3:0], ERRC_SF_UNCORRECTABLE);
    read_line(3, line);
    finish_test();
  endtask
endmodule
