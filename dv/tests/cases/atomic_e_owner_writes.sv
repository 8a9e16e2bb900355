// An E owner writes the line after the atomic's SnpCleanInv has left the
// home and answers with dirty data late; the run must see that data
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_SNOOP = 200;

  task automatic run();
    line_t line;
    atomic_t first;
    atomic_t second;
    line_data_t written;
    line = 42'h9_9000;
    quiet_mesh(4);
    wait_ready();
    read_line(2, line);
    expect_state(2, line, `GHA_ST_E);

    mesh.cache_extra_lat[CLS_SNP][2] = SLOW_SNOOP;
    clear_logs();
    do_atomic_arrived(0, `GHA_REQ_ATOMIC_LOAD, line, 6'h18, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h1);
    do_atomic_arrived(1, `GHA_REQ_ATOMIC_LOAD, line, 6'h18, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h1);
    for (int waited = 0; waited < 1000 && snoops_seen(line, `GHA_SNP_CLEAN_INV, 2) == 0; waited++) wait_cycles(1);
    if (snoops_seen(line, `GHA_SNP_CLEAN_INV, 2) == 0) tb_error("no SnpCleanInv to the E owner");

    // the owner turns M silently while its snoop is still on the way
    expect_state(2, line, `GHA_ST_E);
    if (!caches[2].store(line)) tb_error("cache 2 could not store to its E line");
    expect_state(2, line, `GHA_ST_M);
    written = image_get(line);
    wait_atomics(0, 2000);
    wait_atomics(1, 2000);
    mesh.cache_extra_lat[CLS_SNP][2] = 0;

    first = last_atomic(0, line);
    second = last_atomic(1, line);
    expect_equal("first old value is the owner's store", first.old_value, written[24*8+:64]);
    expect_equal("second old value", second.old_value, written[24*8+:64] + 64'h1);
    expect_equal("memory reads of the run", reads_of(line), 1);
    read_line(3, line);
    finish_test();
  endtask
endmodule
