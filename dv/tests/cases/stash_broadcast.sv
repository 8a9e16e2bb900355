// Forced broadcast with the target not present: the write's SnpInv reaches
// the target, and the stash snoop follows its answer in a snoop of its own
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    line_t line;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
    line = 42'h5_3000;

    // the counterexample: requester 1 holds the line, 2 writes it with a stash to 3
    read_line(1, line);
    stash_after_own_snoop("full write, holder 1", line, 2, 3, STASH_WRITE_FULL, 1, `GHA_SNP_INV, 0);
    expect_state(1, line, `GHA_ST_I);
    expect_forward_from("full write, holder 1", 0, line, 3);

    line++;
    read_line(1, line);
    evict_line(1, line);
    read_line(0, line);
    stash_after_own_snoop("partial write, sharer 0", line, 2, 3, STASH_WRITE_PTL, 1, `GHA_SNP_INV, 0);
    expect_state(0, line, `GHA_ST_I);

    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h0);
    expect_nothing_logged("forced broadcast");
    stash_counters_check("forced broadcast", 0, 2);
    finish_test();
  endtask
endmodule
