// Atomics to lines of a set whose entry is uncorrectable: SnpCleanInv
// to every online requester, the dirty line reaches the atomic
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    line_t other;
    int set;
    int targets;
    logic [31:0] value;
    line = 42'h31_0456;
    other = same_set_line(line, 1);
    set = set_of(line);
    quiet_mesh(4);
    wait_ready();

    // the dirty line of cache 1 is written with a double-bit error armed
    sf_wildcard_sets[set] = 1'b1;
    gha_tb.u_apb.write(REG_SF_INJECT, sf_inject_value(set, 0, 1));
    write_line(1, line);
    gha_tb.u_apb.read(REG_SF_INJECT, value);
    expect_equal("injection applied", value[0], 0);

    // an atomic to a line the set does not hold still broadcasts
    clear_logs();
    atomic_line(2, `GHA_REQ_ATOMIC_LOAD, other, 6'h8, `GHA_ATOP_UMAX, `GHA_ATSIZE_8, 64'hffff_0000_ffff_0000);
    targets = 0;
    for (int r = 0; r < cfg.n_req; r++) if (snoops_seen(other, `GHA_SNP_CLEAN_INV, r, 0) > 0) targets++;
    expect_equal("broadcast for the line not held", targets, cfg.n_req);
    expect_equal("memory reads of the line not held", reads_of(other), 1);

    // the dirty line: cache 1's data must be the old value, wherever its entry sits
    clear_logs();
    atomic_line(3, `GHA_REQ_ATOMIC_LOAD, line, 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h1);
    expect_state(1, line, `GHA_ST_I);
    expect_equal("dirty line: SnpCleanInv to its owner", snoops_seen(line, `GHA_SNP_CLEAN_INV, 1, 0), 1);
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    if (value == 0) tb_error("no error counted");
    read_line(0, line);
    read_line(0, other);
    finish_test();
  endtask
endmodule
