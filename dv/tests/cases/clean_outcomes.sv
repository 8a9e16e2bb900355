// CleanShared and CleanInvalid in every directory state
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    line = 42'h7_0180;
    quiet_mesh(4);
    wait_ready();

    // no entry
    clear_logs();
    do_clean(0, line, 0);
    wait_line(0, line);
    do_clean(0, line, 1);
    wait_line(0, line);
    expect_equal("no entry: snoops", snoops_seen(line), 0);
    expect_equal("no entry: memory writes", writes_of(line), 0);

    // CleanShared, owner X dirty: SnpCleanShared, memory write, X keeps S
    write_line(1, line);
    clear_logs();
    do_clean(0, line, 0);
    wait_line(0, line);
    wait_memory_quiet(50);
    expect_equal("owner dirty: SnpCleanShared", snoops_seen(line, `GHA_SNP_CLEAN_SHARED, 1), 1);
    expect_equal("owner dirty: memory writes", writes_of(line), 1);
    expect_state(1, line, `GHA_ST_S);

    // CleanShared, sharers: Comp at once
    clear_logs();
    do_clean(0, line, 0);
    wait_line(0, line);
    expect_equal("sharers: snoops", snoops_seen(line), 0);

    // the sharer is no owner now: a reader gets S from memory
    clear_logs();
    read_line(2, line);
    expect_state(2, line, `GHA_ST_S);
    expect_equal("after clean: memory reads", reads_of(line), 1);

    // CleanInvalid, entry with owner and sharer
    write_line(3, line);
    read_line(2, line);
    clear_logs();
    do_clean(0, line, 1);
    wait_line(0, line);
    wait_memory_quiet(50);
    expect_equal("entry: SnpCleanInv to the owner", snoops_seen(line, `GHA_SNP_CLEAN_INV, 3), 1);
    expect_equal("entry: SnpInv to the sharer", snoops_seen(line, `GHA_SNP_INV, 2, 0), 1);
    expect_equal("entry: memory writes", writes_of(line), 1);
    expect_state(3, line, `GHA_ST_I);
    expect_state(2, line, `GHA_ST_I);

    // entry freed: the next reader gets E
    read_line(1, line);
    expect_state(1, line, `GHA_ST_E);
    finish_test();
  endtask
endmodule
