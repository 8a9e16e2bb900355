// Every event with a port view lines up with the flits of its cycle
`include "gha_defs.vh"

// Each capture selects two events, takes every sample for 300 cycles up to
// a delayed trigger, and is compared entry by entry with the port log. The
// lanes show the port groups that carry the events' flits.
module gha_tb_test;
  import gha_tb_pkg::*;

  localparam int EVENT_PAIRS[7][2] = '{
      '{`GHA_EVT_CYCLE, `GHA_EVT_REQ_ACCEPT},
      '{`GHA_EVT_SNP_SENT, `GHA_EVT_FWD},
      '{`GHA_EVT_SNP_RESP, `GHA_EVT_RSP_SENT},
      '{`GHA_EVT_DAT_SENT, `GHA_EVT_COMP_STALE},
      '{`GHA_EVT_AXI_AR, `GHA_EVT_AXI_R_BEAT},
      '{`GHA_EVT_AXI_AW, `GHA_EVT_AXI_B},
      '{`GHA_EVT_RSP_SENT, `GHA_EVT_DAT_SENT}
  };

  task automatic run();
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
    traffic_on = 1;
    foreach (EVENT_PAIRS[p]) begin
      longint first;
      dbg_entry_t entries[$];
      logic [31:0] status;
      string what;
      what = $sformatf("events %0d and %0d", EVENT_PAIRS[p][0], EVENT_PAIRS[p][1]);
      gha_tb.u_dbg.begin_stretch(first);
      gha_tb.u_dbg.set_lane(0, `GHA_PRB_REQ_IN);
      gha_tb.u_dbg.set_lane(1, p < 4 ? `GHA_PRB_SNP_OUT : `GHA_PRB_AXI_AR);
      gha_tb.u_dbg.set_lane(2, p < 4 ? `GHA_PRB_RSP_OUT : `GHA_PRB_AXI_R);
      gha_tb.u_dbg.set_lane(3, p < 4 ? `GHA_PRB_DAT_OUT : `GHA_PRB_AXI_B);
      gha_tb.u_dbg.program_delay(300);
      gha_tb.u_dbg.write(REG_DBG_TRIG_EVT, 32'(EVENT_PAIRS[p][0]) | (32'(EVENT_PAIRS[p][1]) << 8));
      gha_tb.u_dbg.arm();
      gha_tb.u_dbg.start_trace(1, p % 4, 4'h0, 0);
      gha_tb.u_dbg.wait_trace_done(2000, status);
      gha_tb.u_dbg.read_trace(entries, status);
      gha_tb.u_dbg.check_run(what, first, 1, entries, status);
    end
    traffic_on = 0;
    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    finish_test();
  endtask
endmodule
