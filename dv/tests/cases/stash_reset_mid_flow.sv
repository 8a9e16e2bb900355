// Reset while a stash is in flight (snoop unanswered, pulled without its
// CompData, CompData sent without the CompAck), then an APB read, a stash
// request and a stray SnpRespPull offered in the first cycle after reset
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;
  `include "gha_tb_stash_case.svh"
  `include "gha_tb_stash_fig.svh"

  localparam int POINT_SNOOPED = 0;
  localparam int POINT_PULLED = 1;
  localparam int POINT_DATA_SENT = 2;

  int sweep;

  function automatic string point_name(int point);
    case (point)
      POINT_SNOOPED: return "stash snoop unanswered";
      POINT_PULLED: return "pulled, no CompData yet";
      default: return "CompData sent, no CompAck yet";
    endcase
  endfunction

  function automatic bit at_point(int point);
    foreach (port_check.stash_live[htid]) begin
      case (point)
        POINT_SNOOPED: if (!port_check.stash_live[htid].pulled) return 1;
        POINT_PULLED: if (port_check.stash_live[htid].pulled && port_check.stash_live[htid].beats == 2'b00) return 1;
        default: if (port_check.stash_live[htid].beats == 2'b11) return 1;
      endcase
    end
    return 0;
  endfunction

  // Hold reset and return one cycle before the release, so that an access
  // started now has its setup phase in cycle 0.
  task automatic reset_to_release(int cycles);
    reset_hold = cycles;
    while (reset_hold > 1) wait_cycles(1);
  endtask

  task automatic after_reset(string name);
    logic [31:0] value;
    longint apb_done;
    longint first_credit;
    int req;
    int rsp_source;
    line_t line;
    stash_trace_t st;
    flit_t stray;
    rsp_source = cfg.n_req - 1;
    line = fresh_random_line();
    fork
      begin
        gha_tb.u_apb.read(REG_STASH_CTRL, value);
        apb_done = cycle - mesh.released;
      end
      begin
        wait_cycles(1);
        stray = '0;
        stray.cls = CLS_RSP;
        stray.opcode = 5'(`GHA_RSP_SNP_RESP_PULL);
        stray.src = 4'(rsp_source);
        stray.htid = 7'(cfg.n_req + 6);
        stray.txn = 8'h5a;
        mesh.rogue[CLS_RSP].push_back(stray);
        while (!caches[0].write_unique(line, 1, 1, 4'd1)) wait_cycles(1);
      end
    join
    expect_equal({name, ": STASH_CTRL after reset"}, value, 32'h1);
    expect_equal({name, ": APB completion cycle"}, apb_done, sweep);
    wait_line(0, line);
    wait_stashes_done();

    // the write left with its first credit and its stash was offered
    first_credit = -1;
    foreach (mesh.req_credit_log[i]) begin
      if (mesh.req_credit_log[i].flit.src == 0 && first_credit < 0) first_credit = mesh.req_credit_log[i].when;
    end
    req = fig_find(FIG_REQ, 0, -1, 0, -1, -1, 1, line);
    if (first_credit - mesh.released < sweep) tb_error({name, ": request credit during the sweep"});
    if (req < 0) tb_error({name, ": the WriteUniqueFull never reached the port"});
    else expect_equal({name, ": request arrival after its credit"}, fig_log[req].when, first_credit + 1);
    // A target not yet online at the decision drops the stash, which the
    // specification allows, so the stash is judged only when it was.
    st = stash_trace(0, line);
    if (req >= 0 && (dom_ack_rise[1] < 0 || dom_ack_rise[1] >= fig_log[req].when)) begin
      note($sformatf("%s: requester 1 was not online when the write arrived, its stash is not judged", name));
    end else if (!st.found) begin
      tb_error({name, ": the first stash after reset got no stash snoop"});
    end else if (!st.pulled || st.compack < 0) begin
      tb_error({name, ": the first stash after reset was not pulled and acknowledged"});
    end else begin
      expect_state(1, line, `GHA_ST_E);
    end

    // the stray pull was dropped, logged and its credit returned
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal({name, ": errors logged"}, value, 1);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    expect_equal({name, ": class logged"}, value[3:0], ERRC_UNEXPECTED_RSP);
    expect_equal({name, ": requester logged"}, value[7:4], rsp_source);
    expect_equal({name, ": response credits back"}, mesh.rsp_credits, `GHA_RSP_IN_CREDITS);
    clear_error_log();
  endtask

  task automatic run();
    sweep = (cfg.n_req > 4) ? 1024 : 256;
    cfg.line_pool = 32;
    cfg.capacity = 8;
    cfg.traffic_pct = 30;
    cfg.pct_stash = 30;
    cfg.stash_pull_pct = 80;
    cfg.home_in_stall_pct = 10;
    fig_logging = 1;
    for (int point = 0; point < 3; point++) begin
      string name;
      int waited;
      name = $sformatf("reset with a %s", point_name(point));
      cfg.lat_min = 2;
      cfg.lat_max = 12;
      cfg.snp_delay_min = 0;
      cfg.snp_delay_max = 8;
      wait_ready();
      traffic_on = 1;
      wait_cycles(500);
      waited = 0;
      while (!at_point(point) && waited < 5000) begin
        wait_cycles(1);
        waited++;
      end
      traffic_on = 0;
      if (!at_point(point)) tb_error($sformatf("%s: no stash reached that point in %0d cycles", name, waited));
      else note($sformatf("%s: reset %0d cycles after the traffic's first 500", name, waited));
      reset_to_release(3);
      quiet_mesh(1);
      cfg.stash_pull_pct = 100;
      fig_clear();
      clear_logs();
      mesh.clear_port_logs();
      after_reset(name);
      cfg.stash_pull_pct = 80;
    end

    // stash traffic again from a clean state
    cfg.lat_min = 2;
    cfg.lat_max = 12;
    cfg.snp_delay_max = 8;
    stash_counters_start();
    run_traffic(3000);
    stash_counters_check("after the resets");
    expect_stash_activity("after the resets", 10, 5, 0, 5);
    finish_test();
  endtask
endmodule
