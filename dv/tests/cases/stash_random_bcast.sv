// Random traffic with stashes under a forced broadcast, so that the write's
// own invalidations reach the target before its stash snoop
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"
  `include "gha_tb_stash_fig.svh"

  task automatic run();
    int after_own;
    cfg.line_pool = 40;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.pct_stash = 15;
    cfg.home_in_stall_pct = 15;
    cfg.crd_stall_pct = 15;
    cfg.out_credits = 4;
    cfg.snp_delay_max = 12;
    gha_tb.u_axi.ready_stall_pct = 15;
    gha_tb.u_axi.read_latency = 30;
    wait_ready();
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
    clear_logs();
    stash_counters_start();
    run_traffic(12000);
    stash_counters_check("stashes under a forced broadcast");
    expect_stash_activity("stashes under a forced broadcast", 50, 20, 10, 20);
    after_own = stash_snoops_after_own_snoop();
    note($sformatf("%0d stash snoops followed the transaction's own snoop of the target", after_own));
    if (after_own < 10) tb_error($sformatf("only %0d stash snoops followed the transaction's own snoop of the target", after_own));
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h0);
    finish_test();
  endtask
endmodule
