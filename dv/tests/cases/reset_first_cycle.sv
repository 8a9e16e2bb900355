// Accesses on every inbound port from the first cycle after reset ends,
// and again from the first cycle after the sweep ends
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  int sweep;
  int rsp_source;
  int dat_source;
  // cycle of requester 0's last request on the port
  longint request_arrival;

  // a SnpResp and a data beat for a tracker that waits for nothing
  function automatic void queue_stray_answers();
    flit_t f;
    f = '0;
    f.cls = CLS_RSP;
    f.opcode = `GHA_RSP_SNP_RESP;
    f.src = 4'(rsp_source);
    f.htid = 7'(cfg.n_req + 6);
    mesh.rogue[CLS_RSP].push_back(f);
    f = '0;
    f.cls = CLS_DAT;
    f.opcode = `GHA_DAT_SNP_RESP_DATA;
    f.src = 4'(dat_source);
    f.htid = 7'(cfg.n_req + 7);
    mesh.rogue[CLS_DAT].push_back(f);
  endfunction

  // The APB access, the request, the response and the data beat, all
  // offered in cycle `start` counted from the reset release. The
  // expected APB completion is given in the same count.
  task automatic access_all(string when, longint start, longint apb_expected, line_t line);
    logic [31:0] value;
    longint apb_done;
    longint first_rsp_credit;
    longint first_dat_credit;
    longint first_req_credit;
    longint rsp_sent;
    longint dat_sent;
    logic [31:0] errors_before;

    // the access's setup phase must fall in cycle `start`
    while (cycle - mesh.released < start - 2) wait_cycles(1);
    fork
      begin
        gha_tb.u_apb.read(REG_ID, value);
        apb_done = cycle - mesh.released;
      end
      begin
        @(posedge gha_tb.clk);
        @(posedge gha_tb.clk);
        if (!(gha_tb.s_apb_psel && !gha_tb.s_apb_penable) || cycle - mesh.released != start) begin
          tb_error($sformatf("%s: APB setup phase not in cycle %0d", when, start));
        end
      end
    join_any
    queue_stray_answers();
    do_load(0, line);
    wait fork;
    expect_equal({when, ": ID read"}, value, ID_VALUE);
    expect_equal({when, ": APB completion cycle"}, apb_done, apb_expected);

    // each flit leaves in the first cycle its credit allows, and is taken
    wait_line(0, line);
    wait_cycles(20);
    first_rsp_credit = -1;
    first_dat_credit = -1;
    first_req_credit = -1;
    rsp_sent = -1;
    dat_sent = -1;
    foreach (mesh.req_credit_log[i]) begin
      if (mesh.req_credit_log[i].flit.src == 0 && first_req_credit < 0) first_req_credit = mesh.req_credit_log[i].when;
    end
    foreach (mesh.home_in_log[i]) begin
      if (mesh.home_in_log[i].flit.cls == CLS_RSP && rsp_sent < 0) rsp_sent = mesh.home_in_log[i].when;
      if (mesh.home_in_log[i].flit.cls == CLS_DAT && dat_sent < 0) dat_sent = mesh.home_in_log[i].when;
    end
    if (first_req_credit - mesh.released < sweep) tb_error({when, ": request credit during the sweep"});
    expect_equal({when, ": request arrival after its credit"}, request_arrival, first_req_credit + 1);
    if (rsp_sent - mesh.released <= sweep || dat_sent - mesh.released <= sweep) begin
      tb_error({when, ": response or data sent during the sweep"});
    end

    // the stray answers were dropped, logged and their credits returned
    gha_tb.u_apb.read(REG_ERR_COUNT, value);
    expect_equal({when, ": errors logged"}, value, 2);
    gha_tb.u_apb.read(REG_ERR_INFO, value);
    if (value[3:0] == ERRC_UNEXPECTED_RSP) expect_equal({when, ": requester logged"}, value[7:4], rsp_source);
    else if (value[3:0] == ERRC_UNEXPECTED_DAT) expect_equal({when, ": requester logged"}, value[7:4], dat_source);
    else tb_error($sformatf("%s: first logged class %0d", when, value[3:0]));
    expect_equal({when, ": response credits back"}, mesh.rsp_credits, `GHA_RSP_IN_CREDITS);
    expect_equal({when, ": data credits back"}, mesh.dat_credits, `GHA_DAT_IN_CREDITS);
  endtask

  always @(posedge gha_tb.clk) begin
    if (gha_tb.s_req_valid && gha_tb.s_req_src == 0) request_arrival = cycle;
  end

  // Hold reset and return one cycle before the release, so that an
  // access started now has its setup phase in cycle 0.
  task automatic reset_to_release(int cycles);
    reset_hold = cycles;
    while (reset_hold > 1) wait_cycles(1);
  endtask

  task automatic run();
    sweep = (cfg.n_req > 4) ? 1024 : 256;
    rsp_source = cfg.n_req - 1;
    dat_source = 1;
    quiet_mesh(1);
    wait_ready();
    read_line(1, 42'h6_6000);

    // first cycle after reset: everything waits for the sweep
    reset_to_release(3);
    mesh.clear_port_logs();
    fork
      access_all("cycle 0", 0, sweep, 42'h6_6100);
    join_none
    wait_cycles(2);
    if (cycle - mesh.released != 0) tb_error("reset release missed");
    wait fork;

    // first cycle after the sweep
    reset_to_release(3);
    wait_cycles(2);
    mesh.clear_port_logs();
    access_all("first cycle after the sweep", sweep, sweep + 2, 42'h6_6200);

    read_line(2, 42'h6_6000);
    finish_test();
  endtask
endmodule
