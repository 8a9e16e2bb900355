// A miss that must recall a victim, with requests for every line of the
// set arriving around it, swept over their timing
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    int ways;
    line_t base;
    ways = (cfg.n_req > 4) ? 16 : 8;
    quiet_mesh(3);
    wait_ready();
    for (int round = 0; round < 6; round++) begin
      base = 42'h20_0000 + round * 7;

      // fill the set, spread over the caches, some lines dirty
      for (int i = 0; i < ways; i++) begin
        if (i % 3 == 0) write_line(i % cfg.n_req, same_set_line(base, i));
        else read_line(i % cfg.n_req, same_set_line(base, i));
      end

      // one more line of the set needs a victim; the other caches ask for
      // the lines already there, starting `round` cycles later
      do_load(0, same_set_line(base, ways));
      wait_cycles(round);
      for (int i = 0; i < ways; i++) begin
        int cache;
        cache = (i + 1) % cfg.n_req;
        if (caches[cache].can_issue(same_set_line(base, i))) begin
          if (i % 2 == 0) void'(caches[cache].load(same_set_line(base, i)));
          else void'(caches[cache].store(same_set_line(base, i)));
        end
      end
      wait_idle();
    end
    finish_test();
  endtask
endmodule
