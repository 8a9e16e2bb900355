// Random traffic with stash requests mixed in, under a forced broadcast,
// disabled ways, a credit throttle and STASH_CTRL turned off and on
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    cfg.line_pool = 40;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.pct_stash = 12;
    cfg.home_in_stall_pct = 20;
    cfg.crd_stall_pct = 20;
    cfg.out_credits = 4;
    cfg.snp_delay_max = 12;
    gha_tb.u_axi.ready_stall_pct = 20;
    gha_tb.u_axi.read_latency = 30;
    wait_ready();
    stash_counters_start();
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
    gha_tb.u_apb.write(REG_WI_WAY_DISABLE, 32'h5);
    gha_tb.u_apb.write(REG_WI_THROTTLE, (32'd2 << 8) | (32'd1 << 4) | 32'h1);
    fork
      run_traffic(16000);
      begin
        wait_cycles(6000);
        gha_tb.u_apb.write(REG_STASH_CTRL, 32'h0);
        wait_cycles(3000);
        gha_tb.u_apb.write(REG_STASH_CTRL, 32'h1);
      end
    join
    stash_counters_check("random stashes");
    note($sformatf("stash requests %0d, stash snoops %0d, pulls %0d, declines %0d, fills checked %0d", stash_requests,
                   stash_snoops, stash_pulls, stash_declines, stash_fills));
    finish_test();
  endtask
endmodule
