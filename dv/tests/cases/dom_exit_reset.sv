// Reset in the middle of an exit under traffic, then a request from the
// leaving requester and an APB access in the first cycle each is allowed
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    int leaving;
    int sweep;
    longint released;
    longint credit_cycle;
    longint apb_done;
    logic [31:0] value;
    leaving = 2;
    sweep = (cfg.n_req > 4) ? 1024 : 256;
    cfg.line_pool = 32;
    cfg.capacity = 8;
    cfg.traffic_pct = 30;
    cfg.home_in_stall_pct = 10;
    wait_ready();
    traffic_on = 1;
    wait_cycles(2000);

    // reset once the walk is under way
    start_exit(leaving, 50, 1);
    while (mesh.exit_on_port[leaving] < 0) wait_cycles(1);
    wait_cycles(sweep / 4);
    if (caches[leaving].phase != PHASE_EXIT_SENT || dom_ack_pins[leaving] !== 1'b1) begin
      tb_error("the exit ended before the reset");
    end
    traffic_on = 0;
    apply_reset(3);
    released = cycle;

    fork
      begin
        gha_tb.u_apb.read(REG_DOM_EXIT, value);
        apb_done = cycle;
        expect_equal("DOM_EXIT after reset", value, 0);
      end
      begin
        quiet_mesh(0);
        while (mesh.req_credits[leaving] == 0) wait_cycles(1);
        credit_cycle = cycle;
        do_load(leaving, 42'h50_0000);
        wait_line(leaving, 42'h50_0000);
      end
    join
    note($sformatf("APB done %0d cycles after reset, first credit after %0d", apb_done - released,
                   credit_cycle - released));
    if (apb_done - released < sweep) tb_error("APB access completed during the reset sweep");
    if (apb_done - released > sweep + 4) tb_error("APB access waited past the first cycle allowed");
    if (credit_cycle - released < sweep) tb_error("request credit returned during the reset sweep");
    gha_tb.u_apb.read(REG_DOM_ONLINE, value);
    expect_equal("online after reset", value[leaving], 1);

    // a whole exit after the reset, then traffic again
    cfg.lat_min = 2;
    cfg.lat_max = 12;
    cfg.snp_delay_max = 8;
    wait_ready();
    traffic_on = 1;
    wait_cycles(1000);
    exit_domain(leaving, 50);
    wait_cycles(500);
    enter_domain(leaving);
    wait_cycles(1000);
    traffic_on = 0;
    wait_idle();
    finish_test();
  endtask
endmodule
