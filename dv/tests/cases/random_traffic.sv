// Random traffic on a small pool of lines with backpressure on every port
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    cfg.line_pool = 48;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.home_in_stall_pct = 25;
    cfg.crd_stall_pct = 25;
    cfg.out_credits = 4;
    cfg.snp_delay_max = 12;
    gha_tb.u_axi.ready_stall_pct = 25;
    gha_tb.u_axi.read_latency = 30;
    wait_ready();

    // register reads run alongside the traffic
    fork
      run_traffic(20000);
      begin
        logic [31:0] value;
        bit is_large;
        is_large = cfg.n_req > 4;
        for (int i = 0; i < 100; i++) begin
          gha_tb.u_apb.read(REG_BUILD0, value);
          expect_equal("BUILD0", value, is_large ? 32'h1000_1010 : 32'h0400_0804);
          gha_tb.u_apb.read(REG_BUILD1, value);
          expect_equal("BUILD1", value, is_large ? 32'h0000_6080 : 32'h0000_1820);
          wait_cycles(100);
        end
      end
    join
    finish_test();
  endtask
endmodule
