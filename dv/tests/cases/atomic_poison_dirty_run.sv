// A run of two atomics on an M line, the first with a poisoned operand,
// while memory reorders across IDs: the first leaves the line alone and
// gets err DATA, the second works on the owner's data, and memory ends
// with the second's result after one write
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t line;
    line_data_t dirty;
    atomic_t first;
    atomic_t second;
    line = 42'h9_b000;
    quiet_mesh(4);
    gha_tb.u_axi.reorder = 1;
    gha_tb.u_axi.latency_jitter = 30;
    gha_tb.u_axi.write_latency = 40;
    wait_ready();

    // other writes keep the write channel busy under other IDs
    for (int round = 0; round < 4; round++) begin
      write_line(2, line);
      dirty = image_get(line);
      for (int i = 0; i < 6; i++) do_write_unique(3, 42'h9_b100 + round * 8 + i, 1);
      clear_logs();
      mesh.poison_wrdata[0] = 1;
      do_atomic_arrived(0, `GHA_REQ_ATOMIC_LOAD, line, 6'h8, `GHA_ATOP_ADD, `GHA_ATSIZE_4, 32'h100);
      do_atomic(1, `GHA_REQ_ATOMIC_LOAD, line, 6'h8, `GHA_ATOP_ADD, `GHA_ATSIZE_4, 32'h1);
      wait_atomics(0);
      mesh.poison_wrdata[0] = 0;
      wait_atomics(1);
      first = last_atomic(0, line);
      second = last_atomic(1, line);
      expect_equal("poisoned operand: err", first.err, `GHA_ERR_DATA);
      expect_equal("second: err", second.err, `GHA_ERR_OK);
      expect_equal("first old value is the owner's", first.old_value, dirty[8*8+:32]);
      expect_equal("second old value is still the owner's", second.old_value, dirty[8*8+:32]);
      wait_idle();
      wait_memory_quiet(100);
      expect_equal("memory writes of the run", writes_of(line), 1);
      if (mem_read_line(line)[8*8+:32] !== dirty[8*8+:32] + 32'h1) tb_error("memory does not hold the second's result");
    end
    finish_test();
  endtask
endmodule
