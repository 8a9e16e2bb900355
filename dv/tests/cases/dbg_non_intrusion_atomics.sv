// Cycle identity with atomics in the traffic: the debug unit busy and idle
`include "gha_defs.vh"

// Built with the second home, as the test without atomics. Atomics of
// every kind go to the pool lines whose memory accesses succeed, and the
// probes watch the request port, so atomics show there by opcode.
module gha_tb_test;
  import gha_tb_pkg::*;

  `include "gha_tb_non_intrusion.svh"

  task automatic run();
    non_intrusion_run(1'b1);
  endtask
endmodule
