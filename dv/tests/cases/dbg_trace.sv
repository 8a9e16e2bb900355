// Trace buffer modes under random traffic, each capture compared entry by entry with the port log
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  // Program the lanes, arm a delayed trigger and run one capture to its
  // end, then read it back and compare it with the model.
  task automatic capture(string what, bit circular, int lane, logic [3:0] qual, int post, int trigger_after);
    longint first;
    dbg_entry_t entries[$];
    logic [31:0] status;
    gha_tb.u_dbg.begin_stretch(first);
    if (trigger_after > 0) begin
      gha_tb.u_dbg.program_delay(trigger_after);
      gha_tb.u_dbg.arm();
    end else begin
      gha_tb.u_dbg.clear_program();
    end
    gha_tb.u_dbg.start_trace(circular, lane, qual, post);
    gha_tb.u_dbg.wait_trace_done(30000, status);
    gha_tb.u_dbg.read_trace(entries, status);
    gha_tb.u_dbg.check_run(what, first, 1, entries, status);
  endtask

  task automatic run();
    logic [31:0] value;
    logic [31:0] pointer;
    longint first;
    dbg_entry_t entries[$];
    logic [31:0] status;
    // The traffic mix of the random_traffic test. Other mixes trip the
    // tracker chain checker in the large build, a known issue that is not
    // the debug unit's.
    cfg.line_pool = 48;
    cfg.capacity = 12;
    cfg.traffic_pct = 25;
    cfg.pct_evict = 12;
    cfg.pct_io_write = 4;
    cfg.pct_clean = 4;
    cfg.home_in_stall_pct = 25;
    cfg.crd_stall_pct = 25;
    cfg.out_credits = 4;
    cfg.snp_delay_max = 12;
    gha_tb.u_axi.ready_stall_pct = 25;
    gha_tb.u_axi.read_latency = 30;
    wait_ready();
    gha_tb.u_dbg.set_lane(0, `GHA_PRB_REQ_IN);
    gha_tb.u_dbg.set_lane(1, `GHA_PRB_SNP_OUT);
    gha_tb.u_dbg.set_lane(2, `GHA_PRB_DAT_OUT);
    gha_tb.u_dbg.set_lane(3, `GHA_PRB_AXI_R);
    traffic_on = 1;

    // stop when full, every sample, with a trigger that only marks its entry
    capture("stop when full with a trigger", 0, 2, 4'h0, 0, 700);

    // circular, wrapped before the trigger and stopped on it
    capture("circular, post-trigger count 0", 1, 1, 4'h0, 0, 2500);
    capture("circular, post-trigger count 1", 1, 3, 4'h0, 1, 300);

    // 2,047 after an early trigger: the trigger entry becomes the oldest
    capture("circular, post-trigger count 2047", 1, 0, 4'h0, 2047, 100);

    // COUNT has 11 bits, so a count beyond the depth keeps its low bits
    gha_tb.u_dbg.write(REG_DBG_TRACE_POST, 32'd3000);
    gha_tb.u_dbg.read(REG_DBG_TRACE_POST, value);
    expect_equal("post-trigger count 3000 as read back", value, 3000 % 2048);
    capture("circular, post-trigger count written as 3000", 1, 0, 4'h0, 3000, 200);

    // qualifier: snoops and R beats only, plus the unqualified trigger sample
    capture("qualifier on lanes 1 and 3", 1, 1, 4'b1010, 64, 1200);
    capture("qualifier on lanes 0 and 2", 1, 0, 4'b0101, 32, 600);

    // The window while a capture runs: reads give 0, the pointer holds.
    gha_tb.u_dbg.begin_stretch(first);
    gha_tb.u_dbg.clear_program();
    gha_tb.u_dbg.write(REG_DBG_TRACE_RD_PTR, 32'd5);
    gha_tb.u_dbg.start_trace(0, 0, 4'h0, 0);
    wait_cycles(100);
    gha_tb.u_dbg.write(REG_DBG_TRACE_RD_PTR, 32'd77);
    for (int i = 0; i < 3; i++) begin
      for (int w = 0; w < 4; w++) begin
        gha_tb.u_dbg.read(reg_dbg_rd_data(w), value);
        if (value !== 32'h0) tb_error($sformatf("read window word %0d gave %h while the capture runs", w, value));
      end
    end
    gha_tb.u_dbg.read(REG_DBG_TRACE_RD_PTR, pointer);
    expect_equal("read pointer after a write and reads while running", pointer, 5);

    // restart while running: the capture begins afresh
    wait_cycles(200);
    gha_tb.u_dbg.start_trace(0, 2, 4'h0, 0);
    gha_tb.u_dbg.read(REG_DBG_TRACE_STATUS, status);
    if (status[26:16] > 11'd20) tb_error($sformatf("write pointer %0d just after a restart", status[26:16]));
    wait_cycles(300);
    gha_tb.u_dbg.stop_trace();
    gha_tb.u_dbg.wait_trace_done(100, status);
    gha_tb.u_dbg.read_trace(entries, status);
    gha_tb.u_dbg.check_run("restart while running", first, 1, entries, status);

    // restart after the end, stopped by command
    gha_tb.u_dbg.begin_stretch(first);
    gha_tb.u_dbg.start_trace(1, 3, 4'h0, 0);
    wait_cycles(300);
    gha_tb.u_dbg.stop_trace();
    gha_tb.u_dbg.wait_trace_done(100, status);
    gha_tb.u_dbg.read_trace(entries, status);
    gha_tb.u_dbg.check_run("restart after the end, stopped by command", first, 1, entries, status);

    traffic_on = 0;
    finish_test();
  endtask
endmodule
