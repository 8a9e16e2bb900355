// Every way of a set holds a line with a transaction in progress when a
// miss to that set arrives
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int SLOW_SNOOP = 400;

  task automatic run();
    int ways;
    int held;
    line_t base;
    line_t miss_line;
    ways = (cfg.n_req > 4) ? 16 : 8;
    base = 42'h3_4000;
    miss_line = same_set_line(base, ways);
    cfg.miss_queue = 2 * ways;
    quiet_mesh(4);
    cfg.watchdog = 5000;
    max_cycles = 40000;
    wait_ready();

    // cache 0 owns every way of the set
    for (int i = 0; i < ways; i++) read_line(0, same_set_line(base, i));

    // cache 1 reads them all; the forwards reach cache 0 late, so every line stays busy
    mesh.cache_extra_lat[CLS_SNP][0] = SLOW_SNOOP;
    clear_logs();
    for (int i = 0; i < ways; i++) do_load(1, same_set_line(base, i));
    for (int i = 0; i < ways; i++) begin
      while (snoops_seen(same_set_line(base, i), `GHA_SNP_FWD_SHARED, 0) == 0) wait_cycles(1);
    end

    // the miss takes a busy way anyway
    read_line(2, miss_line);
    mesh.cache_extra_lat[CLS_SNP][0] = 0;
    wait_idle();
    expect_state(2, miss_line, `GHA_ST_E);

    // exactly one line of the set was recalled, after its read had finished
    held = 0;
    for (int i = 0; i < ways; i++) begin
      line_t line;
      line = same_set_line(base, i);
      if (caches[0].get_state(line) != `GHA_ST_I || caches[1].get_state(line) != `GHA_ST_I) held++;
      else if (caches[1].line_busy(line) || last_done(1, line).done == 0) tb_error("a recalled line's read did not finish");
    end
    expect_equal("lines of the set still held", held, ways - 1);
    for (int i = 0; i <= ways; i++) do_load(3, same_set_line(base, i));
    finish_test();
  endtask
endmodule
