// The hot line starts Modified in one cache and every other requester asks ReadUnique of it at once
`include "gha_defs.vh"

// Every request is served by a forward from the last owner, at the default
// memory latency. The worst latency is given in single handoffs.
module gha_tb_test;
  import gha_tb_pkg::*;

  `include "gha_tb_handoff.svh"

  localparam int OWNER = 0;

  task automatic run();
    line_t line;
    done_record_t done;
    longint single;
    longint worst;
    line = 42'h71_0000;
    quiet_mesh(4);
    wait_ready();

    // single handoff
    single_handoff_latency(line, single);

    line = 42'h71_1000;
    write_line(OWNER, line);
    expect_state(OWNER, line, `GHA_ST_M);
    clear_logs();
    for (int r = 0; r < cfg.n_req; r++) if (r != OWNER) void'(caches[r].store(line));
    for (int r = 0; r < cfg.n_req; r++) if (r != OWNER) wait_line(r, line);
    expect_equal("memory reads of the hot line", reads_of(line), 0);
    worst = 0;
    for (int r = 0; r < cfg.n_req; r++) begin
      if (r == OWNER) continue;
      done = last_done(r, line);
      if (!done.fwd) tb_error($sformatf("requester %0d was not served by a forward", r));
      if (done.done - done.issued > worst) worst = done.done - done.issued;
    end
    figure_info("single_handoff_latency", real'(single), "cycles");
    // the target belongs to the large build; the small build reports its figure
    if (cfg.n_req > 4) begin
      figure("hot_line_modified_worst_latency_in_handoffs", real'(worst) / real'(single), "handoffs",
             worst <= cfg.n_req * single);
    end else begin
      figure_info("hot_line_modified_worst_latency_in_handoffs_small", real'(worst) / real'(single), "handoffs");
    end
    finish_test();
  endtask
endmodule
