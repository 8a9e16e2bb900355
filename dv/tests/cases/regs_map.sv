// Register map below the debug half: reset values, access types, strobes, unmapped offsets and timing
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  // expected value of every mapped register, kept by the test
  logic [31:0] expected[int];

  // Every access must take exactly one wait state.
  task automatic access_read(logic [11:0] addr, output logic [31:0] value, output bit slverr, output longint seen_at);
    gha_tb.u_dbg.read_checked(addr, value, slverr, seen_at);
    if (gha_tb.u_apb.last_wait != 1) begin
      tb_error($sformatf("read of %h: PREADY after %0d wait states, expected 1", addr, gha_tb.u_apb.last_wait));
    end
  endtask

  task automatic access_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe, output bit slverr,
                              output longint done_at);
    gha_tb.u_dbg.write_strobed(addr, data, strobe, slverr);
    done_at = gha_tb.u_dbg.now();
    if (gha_tb.u_apb.last_wait != 1) begin
      tb_error($sformatf("write of %h: PREADY after %0d wait states, expected 1", addr, gha_tb.u_apb.last_wait));
    end
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    bit slverr;
    longint done_at;
    access_write(addr, data, strobe, slverr, done_at);
    if (slverr) tb_error($sformatf("write of mapped offset %h answered PSLVERR", addr));
    if (reg_rw_mask(addr) != 0) begin
      expected[int'(addr)] = (expected[int'(addr)] & ~reg_rw_mask(addr))
          | (strobe_merge(expected[int'(addr)], data, strobe) & reg_rw_mask(addr));
    end
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] value_expected, string what);
    logic [31:0] value;
    bit slverr;
    longint seen_at;
    access_read(addr, value, slverr, seen_at);
    if (slverr) tb_error($sformatf("%s: read of mapped offset %h answered PSLVERR", what, addr));
    if (value !== value_expected) tb_error($sformatf("%s: %h read %h, expected %h", what, addr, value, value_expected));
  endtask

  // Registers whose value the test predicts exactly while nothing runs.
  // The counters of events 0 (CYCLE) move on their own and are left out.
  function automatic bit predictable(logic [11:0] addr);
    if (addr == reg_evc_lo(0) || addr == reg_evc_hi(0)) return 0;
    return reg_mapped(addr);
  endfunction

  task automatic check_all(string what);
    for (int addr = 0; addr < 'h800; addr += 4) begin
      if (predictable(12'(addr))) expect_read(12'(addr), expected[addr], what);
    end
  endtask

  task automatic run();
    logic [31:0] value;
    bit slverr;
    longint seen_at;
    longint done_at;
    int online;
    quiet_mesh(4);

    // an access during the sweep waits and completes in the first cycle after it
    gha_tb.u_dbg.read_checked(REG_ID, value, slverr, seen_at);
    expect_equal("ID read across the sweep", value, ID_VALUE);
    expect_equal("completion cycle of a read that waited for the sweep", gha_tb.u_dbg.now(), cfg.sweep_cycles);
    wait_ready();

    online = (1 << cfg.n_req) - 1;

    // reset values, and PSLVERR with read 0 where nothing is mapped
    for (int addr = 0; addr < 'h800; addr += 4) begin
      expected[addr] = reg_reset_value(12'(addr));
      if (addr == REG_DOM_ONLINE) expected[addr] = 32'(online);
      access_read(12'(addr), value, slverr, seen_at);
      if (!reg_mapped(12'(addr))) begin
        if (!slverr) tb_error($sformatf("read of unmapped offset %h answered no PSLVERR", addr));
        if (value !== 32'h0) tb_error($sformatf("unmapped offset %h read %h", addr, value));
      end else if (slverr) begin
        tb_error($sformatf("read of mapped offset %h answered PSLVERR", addr));
      end else if (predictable(12'(addr)) && value !== expected[addr]) begin
        tb_error($sformatf("reset value of %h: read %h, expected %h", addr, value, expected[addr]));
      end
    end
    gha_tb.u_apb.read(reg_evc_lo(0), value);
    if (value < cfg.sweep_cycles) tb_error($sformatf("CYCLE counter at %0d after the sweep", value));
    expect_read(reg_evc_hi(0), 32'h0, "CYCLE counter high bits");

    // read-write fields: all ones, a random value, zeros, then the reset value
    for (int addr = 0; addr < 'h800; addr += 4) begin
      logic [31:0] random_value;
      logic [31:0] reset_value;
      if (reg_rw_mask(12'(addr)) == 0) continue;
      reset_value = expected[addr];
      random_value = $urandom;
      // ARM of SF_INJECT reads back while no op writes a row
      write_reg(12'(addr), 32'hFFFF_FFFF);
      expect_read(12'(addr), expected[addr], "all ones");
      write_reg(12'(addr), random_value);
      expect_read(12'(addr), expected[addr], "random value");
      write_reg(12'(addr), 32'h0);
      expect_read(12'(addr), 32'h0, "zero");
      write_reg(12'(addr), reset_value);
      expect_read(12'(addr), reset_value, "reset value written back");
    end
    write_reg(REG_SF_INJECT, 32'h0);
    // a random EVC_SEL may have chosen CYCLE for a while
    write_reg(REG_EVC_CTRL, 32'h2);
    check_all("after the read-write sweep");

    // byte strobes: a byte whose strobe is low keeps its value
    for (int strobe = 0; strobe < 16; strobe++) begin
      logic [11:0] targets[$];
      targets = '{REG_WI_WAY_DISABLE, REG_WI_THROTTLE, REG_SF_INJECT, REG_INT_ENABLE, REG_QOS_AGE, reg_evc_sel(5)};
      foreach (targets[i]) begin
        logic [31:0] data;
        data = (targets[i] == REG_SF_INJECT) ? 32'h5A3C_69E8 : 32'h5A3C_69E9;
        write_reg(targets[i], 32'hA5C3_9616);
        write_reg(targets[i], data, 4'(strobe));
        expect_read(targets[i], expected[int'(targets[i])], $sformatf("strobe %b", 4'(strobe)));
      end
    end
    write_reg(REG_WI_WAY_DISABLE, 32'h0);
    write_reg(REG_WI_THROTTLE, WI_THROTTLE_RESET);
    write_reg(REG_SF_INJECT, 32'h0);
    write_reg(REG_INT_ENABLE, INT_ENABLE_RESET);
    write_reg(REG_QOS_AGE, QOS_AGE_RESET);
    write_reg(reg_evc_sel(5), 32'h5);

    // read-only registers ignore writes and answer no error
    for (int addr = 0; addr < 'h800; addr += 4) begin
      if (!reg_mapped(12'(addr)) || reg_rw_mask(12'(addr)) != 0) continue;
      if (addr == REG_ERR_STATUS || addr == REG_INT_STATUS || addr == REG_HWM_CTRL) continue;
      write_reg(12'(addr), 32'hFFFF_FFFF);
    end
    check_all("after writes to read-only registers");

    // write-only bits read 0
    write_reg(REG_HWM_CTRL, 32'hFFFF_FFFF);
    expect_read(REG_HWM_CTRL, 32'h0, "HWM_CTRL");
    write_reg(REG_EVC_CTRL, 32'h2);
    expect_read(REG_EVC_CTRL, 32'h0, "EVC_CTRL after CLEAR");
    write_reg(REG_ERR_STATUS, 32'h100);
    expect_read(REG_ERR_STATUS, 32'h0, "ERR_STATUS after COUNT_CLR");

    // unmapped offsets: PSLVERR on writes, and nothing changes
    for (int addr = 0; addr < 'h800; addr += 4) begin
      if (reg_mapped(12'(addr))) continue;
      access_write(12'(addr), 32'hFFFF_FFFF, 4'hF, slverr, done_at);
      if (!slverr) tb_error($sformatf("write of unmapped offset %h answered no PSLVERR", addr));
    end
    check_all("after writes to unmapped offsets");
    expect_equal("irq after the sweeps", gha_tb.irq, 0);

    // W1C: a SnpResp that no tracker expects sets PROTOCOL_ERROR and the log
    begin
      flit_t f;
      f = '0;
      f.cls = CLS_RSP;
      f.opcode = `GHA_RSP_SNP_RESP;
      f.src = 4'd1;
      f.htid = 7'd3;
      mesh.rogue[CLS_RSP].push_back(f);
    end
    wait_cycles(30);
    expect_read(REG_INT_RAW, 32'h8, "INT_RAW after an unexpected response");
    expect_read(REG_INT_STATUS, 32'h0, "INT_STATUS with PROTOCOL_ERROR not enabled");
    expect_read(REG_ERR_STATUS, 32'h1, "ERR_STATUS with one error");
    expect_read(REG_ERR_COUNT, 32'h1, "ERR_COUNT with one error");
    expect_read(REG_ERR_INFO, {24'h0, 4'h1, ERRC_UNEXPECTED_RSP}, "ERR_INFO of the unexpected response");
    expect_equal("irq with PROTOCOL_ERROR not enabled", gha_tb.irq, 0);

    write_reg(REG_ERR_STATUS, 32'h0);
    expect_read(REG_ERR_STATUS, 32'h1, "ERR_STATUS after writing 0");
    write_reg(REG_ERR_STATUS, 32'h3, 4'b1110);
    expect_read(REG_ERR_STATUS, 32'h1, "ERR_STATUS after a W1C without its strobe");
    write_reg(REG_ERR_STATUS, 32'h100, 4'b1101);
    expect_read(REG_ERR_COUNT, 32'h1, "ERR_COUNT after COUNT_CLR without its strobe");
    write_reg(REG_INT_STATUS, 32'h8, 4'b1110);
    expect_read(REG_INT_RAW, 32'h8, "INT_RAW after a W1C without its strobe");
    write_reg(REG_INT_STATUS, 32'h8);
    expect_read(REG_INT_RAW, 32'h0, "INT_RAW after W1C of a bit not enabled");
    write_reg(REG_ERR_STATUS, 32'h1);
    expect_read(REG_ERR_STATUS, 32'h0, "ERR_STATUS after W1C");
    expect_read(REG_ERR_INFO, 32'h0, "ERR_INFO after W1C of VALID");
    expect_read(REG_ERR_COUNT, 32'h1, "ERR_COUNT is kept by W1C of VALID");
    write_reg(REG_ERR_STATUS, 32'h100);
    expect_read(REG_ERR_COUNT, 32'h0, "ERR_COUNT after COUNT_CLR");

    read_line(0, 42'h5_0040);
    finish_test();
  endtask
endmodule
