// Reset in the middle of a run of atomics, then an atomic and an APB
// access in the first cycle each is allowed
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t hot;
    longint released;
    longint credit_cycle;
    longint apb_done;
    logic [31:0] value;
    int sweep;
    int outstanding;
    sweep = (cfg.n_req > 4) ? 1024 : 256;
    hot = 42'ha_7000;
    cfg.line_pool = 16;
    cfg.capacity = 8;
    cfg.traffic_pct = 20;
    cfg.pct_atomic = 30;
    wait_ready();
    traffic_on = 1;
    wait_cycles(2000);

    // a run on the hot line, reset while it executes
    for (int r = 0; r < cfg.n_req; r++) void'(caches[r].send_atomic(`GHA_REQ_ATOMIC_LOAD, hot, 6'h0, `GHA_ATOP_ADD,
                                                                      `GHA_ATSIZE_8, 1, 0));
    outstanding = 0;
    for (int waited = 0; waited < 2000 && atomics_on(hot) == 0; waited++) wait_cycles(1);
    for (int r = 0; r < cfg.n_req; r++) if (caches[r].atomic_on_line(hot)) outstanding++;
    note($sformatf("reset with %0d atomics of the run outstanding", outstanding));
    if (atomics_on(hot) == 0) tb_error("the run never started");
    traffic_on = 0;
    apply_reset(3);
    released = cycle;

    fork
      begin
        gha_tb.u_apb.read(REG_ID, value);
        apb_done = cycle;
        expect_equal("ID after reset", value, ID_VALUE);
      end
      begin
        quiet_mesh(0);
        while (mesh.req_credits[2] == 0) wait_cycles(1);
        credit_cycle = cycle;
        atomic_line(2, `GHA_REQ_ATOMIC_LOAD, hot, 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 1);
      end
    join
    note($sformatf("APB done %0d cycles after reset, first credit after %0d", apb_done - released,
                   credit_cycle - released));
    if (apb_done - released < sweep) tb_error("APB access completed during the reset sweep");
    if (apb_done - released > sweep + 4) tb_error("APB access waited past the first cycle allowed");
    if (credit_cycle - released < sweep) tb_error("request credit returned during the reset sweep");

    // traffic with atomics runs again from a clean state
    cfg.lat_min = 2;
    cfg.lat_max = 12;
    cfg.snp_delay_max = 8;
    wait_ready();
    run_traffic(3000);
    finish_test();
  endtask
endmodule
