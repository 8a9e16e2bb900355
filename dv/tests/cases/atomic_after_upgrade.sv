// A sharer sends Upgrade and then an atomic on the same line: the atomic
// finds its own requester as the owner and takes its dirty line
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    logic [31:0] errors_before;
    logic [31:0] value;
    quiet_mesh(4);
    wait_ready();
    gha_tb.u_apb.read(REG_ERR_COUNT, errors_before);

    for (int round = 0; round < 4; round++) begin
      line = 42'h9_e000 + round;
      read_line(1, line);
      read_line(2, line);
      evict_line(1, line);
      read_line(1, line);
      expect_state(2, line, `GHA_ST_S);
      clear_logs();

      // Upgrade (a store of the S line) and the atomic behind it
      do_store(2, line);
      do_atomic(2, `GHA_REQ_ATOMIC_STORE, line, 6'(round * 16), `GHA_ATOP_SET, `GHA_ATSIZE_4, 32'h8000_0001);
      wait_line(2, line);
      wait_atomics(2);
      expect_equal("atomic after Upgrade: err", last_atomic(2, line).err, `GHA_ERR_OK);
      expect_equal("SnpCleanInv to the upgraded requester", snoops_seen(line, `GHA_SNP_CLEAN_INV, 2, 0), 1);
      expect_state(2, line, `GHA_ST_I);
      read_line(3, line);
    end
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal("errors logged", value - errors_before, 0);
    finish_test();
  endtask
endmodule
