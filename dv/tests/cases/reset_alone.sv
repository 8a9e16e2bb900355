// Reset with no traffic in flight: the sweep, the credit grants, domain
// entry and the register reset values, before and after lines were cached
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  int sweep;
  bit watch;
  longint dom_ack_rise[MAX_REQ];
  longint rsp_pulses[$];
  longint dat_pulses[$];

  // Nothing moves on the ports during the sweep; afterwards the credit
  // pulses and the rise of dom_ack are noted, in cycles counted from 0.
  always @(posedge gha_tb.clk) begin
    longint now;
    now = cycle - mesh.released;
    if (watch && gha_tb.rst_n && now >= 0) begin
      if (now < sweep) begin
        if (gha_tb.s_req_crd_rtn != 0 || gha_tb.s_rsp_crd_rtn || gha_tb.s_dat_crd_rtn) begin
          tb_error($sformatf("credit returned in cycle %0d of the sweep", now));
        end
        if (gha_tb.dom_ack != 0) tb_error($sformatf("dom_ack high in cycle %0d of the sweep", now));
        if (gha_tb.s_apb_pready !== 1'b0) tb_error($sformatf("PREADY not low in cycle %0d of the sweep", now));
        if (gha_tb.m_snp_valid || gha_tb.m_rsp_valid || gha_tb.m_dat_valid || gha_tb.m_axi_arvalid
            || gha_tb.m_axi_awvalid || gha_tb.m_axi_wvalid || gha_tb.irq) begin
          tb_error($sformatf("a valid output or irq high in cycle %0d of the sweep", now));
        end
      end
      if (gha_tb.s_rsp_crd_rtn) rsp_pulses.push_back(now);
      if (gha_tb.s_dat_crd_rtn) dat_pulses.push_back(now);
      for (int r = 0; r < cfg.n_req; r++) if (gha_tb.dom_ack[r] && dom_ack_rise[r] < 0) dom_ack_rise[r] = now;
    end
  end

  task automatic start_watch();
    watch = 1;
    rsp_pulses.delete();
    dat_pulses.delete();
    mesh.clear_port_logs();
    for (int r = 0; r < MAX_REQ; r++) dom_ack_rise[r] = -1;
  endtask

  function automatic void check_pulses(string what, longint pulses[$], int count);
    expect_equal({what, " credit pulses"}, pulses.size(), count);
    if (pulses.size() == 0) return;
    if (pulses[0] < sweep || pulses[0] >= sweep + 8) begin
      tb_error($sformatf("first %s credit in cycle %0d, sweep ends after cycle %0d", what, pulses[0], sweep - 1));
    end
    foreach (pulses[i]) begin
      if (i > 0 && pulses[i] != pulses[i-1] + 1) tb_error($sformatf("%s credit pulses not one a cycle", what));
    end
  endfunction

  task automatic check_after_sweep(string when);
    wait_ready();
    wait_cycles(20);
    check_pulses({when, ": response"}, rsp_pulses, `GHA_RSP_IN_CREDITS);
    check_pulses({when, ": data"}, dat_pulses, `GHA_DAT_IN_CREDITS);
    for (int r = 0; r < cfg.n_req; r++) begin
      int pulses;
      longint first;
      pulses = 0;
      first = -1;
      foreach (mesh.req_credit_log[i]) begin
        if (mesh.req_credit_log[i].flit.src == r) begin
          pulses++;
          if (first < 0) first = mesh.req_credit_log[i].when - mesh.released;
        end
      end
      expect_equal($sformatf("%s: request credit pulses of requester %0d", when, r), pulses, `GHA_REQ_CREDITS);
      if (dom_ack_rise[r] < sweep || dom_ack_rise[r] > sweep + 4) begin
        tb_error($sformatf("%s: dom_ack of requester %0d rose in cycle %0d, sweep ends after cycle %0d", when, r,
                           dom_ack_rise[r], sweep - 1));
      end
      if (first < dom_ack_rise[r]) tb_error($sformatf("%s: request credit to requester %0d before its dom_ack", when, r));
    end
    watch = 0;
  endtask

  task automatic expect_reg(string when, logic [11:0] offset, logic [31:0] expected);
    logic [31:0] value;
    gha_tb.u_apb.read(offset, value);
    if (value !== expected) tb_error($sformatf("%s: register %h reads %h, reset value %h", when, offset, value, expected));
  endtask

  task automatic check_registers(string when);
    logic [31:0] value;
    logic [31:0] online;
    longint read_from;
    online = (32'h1 << cfg.n_req) - 1;
    expect_reg(when, REG_ID, ID_VALUE);
    expect_reg(when, REG_VERSION, VERSION_VALUE);
    expect_reg(when, REG_ERR_STATUS, 0);
    expect_reg(when, REG_ERR_INFO, 0);
    expect_reg(when, REG_ERR_SET, 0);
    expect_reg(when, REG_ERR_ADDR_LO, 0);
    expect_reg(when, REG_ERR_COUNT, 0);
    expect_reg(when, REG_INT_STATUS, 0);
    expect_reg(when, REG_INT_ENABLE, 32'h5);
    expect_reg(when, REG_INT_RAW, 0);
    expect_reg(when, REG_WI_WAY_DISABLE, 0);
    expect_reg(when, REG_WI_SNOOP, 0);
    expect_reg(when, REG_WI_THROTTLE, 32'h400);
    expect_reg(when, REG_QOS_AGE, 32'h40);
    expect_reg(when, REG_SF_INJECT, 0);
    expect_reg(when, REG_DOM_ONLINE, online);
    expect_reg(when, REG_DOM_EXIT, 0);
    expect_reg(when, REG_HWM_TRK, 0);
    expect_reg(when, REG_HWM_RD, 0);
    expect_reg(when, REG_HWM_SNPQ, 0);
    expect_reg(when, REG_HWM_EGRQ, 0);
    expect_reg(when, REG_EVC_CTRL, 0);
    for (int n = 0; n < 16; n++) expect_reg(when, reg_evc_sel(n), n);
    for (int n = 1; n < 16; n++) expect_reg(when, reg_evc_lo(n), 0);

    // the cycle counter runs from cycle 0, the sweep included
    read_from = cycle - mesh.released;
    gha_tb.u_apb.read(reg_evc_lo(0), value);
    if (longint'(value) < read_from || longint'(value) > cycle - mesh.released) begin
      tb_error($sformatf("%s: cycle counter reads %0d between cycles %0d and %0d", when, value, read_from,
                         cycle - mesh.released));
    end
  endtask

  task automatic run();
    line_t line;
    sweep = (cfg.n_req > 4) ? 1024 : 256;
    line = 42'h5_5000;
    mesh.dom_req_early = 1;
    mesh.credit_pulses_in_reset = 1;
    quiet_mesh(4);
    start_watch();
    check_after_sweep("first reset");
    check_registers("first reset");

    // lines cached and registers changed, then a reset with nothing in flight
    write_line(0, line);
    read_line(1, line + 1);
    gha_tb.u_apb.write(REG_QOS_AGE, 32'h7);
    gha_tb.u_apb.write(REG_WI_THROTTLE, 32'h111);
    gha_tb.u_apb.write(REG_INT_ENABLE, 32'h1ff);
    gha_tb.u_apb.write(REG_WI_SNOOP, 32'h1);
    gha_tb.u_apb.write(reg_evc_sel(3), 32'h9);
    wait_idle();
    wait_memory_quiet(50);
    start_watch();
    apply_reset(2);
    check_after_sweep("second reset");
    check_registers("second reset");

    // the sweep emptied the filter: both lines miss with no snoop
    clear_logs();
    read_line(2, line);
    read_line(3, line + 1);
    expect_equal("snoops after the reset", snoop_log.size(), 0);
    expect_state(2, line, `GHA_ST_E);
    expect_state(3, line + 1, `GHA_ST_E);
    finish_test();
  endtask
endmodule
