// Cycle identity with stashes in the traffic: the debug unit busy and idle
`include "gha_defs.vh"

// Built with the second home, as the non-intrusion case without stashes.
// Stash requests of every kind name random requesters, so that stash
// snoops, pulls and CompData to targets pass the probes on every port.
module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"
  `include "gha_tb_stash_fig.svh"
  `include "gha_tb_non_intrusion.svh"

  task automatic run();
    bit stop;
    for (int i = 0; i < 60; i++) pool.push_back(42'h31_0000 + i * 3);
    for (int i = 0; i < 3; i++) begin
      mem_read_err[pool[i]] = (i % 2) ? `GHA_AXI_RESP_DECERR : `GHA_AXI_RESP_SLVERR;
      unchecked[pool[i]] = 1'b1;
    end
    cfg.capacity = 1000;
    cfg.home_in_stall_pct = 15;
    cfg.crd_stall_pct = 25;
    cfg.out_credits = 4;
    gha_tb.u_axi.ready_stall_pct = 15;
    wait_ready();
    stash_counts_clear();

    stop = 0;
    fork
      debug_activity(stop);
      recall_driver(stop);
      begin
        for (int cycle_count = 0; cycle_count < TRAFFIC_CYCLES; cycle_count++) begin
          for (int r = 0; r < cfg.n_req; r++) begin
            if (chance(10)) begin
              line_t line;
              line = pool[$urandom%pool.size()];
              if (chance(8)) void'(caches[r].evict(line, 0));
              else if (chance(20)) void'(caches[r].random_stash(line));
              else if (chance(35)) void'(caches[r].store(line));
              else void'(caches[r].load(line));
            end
          end
          wait_cycles(1);
        end
        stop = 1;
      end
    join
    wait_idle();
    expect_stash_activity("stashes beside the debug unit", 50, 20, 10, 20);
    finish_test();
    note($sformatf("ports compared with the second home in %0d cycles", gha_tb.u_twin.compared_cycles));
    if (gha_tb.u_twin.compared_cycles < TRAFFIC_CYCLES) tb_error("the second home was compared in too few cycles");
  endtask
endmodule
