// Random traffic on lines that crowd a few snoop filter sets, so that
// victims are recalled while their lines are in use
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t pool[$];
    int ways;
    ways = (cfg.n_req > 4) ? 16 : 8;
    for (int set = 0; set < 3; set++) begin
      for (int i = 0; i < ways * 2; i++) pool.push_back(same_set_line(42'h10_0000 + set * 5, i));
    end
    cfg.capacity = 24;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 5;
    cfg.pct_silent_drop = 80;
    cfg.home_in_stall_pct = 10;
    cfg.crd_stall_pct = 10;
    gha_tb.u_axi.ready_stall_pct = 10;
    wait_ready();
    traffic_on = 0;
    for (int cycle_count = 0; cycle_count < 20000; cycle_count++) begin
      for (int r = 0; r < cfg.n_req; r++) begin
        if (chance(cfg.traffic_pct)) begin
          line_t line;
          line = pool[$urandom % pool.size()];
          if (chance(10)) void'(caches[r].evict(line, 0));
          else if (chance(40)) void'(caches[r].store(line));
          else void'(caches[r].load(line));
        end
      end
      wait_cycles(1);
    end
    wait_idle();
    finish_test();
  endtask
endmodule
