// Hot line with random snoop and CompAck delays in the requesters
`include "gha_defs.vh"

// FwdData leaves 1 to 6 cycles after its snoop, and SnpResp and CompAck 1 to
// 7 cycles after the message they answer. The single handoff is the mean of
// lone ReadUniques served by a forward under the same delays and mesh trip,
// and the worst request of each hot line must stay within N_REQ of them.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int LONE_RUNS = 16;

  // Mean and worst latency of lone ReadUniques of lines held Modified by another requester.
  task automatic lone_handoffs(line_t base, output real mean, output longint worst);
    done_record_t done;
    longint total;
    int owner;
    int reader;
    total = 0;
    worst = 0;
    for (int i = 0; i < LONE_RUNS; i++) begin
      owner = i % cfg.n_req;
      reader = (i + 1 + i / cfg.n_req) % cfg.n_req;
      if (reader == owner) reader = (reader + 1) % cfg.n_req;
      write_line(owner, base + i);
      expect_state(owner, base + i, `GHA_ST_M);

      // the owner's CompAck is in and the home is quiet, so the request is alone
      wait_idle();
      wait_cycles(20);
      write_line(reader, base + i);
      done = last_done(reader, base + i);
      if (!done.fwd) tb_error($sformatf("lone ReadUnique of line %h was not a forward", base + i));
      total += done.done - done.issued;
      if (done.done - done.issued > worst) worst = done.done - done.issued;
    end
    mean = real'(total) / LONE_RUNS;
    wait_idle();
  endtask

  // Every requester in `askers` asks ReadUnique of the line at once. The
  // requests finish in the order they reached the home, and the worst
  // latency is returned.
  task automatic hot_line(string what, line_t line, logic [MAX_REQ-1:0] askers, bit forwards, output longint worst);
    longint arrival[MAX_REQ];
    done_record_t done;
    int waiting;
    int waited;
    for (int r = 0; r < cfg.n_req; r++) arrival[r] = -1;
    for (int r = 0; r < cfg.n_req; r++) if (askers[r]) void'(caches[r].store(line));

    // arrival of each request at the home
    waited = 0;
    do begin
      waiting = 0;
      for (int r = 0; r < cfg.n_req; r++) begin
        if (!askers[r] || arrival[r] >= 0) continue;
        arrival[r] = arrival_of(r, line);
        if (arrival[r] < 0) waiting++;
      end
      if (waiting > 0) wait_cycles(1);
      waited++;
    end while (waiting > 0 && waited < 2000);
    if (waiting > 0) tb_error($sformatf("%s: %0d requests never reached the home", what, waiting));
    for (int r = 0; r < cfg.n_req; r++) if (askers[r]) wait_line(r, line);

    worst = 0;
    for (int r = 0; r < cfg.n_req; r++) begin
      if (!askers[r]) continue;
      done = last_done(r, line);
      if (forwards && !done.fwd) tb_error($sformatf("%s: requester %0d was not served by a forward", what, r));
      if (done.done - done.issued > worst) worst = done.done - done.issued;
      for (int other = 0; other < cfg.n_req; other++) begin
        if (!askers[other] || other == r || arrival[other] >= arrival[r]) continue;
        if (last_done(other, line).done > done.done) begin
          tb_error($sformatf("%s: requester %0d (arrived cycle %0d) finished in cycle %0d, before requester %0d (arrived cycle %0d, finished %0d)",
                             what, r, arrival[r], done.done, other, arrival[other], last_done(other, line).done));
        end
      end
    end
    wait_idle();
  endtask

  function automatic void report(string name, longint worst, real single);
    // the target belongs to the large build; the small build reports its figure
    if (cfg.n_req > 4) begin
      figure(name, real'(worst) / single, "handoffs", real'(worst) <= cfg.n_req * single);
    end else begin
      figure_info({name, "_small"}, real'(worst) / single, "handoffs");
    end
  endfunction

  // one measurement at a fixed mesh trip, figures named after the trip
  task automatic measure(int trip, line_t base);
    line_t line;
    real single;
    longint lone_worst;
    longint worst;
    string suffix;
    localparam int OWNER = 0;
    suffix = $sformatf("_trip%0d", trip);
    cfg.lat_min = trip;
    cfg.lat_max = trip;

    // single handoff under the same delays
    lone_handoffs(base, single, lone_worst);
    figure_info({"single_handoff_latency_delays", suffix}, single, "cycles");
    figure_info({"single_handoff_latency_delays_worst", suffix}, real'(lone_worst), "cycles");

    // a line in no cache, with memory as fast as a handoff
    line = base + 42'h1000;
    gha_tb.u_axi.read_latency = 4;
    gha_tb.u_axi.latency_jitter = 0;
    hot_line("hot line in no cache", line, MAX_REQ'((1 << cfg.n_req) - 1), 0, worst);
    figure_info({"hot_line_delays_worst_latency", suffix}, real'(worst), "cycles");
    report({"hot_line_delays_worst_latency_in_handoffs", suffix}, worst, single);

    // a line held Modified by one requester, at the default memory latency
    gha_tb.u_axi.read_latency = 20;
    gha_tb.u_axi.latency_jitter = 4;
    line = base + 42'h2000;
    write_line(OWNER, line);
    expect_state(OWNER, line, `GHA_ST_M);
    wait_idle();
    clear_logs();
    hot_line("hot line held Modified", line, MAX_REQ'((1 << cfg.n_req) - 1) & ~MAX_REQ'(1 << OWNER), 1, worst);
    expect_equal("memory reads of the Modified hot line", reads_of(line), 0);
    figure_info({"hot_line_modified_delays_worst_latency", suffix}, real'(worst), "cycles");
    report({"hot_line_modified_delays_worst_latency_in_handoffs", suffix}, worst, single);
  endtask

  task automatic run();
    quiet_mesh(4);
    cfg.snp_delay_min = 1;
    cfg.snp_delay_max = 6;
    for (int r = 0; r < MAX_REQ; r++) begin
      caches[r].answer_delay_min = 1;
      caches[r].answer_delay_max = 7;
    end
    wait_ready();

    // requesters next to the home, then the mesh trip of the other hot-line cases
    measure(0, 42'h72_0000);
    measure(4, 42'h73_0000);
    finish_test();
  endtask
endmodule
