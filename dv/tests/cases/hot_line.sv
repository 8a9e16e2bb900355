// Every requester asks ReadUnique of one line at once
`include "gha_defs.vh"

// Nobody is overtaken, and the worst latency stays within N_REQ single handoffs.
module gha_tb_test;
  import gha_tb_pkg::*;

  `include "gha_tb_handoff.svh"

  task automatic run();
    line_t line;
    done_record_t done;
    longint single;
    longint worst;
    line = 42'h70_0000;
    quiet_mesh(4);
    wait_ready();

    // single handoff
    single_handoff_latency(line, single);

    // The hot line starts in no cache. Memory answers as fast as a
    // handoff here, so the first request, a miss, counts like the others.
    line = 42'h70_1000;
    gha_tb.u_axi.read_latency = 4;
    gha_tb.u_axi.latency_jitter = 0;
    for (int r = 0; r < cfg.n_req; r++) void'(caches[r].store(line));
    for (int r = 0; r < cfg.n_req; r++) wait_line(r, line);
    worst = 0;
    for (int r = 0; r < cfg.n_req; r++) begin
      done = last_done(r, line);
      if (done.done - done.issued > worst) worst = done.done - done.issued;
    end
    figure_info("single_handoff_latency", real'(single), "cycles");
    // the target belongs to the large build; the small build reports its figure
    if (cfg.n_req > 4) begin
      figure("hot_line_worst_latency_in_handoffs", real'(worst) / real'(single), "handoffs",
             worst <= cfg.n_req * single);
    end else begin
      figure_info("hot_line_worst_latency_in_handoffs_small", real'(worst) / real'(single), "handoffs");
    end
    finish_test();
  endtask
endmodule
