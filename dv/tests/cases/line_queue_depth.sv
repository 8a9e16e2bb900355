// Five transactions queued on one line: a WriteBack waiting for its write,
// a new read from the same cache, reads from two others and the recall of
// a miss whose set has only the line's way enabled
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    int ways;
    line_t line;
    line_t miss_line;
    ways = (cfg.n_req > 4) ? 16 : 8;
    line = 42'h1_7000;
    miss_line = same_set_line(line, 1);
    quiet_mesh(4);
    cfg.watchdog = 5000;
    max_cycles = 40000;
    wait_ready();
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, ((32'h1 << ways) - 1) & ~32'h1);
    write_line(0, line);

    // the WriteBack's B is held, so it stays at the head of the line
    mem_write_hold = 1;
    clear_logs();
    evict_line(0, line);
    do_load(0, line);
    wait_cycles(2);
    do_load(1, line);
    wait_cycles(2);
    do_store(2, line);
    wait_cycles(2);
    do_load(3, miss_line);
    while (reads_of(miss_line) == 0) wait_cycles(1);
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 0);
    wait_cycles(100);
    mem_write_hold = 0;

    for (int r = 0; r < 4; r++) begin
      wait_line(r, line);
      wait_line(r, miss_line);
    end
    // The recall ran right behind the WriteBack, found the line gone and
    // snooped nobody; the reads then went in arrival order.
    expect_state(3, miss_line, `GHA_ST_E);
    expect_equal("recall snoops of the line",
                 snoops_seen(line, `GHA_SNP_CLEAN_INV) + snoops_seen(line, `GHA_SNP_INV, -1, 0), 0);
    if (last_done(3, miss_line).done > last_done(0, line).done) tb_error("the miss finished after the line's next read");
    expect_state(0, line, `GHA_ST_I);
    expect_state(1, line, `GHA_ST_I);
    expect_state(2, line, `GHA_ST_M);
    finish_test();
  endtask
endmodule
