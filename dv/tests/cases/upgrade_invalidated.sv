// Two sharers upgrade at once: the later Upgrade finds its copy gone and
// is served as a ReadUnique with data
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    done_record_t first;
    done_record_t second;
    int converted;
    quiet_mesh(4);
    wait_ready();
    for (int round = 0; round < 6; round++) begin
      line = 42'h9_0200 + round;
      read_line(0, line);
      read_line(1, line);
      evict_line(0, line);
      read_line(0, line);
      expect_state(0, line, `GHA_ST_S);
      expect_state(1, line, `GHA_ST_S);

      // both stores in one cycle, the second cache a little later in some rounds
      void'(caches[0].store(line));
      wait_cycles(round % 3);
      void'(caches[1].store(line));
      wait_line(0, line);
      wait_line(1, line);
      first = last_done(0, line);
      second = last_done(1, line);
      converted = (first.had_data ? 1 : 0) + (second.had_data ? 1 : 0);
      expect_equal($sformatf("round %0d: Upgrades served with data", round), converted, 1);
      expect_equal($sformatf("round %0d: one M copy", round),
                   (caches[0].get_state(line) == `GHA_ST_M) + (caches[1].get_state(line) == `GHA_ST_M), 1);
    end
    finish_test();
  endtask
endmodule
