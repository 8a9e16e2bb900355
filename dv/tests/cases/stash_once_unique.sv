// StashOnceUnique: SnpStashUnique, SnpInv with acks to home to every holder
// the requester included, E to the target, and no entry after a decline
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    line_t line;
    int snoops;
    string what;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();
    line = 42'h5_7000;
    snoops = 0;
    for (int pull = 1; pull >= 0; pull--) begin
      // no entry
      what = $sformatf("no entry, %s", pull ? "pulled" : "declined");
      stash_once_offer(what, line, 0, 2, 1, pull, `GHA_ST_E, '0);
      snoops++;
      if (pull) expect_entry(what, line, bit_of(2), 2);
      else expect_entry(what, line, '0, -1);
      if (pull) expect_forward_from(what, 3, line, 2);
      else expect_read_miss(what, 3, line);
      line++;

      // sharers 1 and 3, the requester 0 among them
      what = $sformatf("sharers with the requester, %s", pull ? "pulled" : "declined");
      read_line(2, line);
      read_line(0, line);
      read_line(1, line);
      read_line(3, line);
      evict_line(2, line);
      stash_once_offer(what, line, 0, 2, 1, pull, `GHA_ST_E, bit_of(0) | bit_of(1) | bit_of(3));
      snoops++;
      if (pull) expect_entry(what, line, bit_of(2), 2);
      else expect_entry(what, line, '0, -1);
      if (!pull) expect_read_miss(what, 1, line);
      line++;
    end
    expect_nothing_logged("StashOnceUnique");
    stash_counters_check("StashOnceUnique", 0, snoops);
    finish_test();
  endtask
endmodule
