// Request port to snoop or AR latency with no contention (limit 6 cycles)
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    longint ar_latency;
    longint snoop_latency;
    quiet_mesh(4);
    wait_ready();

    // lone misses: request to AR
    port_check.max_issue_latency = 0;
    for (int i = 0; i < 16; i++) begin
      line = 42'h60_0000 + i * 4;
      read_line(i % cfg.n_req, line);
      wait_cycles(20);
    end
    ar_latency = port_check.max_issue_latency;

    // lone forwards: request to snoop
    port_check.max_issue_latency = 0;
    for (int i = 0; i < 16; i++) begin
      line = 42'h60_0000 + i * 4;
      read_line((i + 1) % cfg.n_req, line);
      wait_cycles(20);
    end
    snoop_latency = port_check.max_issue_latency;

    figure("request_to_ar_latency", real'(ar_latency), "cycles", ar_latency <= 6);
    figure("request_to_snoop_latency", real'(snoop_latency), "cycles", snoop_latency <= 6);
    finish_test();
  endtask
endmodule
