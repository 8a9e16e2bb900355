// Reset in the middle of random traffic, then a request and an APB access
// in the first cycle each is allowed
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    longint released;
    longint credit_cycle;
    longint apb_done;
    logic [31:0] value;
    int sweep;
    sweep = (cfg.n_req > 4) ? 1024 : 256;
    cfg.line_pool = 32;
    cfg.capacity = 8;
    cfg.traffic_pct = 30;
    cfg.home_in_stall_pct = 10;
    wait_ready();
    traffic_on = 1;
    wait_cycles(3000);

    // reset in the middle of traffic
    traffic_on = 0;
    apply_reset(3);
    released = cycle;

    // an APB read started at once completes in the first cycle allowed
    fork
      begin
        gha_tb.u_apb.read(REG_ID, value);
        apb_done = cycle;
        expect_equal("ID after reset", value, ID_VALUE);
      end
      begin
        // the first request leaves as soon as its credit is back
        quiet_mesh(0);
        while (mesh.req_credits[2] == 0) wait_cycles(1);
        credit_cycle = cycle;
        do_load(2, 42'h50_0000);
        wait_line(2, 42'h50_0000);
      end
    join
    note($sformatf("APB done %0d cycles after reset, first credit after %0d", apb_done - released,
                   credit_cycle - released));
    if (apb_done - released < sweep) tb_error("APB access completed during the reset sweep");
    if (apb_done - released > sweep + 4) tb_error("APB access waited past the first cycle allowed");
    if (credit_cycle - released < sweep) tb_error("request credit returned during the reset sweep");

    // traffic runs again from a clean state
    cfg.lat_min = 2;
    cfg.lat_max = 12;
    cfg.snp_delay_max = 8;
    wait_ready();
    run_traffic(3000);
    finish_test();
  endtask
endmodule
