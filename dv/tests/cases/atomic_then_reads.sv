// An atomic followed at once by a ReadShared and a ReadUnique of its
// line: both wait for the atomic and see its result
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    quiet_mesh(4);
    wait_ready();

    for (int round = 0; round < 6; round++) begin
      line = 42'ha_0000 + round;
      if (round % 2) write_line(3, line);
      do_atomic_arrived(0, `GHA_REQ_ATOMIC_SWAP, line, 6'(round * 4), 0, `GHA_ATSIZE_4, 32'hcafe_0000 + round);
      do_load(1, line);
      for (int waited = 0; waited < 100 && arrival_of(1, line) < 0; waited++) wait_cycles(1);
      do_store(2, line);
      wait_atomics(0);
      wait_line(1, line);
      wait_line(2, line);
      expect_state(2, line, `GHA_ST_M);
      expect_state(1, line, `GHA_ST_I);
      read_line(1, line);
    end
    finish_test();
  endtask
endmodule
