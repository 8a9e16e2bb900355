// Two requesters leave at once under traffic: the exits run one at a time,
// in the order in which their DomainExits arrived
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic pair_round(int first, int second, bit early);
    longint port_first;
    longint port_second;
    logic [31:0] value;
    start_exit(first, 50, early);
    start_exit(second, 50, early);
    while (mesh.exit_on_port[first] < 0 || mesh.exit_on_port[second] < 0) wait_cycles(1);
    port_first = mesh.exit_on_port[first];
    port_second = mesh.exit_on_port[second];

    // both bits are set while the first walk runs
    gha_tb.u_apb.read(REG_DOM_EXIT, value);
    if (dom_ack_pins[first] === 1'b1 && dom_ack_pins[second] === 1'b1) begin
      expect_equal("DOM_EXIT of the first", value[first], 1);
      expect_equal("DOM_EXIT of the second", value[second], 1);
    end
    wait_exit(first);
    wait_exit(second);
    note($sformatf("DomainExit of %0d in cycle %0d, of %0d in cycle %0d; dom_ack fell in cycles %0d and %0d", first,
                   port_first, second, port_second, dom_ack_fall[first], dom_ack_fall[second]));
    if (port_first < port_second && dom_ack_fall[first] >= dom_ack_fall[second]) begin
      tb_error($sformatf("requester %0d exited first but its DomainExit came later", second));
    end
    if (port_second < port_first && dom_ack_fall[second] >= dom_ack_fall[first]) begin
      tb_error($sformatf("requester %0d exited first but its DomainExit came later", first));
    end

    // the others go on while the two are away
    wait_cycles(1000);
    enter_domain(first);
    enter_domain(second);
    wait_cycles(1500);
  endtask

  task automatic run();
    cfg.line_pool = 40;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 12;
    cfg.home_in_stall_pct = 10;
    cfg.crd_stall_pct = 10;
    gha_tb.u_axi.read_latency = 30;
    wait_ready();
    traffic_on = 1;
    wait_cycles(2000);
    pair_round(1, 2, 0);
    pair_round(cfg.n_req - 1, 0, 1);
    traffic_on = 0;
    wait_idle();
    finish_test();
  endtask
endmodule
