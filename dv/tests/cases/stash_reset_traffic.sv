// Reset in the middle of traffic with stashes, then stash requests in the
// first cycle their credits allow
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"

  task automatic run();
    longint released;
    longint credit_cycle;
    longint arrival;
    longint apb_done;
    longint drops;
    line_t once_line;
    line_t write_line_of;
    int sweep;
    sweep = (cfg.n_req > 4) ? 1024 : 256;
    once_line = 42'h52_0000;
    write_line_of = 42'h52_0040;
    cfg.line_pool = 32;
    cfg.capacity = 8;
    cfg.traffic_pct = 30;
    cfg.pct_stash = 20;
    cfg.home_in_stall_pct = 10;
    wait_ready();
    traffic_on = 1;
    wait_cycles(2000);
    gha_tb.u_apb.write(REG_STASH_CTRL, 32'h0);
    wait_cycles(1000);

    // reset in the middle of traffic
    traffic_on = 0;
    apply_reset(3);
    released = cycle;
    clear_logs();

    // STASH_DROP is selected by a write that waits for the sweep, so it
    // applies before the first request can be decided
    fork
      begin
        gha_tb.u_apb.write(reg_evc_sel(STASH_COUNTER + 3), EVT_STASH_DROP);
        apb_done = cycle;
      end
      begin
        quiet_mesh(0);
        while (mesh.req_credits[2] == 0) wait_cycles(1);
        credit_cycle = cycle;
        while (!caches[2].stash_once(once_line, 1, 4'd2)) wait_cycles(1);
        arrival = -1;
        while (caches[2].line_busy(once_line)) begin
          if (arrival < 0) arrival = arrival_of(2, once_line);
          wait_cycles(1);
        end
        while (!caches[1].write_unique(write_line_of, 1, 1, 4'd1)) wait_cycles(1);
        wait_line(1, write_line_of);
      end
    join
    note($sformatf("APB done %0d cycles after reset, first credit after %0d, StashOnceUnique on the port after %0d",
                   apb_done - released, credit_cycle - released, arrival - released));
    if (arrival < 0) tb_error("the StashOnceUnique was never seen on the request port");
    else if (arrival > credit_cycle + 2) tb_error("the StashOnceUnique did not leave with its first credit");
    if (credit_cycle - released < sweep) tb_error("request credit returned during the reset sweep");

    // both dropped, because each names its own requester
    wait_memory_quiet(40);
    expect_equal("first stashes: stash snoops", stash_snoops_in_log(), 0);
    expect_equal("first stashes: snoops", snoops_seen(once_line) + snoops_seen(write_line_of), 0);
    expect_equal("StashOnceUnique: err", last_done(2, once_line).err, `GHA_ERR_OK);
    expect_equal("StashOnceUnique: memory reads", reads_of(once_line), 0);
    expect_equal("WriteUniqueFull: err", last_done(1, write_line_of).err, `GHA_ERR_OK);
    expect_equal("WriteUniqueFull: memory writes", writes_of(write_line_of), 1);
    read_drops(drops);
    expect_equal("first stashes: STASH_DROP", drops, 2);
    expect_reg(REG_STASH_CTRL, 32'h1, "STASH_CTRL after reset");
    read_line(2, write_line_of);
    expect_state(2, write_line_of, `GHA_ST_E);

    // traffic with stashes again from a clean state
    cfg.lat_min = 2;
    cfg.lat_max = 12;
    cfg.snp_delay_max = 8;
    wait_ready();
    stash_counters_start();
    run_traffic(3000);
    stash_counters_check("after reset");
    finish_test();
  endtask
endmodule
