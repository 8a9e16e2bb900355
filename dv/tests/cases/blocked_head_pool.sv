// Same-line order with the shared tracker pool exhausted: requester 0's
// ReadUnique of a line waits behind its own blocked head, and requester 1,
// whose reserved tracker is free, asks for the same line later
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int TAKE_LIMIT = 200;

  task automatic run();
    int trackers;
    line_t other;
    line_t line;
    longint since;
    int source;
    longint when;
    done_record_t done;
    trackers = (cfg.n_req > 4) ? 128 : 32;
    other = 42'h5_2000;
    line = 42'h5_2001;
    quiet_mesh(2);
    cfg.watchdog = 5000;
    max_cycles = 40000;
    wait_ready();

    // every shared tracker and every reserved one but requester 1's
    hold_trackers(trackers, 42'h5_0000, ~(MAX_REQ'(1) << 1));
    mem_read_hold = 1;
    mesh.clear_port_logs();
    since = cycle;

    // requester 0: a miss that cannot issue, then the line; requester 1: the line
    do_load(0, other);
    do_store(0, line);
    while (arrival_of(0, line) < 0) wait_cycles(1);
    do_store(1, line);
    while (arrival_of(1, line) < 0) wait_cycles(1);
    wait_cycles(100);
    expect_equal("requester 1 served ahead of an older request for its line", credit_pulses(1, since), 0);
    expect_equal("requester 0 served with no tracker free", credit_pulses(0, since), 0);

    // one shared tracker freed: requester 0's head takes it
    void'(release_shared_write());
    next_credit_pulse(since, TAKE_LIMIT, source, when);
    if (source < 0) begin
      tb_error($sformatf("a shared tracker was freed and no waiting request took it within %0d cycles", TAKE_LIMIT));
    end

    // free trackers until both of requester 0's requests have left the buffer
    while (credit_pulses(0, since) < 2) begin
      if (release_shared_write() < 0) break;
      wait_cycles(12);
    end
    expect_equal("requester 0's requests served", credit_pulses(0, since), 2);
    wait_cycles(20);
    foreach (mesh.req_credit_log[i]) begin
      if (mesh.req_credit_log[i].flit.src == 1 && credit_pulses(0, mesh.req_credit_log[i].when) > 0) begin
        tb_error($sformatf("requester 1 left the buffer in cycle %0d, ahead of requester 0's older request for the line",
                           mesh.req_credit_log[i].when));
      end
    end
    mem_read_hold = 0;
    mem_write_hold = 0;
    wait_line(0, line);
    wait_line(1, line);

    // requester 1 came second, so the line reached it from requester 0
    done = last_done(1, line);
    expect_equal("requester 1's ReadUnique forwarded from requester 0", done.fwd, 1);
    if (last_done(0, line).done > done.done) tb_error("requester 1 finished before requester 0 on the line");
    finish_test();
  endtask
endmodule
