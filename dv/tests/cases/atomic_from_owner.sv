// A requester's ReadShared makes it the owner (E) and its own AtomicLoad
// waits behind it: the atomic is served by the owner flow, not refused
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    int requester;
    line_t line;
    logic [31:0] errors_before;
    logic [31:0] value;
    atomic_t done;
    requester = (cfg.n_req > 4) ? 4 : 3;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_apb.read(REG_ERR_COUNT, errors_before);

    for (int round = 0; round < 4; round++) begin
      line = 42'h9_d000 + round;
      clear_logs();

      // the ReadShared first, the atomic right behind it
      do_load(requester, line);
      do_atomic(requester, `GHA_REQ_ATOMIC_LOAD, line, 6'(round * 8), `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h1);
      wait_line(requester, line);
      wait_atomics(requester);

      done = last_atomic(requester, line);
      expect_equal("atomic from the owner: err", done.err, `GHA_ERR_OK);
      expect_equal("SnpCleanInv to the requester itself", snoops_seen(line, `GHA_SNP_CLEAN_INV, requester, 0), 1);
      expect_state(requester, line, `GHA_ST_I);
      read_line(0, line);
    end

    // the same with the owner turning M before it is snooped
    line = 42'h9_d100;
    mesh.cache_extra_lat[CLS_SNP][requester] = 100;
    do_load(requester, line);
    do_atomic(requester, `GHA_REQ_ATOMIC_LOAD, line, 6'h38, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h1);
    wait_line(requester, line);
    if (!caches[requester].store(line)) tb_error("the requester could not store to its E line");
    wait_atomics(requester);
    mesh.cache_extra_lat[CLS_SNP][requester] = 0;
    expect_equal("atomic from the M owner: err", last_atomic(requester, line).err, `GHA_ERR_OK);

    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal("errors logged", value - errors_before, 0);
    finish_test();
  endtask
endmodule
