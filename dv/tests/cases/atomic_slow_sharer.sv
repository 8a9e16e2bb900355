// A run of two atomics on a line one sharer is slow to give up; the
// writer then sets a flag, and the slow sharer reads flag and data
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_SNOOP = 400;

  task automatic run();
    line_t data_line;
    line_t flag_line;
    longint slow_answer;
    atomic_t first;
    atomic_t second;
    int slow;
    data_line = 42'h9_8000;
    flag_line = 42'h9_8100;
    slow = cfg.n_req - 1;
    quiet_mesh(4);
    wait_ready();

    // sharers only: 2 and the slow cache
    read_line(0, data_line);
    read_line(2, data_line);
    read_line(slow, data_line);
    evict_line(0, data_line);
    read_line(slow, flag_line);
    expect_state(slow, data_line, `GHA_ST_S);
    expect_state(2, data_line, `GHA_ST_S);

    // the run: the first atomic passes its line to the second
    wait_memory_quiet(50);
    mesh.cache_extra_lat[CLS_SNP][slow] = SLOW_SNOOP;
    mesh.clear_port_logs();
    clear_logs();
    do_atomic_arrived(0, `GHA_REQ_ATOMIC_LOAD, data_line, 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h10);
    do_atomic_arrived(1, `GHA_REQ_ATOMIC_LOAD, data_line, 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h20);
    wait_atomics(0, 2000);
    wait_atomics(1, 2000);
    mesh.cache_extra_lat[CLS_SNP][slow] = 0;

    // neither completion left before the slow sharer's answer
    slow_answer = -1;
    foreach (mesh.home_in_log[i]) begin
      if (mesh.home_in_log[i].flit.cls == CLS_RSP && mesh.home_in_log[i].flit.opcode == `GHA_RSP_SNP_RESP
          && mesh.home_in_log[i].flit.src == slow) slow_answer = mesh.home_in_log[i].when;
    end
    first = last_atomic(0, data_line);
    second = last_atomic(1, data_line);
    if (slow_answer < 0) tb_error("the slow sharer never answered its SnpInv");
    if (first.completed <= slow_answer) begin
      tb_error($sformatf("first atomic completed in cycle %0d, the slow sharer answered in cycle %0d", first.completed,
                         slow_answer));
    end
    expect_equal("second old value is the first's result", second.old_value, first.old_value + 64'h10);
    expect_equal("memory reads of the run", reads_of(data_line), 1);

    // flag, then data, as the slow cache sees them
    write_line(1, flag_line);
    read_line(slow, flag_line);
    read_line(slow, data_line);
    finish_test();
  endtask
endmodule
