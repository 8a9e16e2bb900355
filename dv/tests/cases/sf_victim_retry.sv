// Twice as many misses as ways into one full set: SF_VICTIM counts each miss once, retried or not
`include "gha_defs.vh"

// Every miss of the run needs exactly one victim, because the set stays
// full throughout. The misses beyond the number of ways find every way
// reserved and wait for a retry, which the debug unit counts from the
// RETRY ops on the PIPE_ISSUE lane.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int COUNTER_VICTIM = 0;
  localparam int COUNTER_RECALL = 1;
  localparam int COUNTER_MISS = 2;

  task automatic counter(int index, output logic [31:0] value);
    gha_tb.u_apb.read(reg_evc_lo(index), value);
  endtask

  `include "gha_tb_retry_count.svh"

  task automatic run();
    line_t base;
    int ways;
    int misses;
    logic [31:0] victims;
    logic [31:0] recalls;
    logic [31:0] lookups;
    logic [31:0] retries;
    quiet_mesh(4);
    cfg.capacity   = 1000;
    cfg.miss_queue = 8;
    wait_ready();
    ways   = reg_ways();
    misses = 2 * ways;
    base   = 42'h1B_0300;

    // the set filled with clean lines held by every requester
    for (int i = 0; i < ways; i++) read_line(i % cfg.n_req, same_set_line(base, i));
    wait_memory_quiet(50);

    gha_tb.u_apb.write(reg_evc_sel(COUNTER_VICTIM), EVT_SF_VICTIM);
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_RECALL), EVT_RECALL);
    gha_tb.u_apb.write(reg_evc_sel(COUNTER_MISS), EVT_SF_MISS);
    gha_tb.u_apb.write(REG_EVC_CTRL, 32'h2);
    count_retries();
    wait_cycles(8);

    // slow snoop answers keep every reservation open while the later misses look
    cfg.snp_delay_min = 200;
    cfg.snp_delay_max = 200;
    for (int i = 0; i < misses; i++) do_load(i % cfg.n_req, same_set_line(base, ways + i));
    wait_idle();
    wait_memory_quiet(50);

    counter(COUNTER_VICTIM, victims);
    counter(COUNTER_RECALL, recalls);
    counter(COUNTER_MISS, lookups);
    gha_tb.u_dbg.read(reg_dbg_cnt_val(0), retries);
    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    note($sformatf(
         "%0d misses: SF_VICTIM %0d, RECALL %0d, SF_MISS %0d, RETRY ops %0d", misses, victims, recalls, lookups, retries
         ));
    if (retries == 0) tb_error("no miss waited for a retry, so the case was not reached");
    expect_equal("RECALL, one victim recall a miss", recalls, misses);
    expect_equal("SF_VICTIM, once a miss", victims, misses);
    finish_test();
  endtask
endmodule
