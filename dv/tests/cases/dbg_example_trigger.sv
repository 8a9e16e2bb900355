// The example program as a trigger: Event1 then the fifth Event2 within ten cycles
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  function automatic void check_case(dbg_example run);
    if (run.engine[8] !== run.expect_hit) begin
      tb_error($sformatf("%s: TRIGGERED is %b, expected %b", run.name, run.engine[8], run.expect_hit));
    end
    if (run.engine[9] !== 1'b0) tb_error($sformatf("%s: FAILED set by a program with no FAIL action", run.name));
    if (!run.expect_hit) return;
    if (run.entries.size() == 0 || !run.entries[run.entries.size()-1].bits[99]) begin
      tb_error($sformatf("%s: the last trace entry is not the trigger sample", run.name));
    end else if (run.entries[run.entries.size()-1].when != run.seen[run.seen.size()-1]) begin
      tb_error($sformatf(
               "%s: trigger sample of cycle %0d, the fifth Event2 was in cycle %0d",
               run.name,
               run.entries[run.entries.size()-1].when,
               run.seen[run.seen.size()-1]
               ));
    end else begin
      note($sformatf("%s: trigger on the Event2 of cycle t + %0d", run.name, run.seen[run.seen.size()-1] - run.seen[0]
           ));
    end
  endfunction

  task automatic run();
    dbg_example cases[$];
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    gha_tb.u_dbg.run_example_cases(0, 4'b0001, cases);
    foreach (cases[i]) check_case(cases[i]);
    finish_test();
  endtask
endmodule
