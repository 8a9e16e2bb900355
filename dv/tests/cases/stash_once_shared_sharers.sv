// StashOnceShared beside sharers: S to the target, which joins them, and the
// model's counterexample of a sharer made from an Evict buffer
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
    line = 42'h5_6000;
    snoops = 0;

    // sharers 0 and 2 (requester 1 wrote the line back), target 3
    for (int pull = 1; pull >= 0; pull--) begin
      what = $sformatf("sharers 0 and 2, %s", pull ? "pulled" : "declined");
      read_line(1, line);
      read_line(0, line);
      read_line(2, line);
      evict_line(1, line);
      stash_once_offer(what, line, 1, 3, 0, pull, `GHA_ST_S, '0);
      snoops++;
      expect_state(0, line, `GHA_ST_S);
      expect_state(2, line, `GHA_ST_S);
      expect_entry(what, line, bit_of(0) | bit_of(2) | (pull ? bit_of(3) : '0), -1);
      line++;
    end

    // The counterexample: 1 reads the line and evicts it, and 2's ReadShared
    // is answered from 1's Evict buffer, so 2 holds S alone. 0 then stashes
    // the line to 1, which must get S.
    for (int pull = 1; pull >= 0; pull--) begin
      what = $sformatf("sharer from an Evict buffer, %s", pull ? "pulled" : "declined");
      read_line(1, line);
      mesh.home_extra_lat[CLS_REQ][1] = 40;
      do_evict(1, line);
      wait_cycles(2);
      do_load(2, line);
      wait_line(2, line);
      wait_line(1, line);
      mesh.home_extra_lat[CLS_REQ][1] = 0;
      expect_state(2, line, `GHA_ST_S);
      if (caches[1].buffer_answers == 0) note($sformatf("%s: the Evict buffer answered no snoop", what));
      stash_once_offer(what, line, 0, 1, 0, pull, `GHA_ST_S, '0);
      snoops++;
      expect_state(2, line, `GHA_ST_S);
      expect_entry(what, line, bit_of(2) | (pull ? bit_of(1) : '0), -1);
      line++;
    end

    expect_nothing_logged("StashOnceShared beside sharers");
    stash_counters_check("StashOnceShared beside sharers", 0, snoops);
    finish_test();
  endtask
endmodule
