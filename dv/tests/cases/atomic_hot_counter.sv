// Every requester sends one AtomicLoad ADD to one line at once: old values
// follow the arrival order, the line ends with the sum after one memory
// read and one write, and the run executes an atomic every 8 cycles or
// faster; also the request to AR or snoop latency of a lone atomic
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    longint latency;
    longint worst_latency;
    longint gap;
    longint worst_gap;
    atomic_t run_log[$];
    atomic_t by_arrival[$];
    logic [63:0] start_value;
    int reads;
    int writes;
    logic [31:0] executed;
    logic [31:0] passed;
    quiet_mesh(4);
    wait_ready();

    // lone atomics: to a line with no entry (AR first) and to a shared line (snoop first)
    worst_latency = 0;
    for (int i = 0; i < 8; i++) begin
      line = 42'ha_4000 + i * 4;
      if (i % 2) read_line((i + 1) % cfg.n_req, line);
      atomic_line(i % cfg.n_req, `GHA_REQ_ATOMIC_LOAD, line, 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 1);
      latency = first_home_action(line, last_atomic(i % cfg.n_req, line).arrival) - last_atomic(i % cfg.n_req, line).arrival;
      if (first_home_action(line, last_atomic(i % cfg.n_req, line).arrival) < 0) begin
        tb_error($sformatf("lone atomic on line %h: no AR and no snoop", line));
      end
      if (latency > worst_latency) worst_latency = latency;
      wait_cycles(20);
    end

    // the hot counter, in no cache, all requests at once
    line = 42'ha_5000;
    start_value = image_get(line)[63:0];
    wait_idle();
    wait_memory_quiet(50);
    gha_tb.u_apb.write(reg_evc_sel(0), `GHA_EVT_ATOMIC_EXEC);
    gha_tb.u_apb.write(reg_evc_sel(1), `GHA_EVT_LINE_PASS);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);
    clear_logs();
    atomic_log.delete();
    for (int r = 0; r < cfg.n_req; r++) begin
      if (!caches[r].send_atomic(`GHA_REQ_ATOMIC_LOAD, line, 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 1, 0)) begin
        tb_error($sformatf("cache %0d did not take its atomic", r));
      end
    end
    for (int r = 0; r < cfg.n_req; r++) wait_atomics(r, 5000);
    wait_idle();
    wait_memory_quiet(100);

    // one execution for each atomic, and a pass to every member but the first
    gha_tb.u_apb.read(reg_evc_lo(0), executed);
    gha_tb.u_apb.read(reg_evc_lo(1), passed);
    expect_equal("ATOMIC_EXEC events", executed, cfg.n_req);
    expect_equal("LINE_PASS events", passed, cfg.n_req - 1);

    // old values in arrival order
    foreach (atomic_log[i]) if (atomic_log[i].line == line) run_log.push_back(atomic_log[i]);
    expect_equal("atomics of the hot line", run_log.size(), cfg.n_req);
    by_arrival = run_log;
    by_arrival.sort(a) with (a.arrival);
    foreach (by_arrival[i]) begin
      expect_equal($sformatf("old value of arrival %0d (cache %0d)", i, by_arrival[i].cache),
                   by_arrival[i].old_value, start_value + 64'(i));
    end
    if (mem_read_line(line)[63:0] !== start_value + 64'(cfg.n_req)) begin
      tb_error($sformatf("hot line ends as %h, expected %h", mem_read_line(line)[63:0], start_value + 64'(cfg.n_req)));
    end

    // the run's pace from the first completion on
    run_log.sort(a) with (a.completed);
    worst_gap = 0;
    for (int i = 1; i < run_log.size(); i++) begin
      gap = run_log[i].completed - run_log[i-1].completed;
      if (gap > worst_gap) worst_gap = gap;
    end
    reads = reads_of(line);
    writes = writes_of(line);
    figure("atomic_hot_counter_memory_reads", real'(reads), "reads", reads == 1);
    figure("atomic_hot_counter_memory_writes", real'(writes), "writes", writes == 1);
    figure("atomic_hot_counter_cycles_per_atomic", real'(worst_gap), "cycles", worst_gap <= 8);
    if (run_log.size() > 1) begin
      figure_info("atomic_hot_counter_mean_cycles_per_atomic",
                  real'(run_log[$].completed - run_log[0].completed) / real'(run_log.size() - 1), "cycles");
    end
    figure("atomic_request_to_ar_or_snoop_latency", real'(worst_latency), "cycles", worst_latency <= 6);
    finish_test();
  endtask
endmodule
