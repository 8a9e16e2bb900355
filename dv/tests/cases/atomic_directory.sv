// An atomic to a line with no entry, with sharers (the requester among
// them), with an M owner and with an O owner and sharers: the snoops and
// memory accesses of each, and no copy left behind
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam line_t BASE = 42'h9_4000;

  task automatic expect_snoop(line_t line, logic [2:0] opcode, int tgt);
    expect_equal($sformatf("line %h: snoops opcode %0d to %0d with answers to home", line, opcode, tgt),
                 snoops_seen(line, opcode, tgt, 0), 1);
  endtask

  task automatic settle(line_t line);
    wait_memory_quiet(50);
    for (int r = 0; r < cfg.n_req; r++) expect_state(r, line, `GHA_ST_I);
  endtask

  task automatic run();
    line_t line;
    quiet_mesh(4);
    wait_ready();

    // no entry: one read, one write, no snoop
    line = BASE;
    clear_logs();
    atomic_line(0, `GHA_REQ_ATOMIC_LOAD, line, 6'h10, `GHA_ATOP_ADD, `GHA_ATSIZE_4, 32'h1234);
    settle(line);
    expect_equal("no entry: snoops", snoops_seen(line), 0);
    expect_equal("no entry: memory reads", reads_of(line), 1);
    expect_equal("no entry: memory writes", writes_of(line), 1);

    // sharers 1 and 2, the requester 1 among them
    line = BASE + 1;
    read_line(0, line);
    read_line(1, line);
    read_line(2, line);
    evict_line(0, line);
    expect_state(1, line, `GHA_ST_S);
    expect_state(2, line, `GHA_ST_S);
    wait_memory_quiet(50);
    clear_logs();
    atomic_line(1, `GHA_REQ_ATOMIC_SWAP, line, 6'h28, 0, `GHA_ATSIZE_8, 64'h0123_4567_89ab_cdef);
    settle(line);
    expect_snoop(line, `GHA_SNP_INV, 1);
    expect_snoop(line, `GHA_SNP_INV, 2);
    expect_equal("sharers: snoops", snoops_seen(line), 2);
    expect_equal("sharers: memory reads", reads_of(line), 1);
    expect_equal("sharers: memory writes", writes_of(line), 1);

    // M owner
    line = BASE + 2;
    write_line(0, line);
    expect_state(0, line, `GHA_ST_M);
    clear_logs();
    atomic_line(3, `GHA_REQ_ATOMIC_COMPARE, line, 6'h20, 0, `GHA_ATSIZE_16, '1, 128'h5);
    settle(line);
    expect_snoop(line, `GHA_SNP_CLEAN_INV, 0);
    expect_equal("M owner: snoops", snoops_seen(line), 1);
    expect_equal("M owner: memory reads", reads_of(line), 1);

    // O owner with sharers, the requester among them
    line = BASE + 3;
    write_line(0, line);
    read_line(1, line);
    read_line(2, line);
    expect_state(0, line, `GHA_ST_O);
    clear_logs();
    atomic_line(2, `GHA_REQ_ATOMIC_STORE, line, 6'h3f, `GHA_ATOP_EOR, `GHA_ATSIZE_1, 8'h5a);
    settle(line);
    expect_snoop(line, `GHA_SNP_CLEAN_INV, 0);
    expect_snoop(line, `GHA_SNP_INV, 1);
    expect_snoop(line, `GHA_SNP_INV, 2);
    expect_equal("O owner: snoops", snoops_seen(line), 3);
    expect_equal("O owner: memory reads", reads_of(line), 1);

    // the entries are gone: a read now misses and is granted E
    for (int i = 1; i < 4; i++) begin
      read_line(3, BASE + i);
      expect_state(3, BASE + i, `GHA_ST_E);
    end
    finish_test();
  endtask
endmodule
