// Random traffic from a random initial state of the home's registers and RAMs
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    cfg.line_pool = 64;
    cfg.capacity = 16;
    cfg.traffic_pct = 20;
    cfg.home_in_stall_pct = 15;
    cfg.crd_stall_pct = 15;
    gha_tb.u_axi.ready_stall_pct = 15;
    wait_ready();
    run_traffic(8000);
    finish_test();
  endtask
endmodule
