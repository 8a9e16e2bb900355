// A WriteBack crosses the SnpCleanInv of an atomic: the owner answers from
// its buffer with the dirty line, the atomic works on it, and the
// WriteBack ends with CompStale
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    line_data_t dirty;
    int stale_before;
    line = 42'h9_f000;
    quiet_mesh(4);
    wait_ready();

    for (int round = 0; round < 4; round++) begin
      write_line(1, line + round);
      dirty = image_get(line + round);
      stale_before = caches[1].stale_write_backs;

      // the WriteBack is slow to reach the home, the atomic overtakes it
      mesh.home_extra_lat[CLS_REQ][1] = 60;
      do_evict(1, line + round);
      do_atomic(2, `GHA_REQ_ATOMIC_LOAD, line + round, 6'(round * 8 + 32), `GHA_ATOP_EOR, `GHA_ATSIZE_8, '1);
      wait_atomics(2);
      wait_line(1, line + round);
      mesh.home_extra_lat[CLS_REQ][1] = 0;
      expect_equal("old value from the buffer", last_atomic(2, line + round).old_value, dirty[(round*8+32)*8+:64]);
      expect_equal("CompStale for the crossed WriteBack", caches[1].stale_write_backs - stale_before, 1);
      read_line(3, line + round);
    end
    finish_test();
  endtask
endmodule
