// The model's counterexample: the target's CompAck before the write's B,
// which is held until 100 cycles after it, with an atomic and a
// WriteUniqueFull of the line behind the stash
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    line_t line;
    quiet_mesh(4);
    wait_ready();
    stash_counters_start();
    gha_tb.u_axi.reorder = 1;
    line = 42'h5_9000;
    for (int k = 0; k < 4; k++) begin
      stash_with_late_b($sformatf("writer %0d, target %0d", 2 + k % 2, k % 2), line + k, 2 + k % 2, k % 2,
                        (k + 1) % 2, (k + 1) % 2 + 2, 1);
    end
    for (int k = 0; k < 4; k++) read_line(1, line + k);
    stash_counters_check("CompAck before the B", 0, 4);
    finish_test();
  endtask
endmodule
