// CompAck of one read and a new request for the same line meet at the
// home, swept over their relative timing
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    quiet_mesh(4);
    wait_ready();
    for (int offset = 0; offset < 16; offset++) begin
      line = 42'hc_0340 + offset;
      if (offset >= 8) read_line(2, line);

      // Cache 0 completes when its second data beat lands, one cycle after
      // the first. Both classes see the same latency, so a request issued
      // at the first beat meets the CompAck on the ports (offset 0).
      do_load(0, line);
      while (caches[0].line_busy(line) && caches[0].pending[line].beats == 2'b00) wait_cycles(1);
      wait_cycles(offset % 8);
      if (offset % 2 == 0) do_load(1, line);
      else do_store(1, line);
      wait_line(0, line);
      wait_line(1, line);
      expect_equal($sformatf("offset %0d: cache 1 holds the line", offset),
                   caches[1].get_state(line) != `GHA_ST_I, 1);
    end
    finish_test();
  endtask
endmodule
