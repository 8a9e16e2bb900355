// WriteUniqueFull and WriteUniquePtl in every directory state
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    done_record_t done;
    line = 42'h6_0140;
    quiet_mesh(4);
    wait_ready();

    // full, no entry: one memory write, no snoop
    clear_logs();
    do_write_unique(0, line, 1);
    wait_line(0, line);
    expect_equal("full no entry: snoops", snoops_seen(line), 0);
    expect_equal("full no entry: memory writes", writes_of(line), 1);

    // full, entry: SnpInv to every holder with acks to home
    read_line(1, line);
    read_line(2, line);
    clear_logs();
    do_write_unique(0, line, 1);
    wait_line(0, line);
    expect_equal("full entry: SnpInv acks to home", snoops_seen(line, `GHA_SNP_INV, -1, 0), 2);
    expect_state(1, line, `GHA_ST_I);
    expect_state(2, line, `GHA_ST_I);
    read_line(3, line);
    expect_state(3, line, `GHA_ST_E);

    // partial, owner X dirty: SnpCleanInv to X, merge over its line
    write_line(3, line);
    clear_logs();
    do_write_unique(0, line, 0);
    wait_line(0, line);
    expect_equal("partial dirty owner: SnpCleanInv", snoops_seen(line, `GHA_SNP_CLEAN_INV, 3), 1);
    expect_state(3, line, `GHA_ST_I);
    read_line(1, line);

    // partial, owner X clean (E)
    evict_line(1, line);
    read_line(2, line);
    expect_state(2, line, `GHA_ST_E);
    clear_logs();
    do_write_unique(0, line, 0);
    wait_line(0, line);
    expect_equal("partial clean owner: SnpCleanInv", snoops_seen(line, `GHA_SNP_CLEAN_INV, 2), 1);
    read_line(1, line);

    // partial, sharers: SnpInv acks to home, strobed write
    read_line(3, line);
    evict_line(1, line);
    expect_state(3, line, `GHA_ST_S);
    clear_logs();
    do_write_unique(0, line, 0);
    wait_line(0, line);
    expect_equal("partial sharers: SnpCleanInv", snoops_seen(line, `GHA_SNP_CLEAN_INV), 0);
    expect_equal("partial sharers: SnpInv", snoops_seen(line, `GHA_SNP_INV, 3, 0), 1);

    // partial, no entry
    clear_logs();
    do_write_unique(0, line, 0);
    wait_line(0, line);
    expect_equal("partial no entry: snoops", snoops_seen(line), 0);
    read_line(2, line);
    finish_test();
  endtask
endmodule
