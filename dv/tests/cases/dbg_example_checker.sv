// The example program as a checker: FAILED exactly when the window is missed
`include "gha_defs.vh"

// The trace stores every sample, so the engine state of each cycle around
// the window is compared.
module gha_tb_test;
  import gha_tb_pkg::*;

  function automatic int entry_state(const ref dbg_entry_t entries[$], input longint when);
    foreach (entries[i]) if (entries[i].when == when) return int'(entries[i].bits[98:96]);
    return -1;
  endfunction

  function automatic void check_case(dbg_example run);
    longint closes;
    if (run.engine[9] === run.expect_hit) begin
      tb_error($sformatf("%s: FAILED is %b, expected %b", run.name, run.engine[9], !run.expect_hit));
    end
    if (run.engine[8] !== 1'b0) tb_error($sformatf("%s: TRIGGERED set by a program with no TRIGGER action", run.name));
    closes = run.expect_hit ? run.seen[run.seen.size()-1] : run.seen[0] + 10;
    if (entry_state(run.entries, closes) != 1 || entry_state(run.entries, closes + 1) != 0) begin
      tb_error($sformatf(
               "%s: engine state %0d in cycle %0d and %0d after it, expected the window to close there",
               run.name,
               entry_state(
                   run.entries, closes
               ),
               closes,
               entry_state(
                   run.entries, closes + 1
               )
               ));
    end
  endfunction

  task automatic run();
    dbg_example cases[$];
    quiet_mesh(4);
    cfg.capacity = 1000;
    wait_ready();
    gha_tb.u_dbg.run_example_cases(1, 4'b0000, cases);
    foreach (cases[i]) check_case(cases[i]);
    finish_test();
  endtask
endmodule
