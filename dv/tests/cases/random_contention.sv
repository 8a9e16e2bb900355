// Random traffic on a handful of lines, so that chains, forwards and
// crossing evictions are the common case
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    cfg.line_pool = 6;
    cfg.capacity = 4;
    cfg.traffic_pct = 30;
    cfg.pct_store = 50;
    cfg.pct_evict = 20;
    cfg.pct_io_write = 5;
    cfg.pct_clean = 5;
    cfg.home_in_stall_pct = 10;
    cfg.crd_stall_pct = 10;
    cfg.snp_delay_max = 20;
    gha_tb.u_axi.ready_stall_pct = 10;
    wait_ready();
    run_traffic(20000);
    finish_test();
  endtask
endmodule
