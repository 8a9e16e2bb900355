// Cycle identity: the same traffic with the debug unit busy and with no debug access
`include "gha_defs.vh"

// Built with the second home, which gets every input of the first except
// that its APB accesses are reads of ID. Random traffic hits lines whose
// memory accesses fail and runs with credit and ready stalls, while reads
// through one crowded set recall victims. Meanwhile the engine stays armed
// on comparators that match, captures run back to back, and random writes
// go to every debug register. The second home compares every port but
// PRDATA in every cycle.
module gha_tb_test;
  import gha_tb_pkg::*;

  `include "gha_tb_non_intrusion.svh"

  task automatic run();
    non_intrusion_run(1'b0);
  endtask
endmodule
