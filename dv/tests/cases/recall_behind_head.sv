// A miss recalls a busy victim whose chain holds a CleanInvalid at its head
// and a read behind it: the recall goes right behind the head, ahead of the read
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_SNOOP = 150;

  task automatic run();
    int ways;
    int bank;
    line_t line0;
    line_t line1;
    line_t filler;
    ways = (cfg.n_req > 4) ? 16 : 8;
    line0 = 42'h1_7400;
    line1 = same_set_line(line0, 1);
    bank = set_of(line0) % 4;
    quiet_mesh(4);
    cfg.watchdog = 5000;
    max_cycles = 40000;
    wait_ready();
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, ((32'h1 << ways) - 1) & ~32'h1);

    // requester 0 misses on line 0; its memory read is held so that a
    // CleanInvalid from 1 and a read from 2 are linked behind it
    mem_read_hold = 1;
    do_load(0, line0);
    while (reads_of(line0) == 0) wait_cycles(1);
    do_clean(1, line0, 1);
    wait_cycles(2);
    do_load(2, line0);
    while (arrival_of(2, line0) < 0) wait_cycles(1);
    wait_cycles(10);

    // the read ends and hands the line to the CleanInvalid, whose snoop
    // reaches requester 0 late
    mesh.cache_extra_lat[CLS_SNP][0] = SLOW_SNOOP;
    mem_read_hold = 0;
    while (snoops_seen(line0, `GHA_SNP_CLEAN_INV, 0) == 0) wait_cycles(1);

    // requester 0 reads line 1 of the same set while requester 3 keeps the bank busy
    filler = 42'h1_8000;
    for (int i = 0; i < 4; i++) begin
      while (set_of(filler) % 4 != bank || set_of(filler) == set_of(line0)) filler++;
      do_load(3, filler);
      filler++;
    end
    do_load(0, line1);
    wait_cycles(SLOW_SNOOP);
    mesh.cache_extra_lat[CLS_SNP][0] = 0;
    wait_line(0, line1);
    wait_line(2, line0);
    wait_idle();

    // line 1 was placed first, then recalled for requester 2's read of line 0
    if (last_done(0, line1).done > last_done(2, line0).done) tb_error("requester 2's read finished before the recall");
    if (snoops_seen(line1, -1, 0) == 0) tb_error("line 1 was never recalled from requester 0");
    expect_state(0, line1, `GHA_ST_I);
    expect_state(2, line0, `GHA_ST_E);
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 0);
    finish_test();
  endtask
endmodule
