// All ways but the last disabled through WI_WAY_DISABLE, and the last one
// holds a busy line when a miss to its set arrives
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_SNOOP = 300;

  task automatic run();
    int ways;
    line_t first;
    line_t second;
    line_t third;
    line_t other;
    ways = (cfg.n_req > 4) ? 16 : 8;
    first = 42'h3_8000;
    second = same_set_line(first, 1);
    third = same_set_line(first, 2);
    other = 42'h3_9000;
    quiet_mesh(4);
    cfg.watchdog = 5000;
    max_cycles = 40000;
    wait_ready();
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, (32'h1 << (ways - 1)) - 1);

    // the only enabled way takes the first line, which then gets busy
    read_line(0, first);
    mesh.cache_extra_lat[CLS_SNP][0] = SLOW_SNOOP;
    clear_logs();
    do_load(1, first);
    while (snoops_seen(first, `GHA_SNP_FWD_SHARED, 0) == 0) wait_cycles(1);

    // a second line of the set must recall it
    read_line(2, second);
    mesh.cache_extra_lat[CLS_SNP][0] = 0;
    wait_idle();
    expect_state(2, second, `GHA_ST_E);
    expect_state(0, first, `GHA_ST_I);
    expect_state(1, first, `GHA_ST_I);
    expect_equal("first line's read finished", last_done(1, first).had_data, 1);

    // ways enabled again: a third line of the set finds a free way
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 0);
    clear_logs();
    read_line(3, third);
    expect_equal("snoops for a miss with free ways", snoop_log.size(), 0);
    expect_state(2, second, `GHA_ST_E);

    // every way disabled: the mask is ignored for a set with no enabled good way
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, (32'h1 << ways) - 1);
    read_line(1, other);
    expect_state(1, other, `GHA_ST_E);
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 0);
    finish_test();
  endtask
endmodule
