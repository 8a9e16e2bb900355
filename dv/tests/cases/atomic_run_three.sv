// A run of three atomics whose head's CompData waits for a data credit:
// the two AtomicStores behind it execute once each and in order, and
// the trackers of the run are reused cleanly by the traffic that follows
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int HOLD = 300;

  task automatic run();
    line_t line;
    atomic_t head;
    atomic_t second;
    atomic_t third;
    line = 42'h9_a000;
    quiet_mesh(4);
    wait_ready();

    // the home spends every data credit on fills while none come back
    mesh.hold_credits[CLS_DAT] = 1;
    for (int i = 0; i < 4; i++) do_load(i, 42'h9_a100 + i);
    for (int i = 0; i < 4; i++) wait_line(i, 42'h9_a100 + i);
    clear_logs();
    do_atomic_arrived(0, `GHA_REQ_ATOMIC_LOAD, line, 6'h30, `GHA_ATOP_ADD, `GHA_ATSIZE_2, 16'h1);
    do_atomic_arrived(1, `GHA_REQ_ATOMIC_STORE, line, 6'h30, `GHA_ATOP_ADD, `GHA_ATSIZE_2, 16'h10);
    do_atomic_arrived(2, `GHA_REQ_ATOMIC_STORE, line, 6'h30, `GHA_ATOP_ADD, `GHA_ATSIZE_2, 16'h100);
    wait_cycles(HOLD);
    mesh.hold_credits[CLS_DAT] = 0;
    for (int i = 0; i < 3; i++) wait_atomics(i, 2000);

    head = last_atomic(0, line);
    second = last_atomic(1, line);
    third = last_atomic(2, line);
    expect_equal("runs of the line", atomics_on(line), 3);
    expect_equal("second old value", second.old_value, (head.old_value + 16'h1) & 16'hffff);
    expect_equal("third old value", third.old_value, (head.old_value + 16'h11) & 16'hffff);
    if (head.arrival >= second.arrival || second.arrival >= third.arrival) tb_error("the atomics arrived out of order");
    expect_equal("memory reads of the run", reads_of(line), 1);
    wait_memory_quiet(50);
    expect_equal("memory writes of the run", writes_of(line), 1);

    // trackers of the run serve other lines now
    for (int i = 0; i < 8; i++) read_line(i % cfg.n_req, 42'h9_a200 + i);
    atomic_line(3, `GHA_REQ_ATOMIC_LOAD, line, 6'h30, `GHA_ATOP_ADD, `GHA_ATSIZE_2, 16'h0);
    expect_equal("final value", last_atomic(3, line).old_value, (head.old_value + 16'h111) & 16'hffff);
    finish_test();
  endtask
endmodule
