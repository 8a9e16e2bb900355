// AXI read errors for misses that wait on a victim recall, with the read data returning at every point of the recall
`include "gha_defs.vh"

// The miss sends its AR at once and its entry is written when the recall
// ends, so sweeping the memory latency moves the erroneous R beats across
// the recall, the entry write and the CompData.
module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic run();
    line_t base;
    line_t line;
    int ways;
    int cases;
    int recalled;
    done_record_t done;
    logic [31:0] count_before;
    logic [31:0] value;
    ways = reg_ways();
    base = 42'h7_3000;
    quiet_mesh(3);
    cfg.capacity = 1000;
    gha_tb.u_axi.latency_jitter = 0;
    wait_ready();

    // the set is full of clean lines owned by requester 0
    for (int i = 0; i < ways; i++) read_line(0, same_set_line(base, i));

    cases = 0;
    for (int latency = 0; latency <= 40; latency++) begin
      gha_tb.u_axi.read_latency = latency;
      line = same_set_line(base, ways + 1 + latency);
      mem_read_err[line] = (latency % 2) ? `GHA_AXI_RESP_SLVERR : `GHA_AXI_RESP_DECERR;
      unchecked[line] = 1'b1;
      gha_tb.u_apb.read(REG_ERR_COUNT, count_before);
      clear_logs();
      read_line(1 + latency % (cfg.n_req - 1), line);
      done = last_done(1 + latency % (cfg.n_req - 1), line);
      expect_equal($sformatf("latency %0d: poisoned CompData", latency), done.poison, 1);
      expect_equal($sformatf("latency %0d: err DATA", latency), done.err, `GHA_ERR_DATA);
      expect_equal($sformatf("latency %0d: CompData grants E", latency), done.grant, `GHA_ST_E);
      wait_memory_quiet(20);
      gha_tb.u_apb.read(REG_ERR_COUNT, value);
      expect_equal($sformatf("latency %0d: two AXI_READ events", latency), value - count_before, 2);
      recalled = 0;
      for (int i = 0; i <= ways + latency; i++) begin
        if (same_set_line(base, i) != line && snoops_seen(same_set_line(base, i), `GHA_SNP_CLEAN_INV) > 0) recalled++;
      end
      expect_equal($sformatf("latency %0d: victims recalled", latency), recalled, 1);
      cases++;
      gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
      gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
    end
    note($sformatf("%0d misses with read errors behind a recall", cases));
    gha_tb.u_axi.read_latency = 20;
    finish_test();
  endtask
endmodule
