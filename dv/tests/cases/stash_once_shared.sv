// StashOnceShared of a line with no entry: SnpStashShared, E to the target
// after a pull, no entry after a decline
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    line_t line;
    int snoops;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    clear_error_log();
    line = 42'h5_5000;
    snoops = 0;
    for (int requester = 0; requester < 2; requester++) begin
      for (int pull = 1; pull >= 0; pull--) begin
        string what;
        int target;
        target = 3 - requester;
        what = $sformatf("requester %0d, target %0d, %s", requester, target, pull ? "pulled" : "declined");
        stash_once_offer(what, line, requester, target, 0, pull, `GHA_ST_E, '0);
        snoops++;
        if (pull) begin
          expect_entry(what, line, bit_of(target), target);
          expect_forward_from(what, 1 - requester, line, target);
        end else begin
          expect_entry(what, line, '0, -1);
          expect_read_miss(what, 1 - requester, line);
        end
        line++;
      end
    end
    expect_nothing_logged("StashOnceShared with no entry");
    stash_counters_check("StashOnceShared with no entry", 0, snoops);
    finish_test();
  endtask
endmodule
