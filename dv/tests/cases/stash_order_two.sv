// Two stashes of one line, served in arrival order: the second is decided on
// the entry the first one leaves
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  localparam int REQUESTER = 0;
  localparam int FIRST = 3;
  localparam int SECOND = 1;

  task automatic two_stashes(string what, line_t line, int first_kind, int second_kind, bit first_pull,
                             output int offered);
    int waited;
    caches[FIRST].pull_pct = first_pull ? 100 : 0;
    caches[SECOND].pull_pct = 100;
    wait_memory_quiet(20);
    clear_logs();
    stash_answer_log.delete();
    send_stash(REQUESTER, line, first_kind, FIRST);
    waited = 0;
    while (arrival_of(REQUESTER, line) < 0 && waited < 1000 && caches[REQUESTER].line_busy(line)) begin
      wait_cycles(1);
      waited++;
    end
    send_stash(2, line, second_kind, SECOND);
    wait_line(2, line);
    wait_stash_done(line);
    expect_equal({what, ": stash snoops to the first target"}, snoops_seen(line, -1, FIRST) >= 1, 1);
    offered = snoops_seen(line, -1, SECOND) > 0;
  endtask

  task automatic run();
    line_t line;
    int offered;
    int snoops;
    int drops;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    line = 42'h5_F000;
    snoops = 0;
    drops = 0;

    // the specification's example: the first target pulls and owns the line, so the second StashOnceShared is dropped
    two_stashes("StashOnceShared twice, first pulls", line, STASH_ONCE_SHARED, STASH_ONCE_SHARED, 1, offered);
    expect_equal("StashOnceShared twice, first pulls: second offered", offered, 0);
    expect_state(FIRST, line, `GHA_ST_E);
    expect_state(SECOND, line, `GHA_ST_I);
    expect_entry("StashOnceShared twice, first pulls", line, bit_of(FIRST), FIRST);
    snoops++;
    drops++;
    line++;

    // the first target declines: the second finds no entry and offers the line in E
    two_stashes("StashOnceShared twice, first declines", line, STASH_ONCE_SHARED, STASH_ONCE_SHARED, 0, offered);
    expect_equal("StashOnceShared twice, first declines: second offered", offered, 1);
    expect_stash("StashOnceShared twice, first declines", line, SECOND, `GHA_SNP_STASH_SHARED, 1, `GHA_ST_E);
    expect_state(FIRST, line, `GHA_ST_I);
    snoops += 2;
    line++;

    // two write stashes: the second snoops the first target, which pulled, before it offers the line
    two_stashes("two write stashes, first pulls", line, STASH_WRITE_FULL, STASH_WRITE_FULL, 1, offered);
    expect_equal("two write stashes, first pulls: SnpInv to the first target", snoops_seen(line, `GHA_SNP_INV, FIRST, 0), 1);
    expect_stash("two write stashes, first pulls", line, SECOND, `GHA_SNP_STASH_UNIQUE, 1, `GHA_ST_E);
    expect_state(FIRST, line, `GHA_ST_I);
    snoops += 2;
    line++;

    // a write stash behind a StashOnceUnique whose target pulled
    two_stashes("StashOnceUnique then write stash", line, STASH_ONCE_UNIQUE, STASH_WRITE_PTL, 1, offered);
    expect_stash("StashOnceUnique then write stash", line, SECOND, `GHA_SNP_STASH_UNIQUE, 1, `GHA_ST_E);
    expect_state(FIRST, line, `GHA_ST_I);
    snoops += 2;

    stash_counters_check("two stashes of one line", drops, snoops);
    finish_test();
  endtask
endmodule
