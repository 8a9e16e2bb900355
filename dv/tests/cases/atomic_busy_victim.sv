// Every way of a set holds a line with a run of atomics in progress when
// a miss to the set needs a victim: the recall lands before or after a
// run, never between two members that pass the line
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_SNOOP = 400;

  task automatic run();
    int ways;
    line_t base;
    line_t miss_line;
    ways = (cfg.n_req > 4) ? 16 : 8;
    base = 42'h3_6000;
    miss_line = same_set_line(base, ways);
    cfg.miss_queue = 2 * ways;
    quiet_mesh(4);
    cfg.watchdog = 5000;
    max_cycles = 60000;
    wait_ready();

    // cache 0 holds every way of the set in E and answers late
    for (int i = 0; i < ways; i++) read_line(0, same_set_line(base, i));
    mesh.cache_extra_lat[CLS_SNP][0] = SLOW_SNOOP;
    clear_logs();

    // a run of three atomics on every line
    for (int i = 0; i < ways; i++) begin
      do_atomic_arrived(1, `GHA_REQ_ATOMIC_LOAD, same_set_line(base, i), 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h1);
      do_atomic_arrived(2, `GHA_REQ_ATOMIC_LOAD, same_set_line(base, i), 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h2);
      do_atomic(3, `GHA_REQ_ATOMIC_STORE, same_set_line(base, i), 6'h0, `GHA_ATOP_ADD, `GHA_ATSIZE_8, 64'h4);
    end
    for (int i = 0; i < ways; i++) begin
      for (int waited = 0; waited < 2000 && snoops_seen(same_set_line(base, i), `GHA_SNP_CLEAN_INV, 0) == 0; waited++) begin
        wait_cycles(1);
      end
    end

    // the miss needs a way while every one is busy
    do_load(3, miss_line);
    wait_line(3, miss_line, 5000);
    mesh.cache_extra_lat[CLS_SNP][0] = 0;
    for (int r = 1; r < 4; r++) wait_atomics(r, 5000);
    wait_idle();
    expect_state(3, miss_line, `GHA_ST_E);

    // every run applied its three atomics once and in order
    for (int i = 0; i < ways; i++) begin
      line_t line;
      atomic_t first;
      line = same_set_line(base, i);
      expect_equal($sformatf("atomics of line %h", line), atomics_on(line), 3);
      first = last_atomic(1, line);
      expect_equal($sformatf("line %h: second old value", line), last_atomic(2, line).old_value, first.old_value + 1);
      expect_equal($sformatf("line %h: third old value", line), last_atomic(3, line).old_value, first.old_value + 3);
      read_line(0, line);
    end
    finish_test();
  endtask
endmodule
