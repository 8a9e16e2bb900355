// Debug register range: reset values, read and write, strobes, W1C, read-only and unmapped offsets
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  function automatic logic [31:0] reset_value(logic [11:0] addr);
    return addr == REG_DBG_INFO ? DBG_INFO_VALUE : 32'h0;
  endfunction

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    gha_tb.u_dbg.read(addr, value);
    if (value !== expected) tb_error($sformatf("%s: %h read %h, expected %h", what, addr, value, expected));
  endtask

  // every read-write register reads back what the model holds
  task automatic check_all_rw(string what);
    for (int addr = 'h800; addr < 'h1000; addr += 4) begin
      if (dbg_rw_mask(12'(addr)) != 0) expect_read(12'(addr), dbg_model.reg_value(12'(addr)), what);
    end
  endtask

  task automatic run();
    logic [31:0] value;
    logic [31:0] earlier;
    bit slverr;
    longint seen_at;
    quiet_mesh(4);
    wait_ready();

    // reset values, and PSLVERR only where nothing is mapped
    for (int addr = 'h800; addr < 'h1000; addr += 4) begin
      gha_tb.u_dbg.read_checked(12'(addr), value, slverr, seen_at);
      if (dbg_mapped(12'(addr))) begin
        if (slverr) tb_error($sformatf("read of mapped debug offset %h answered PSLVERR", addr));
        // the window shows entry 0, which no capture has written yet
        if (addr >= reg_dbg_rd_data(0) && addr <= reg_dbg_rd_data(3)) continue;
        if (value !== reset_value(12'(addr))) begin
          tb_error($sformatf("reset value of %h: read %h, expected %h", addr, value, reset_value(12'(addr))));
        end
      end else begin
        if (!slverr) tb_error($sformatf("read of unmapped debug offset %h answered no PSLVERR", addr));
        if (value !== 32'h0) tb_error($sformatf("unmapped debug offset %h read %h", addr, value));
      end
    end
    expect_equal("DBG_INFO trace depth", DBG_INFO_VALUE[11:0], 2048);
    expect_equal("DBG_INFO lanes", DBG_INFO_VALUE[15:12], `GHA_DBG_LANES);
    expect_equal("DBG_INFO latency", DBG_INFO_VALUE[23:16], DBG_STOP_LATENCY);
    expect_equal("DBG_INFO states", DBG_INFO_VALUE[27:24], `GHA_DBG_STATES);

    // read and write: ones, zeros and a random value, kept to the field bits
    for (int addr = 'h800; addr < 'h1000; addr += 4) begin
      logic [31:0] random_value;
      if (dbg_rw_mask(12'(addr)) == 0 || addr == REG_DBG_TRIG_CTRL) continue;
      random_value = $urandom;
      gha_tb.u_dbg.write(12'(addr), 32'hFFFF_FFFF);
      expect_read(12'(addr), dbg_rw_mask(12'(addr)), "all ones");
      gha_tb.u_dbg.write(12'(addr), random_value);
      expect_read(12'(addr), random_value & dbg_rw_mask(12'(addr)), "random value");
      gha_tb.u_dbg.write(12'(addr), 32'h0);
      expect_read(12'(addr), 32'h0, "zero");
    end
    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'hFFFF_FFFF);
    expect_read(REG_DBG_TRIG_CTRL, 32'h1, "arm");
    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    expect_read(REG_DBG_TRIG_CTRL, 32'h0, "disarm");

    // byte strobes: a byte whose strobe is low keeps its value
    for (int strobe = 0; strobe < 16; strobe++) begin
      logic [11:0] addr;
      addr = (strobe % 2) ? reg_dbg_cnt_cmp(1) : reg_dbg_branch(5, 2);
      gha_tb.u_dbg.write(addr, 32'hA5C3_9617);
      gha_tb.u_dbg.write_strobed(addr, 32'h5A3C_69E8, 4'(strobe), slverr);
      if (slverr) tb_error($sformatf("strobed write of %h answered PSLVERR", addr));
      expect_read(addr, dbg_model.reg_value(addr), $sformatf("strobe %b", 4'(strobe)));
    end
    gha_tb.u_dbg.write(reg_dbg_cnt_cmp(1), 32'h0);
    gha_tb.u_dbg.write(reg_dbg_branch(5, 2), 32'h0);

    // W1C and read-only fields of DBG_TRIG_STATUS: a branch that always
    // holds triggers and fails once and parks the engine in state 3,
    // where counter 0 counts every cycle
    gha_tb.u_dbg.clear_program();
    gha_tb.u_dbg.set_counter(0, 0, 0, 32'hFFFF_FFFF);
    gha_tb.u_dbg.write(reg_dbg_branch(0, 0), dbg_branch_value(8'h0, 8'h0, 3, 2'b00, 2'b00, 1, 1));
    gha_tb.u_dbg.write(reg_dbg_branch(3, 0), dbg_branch_value(8'h0, 8'h0, 3, 2'b00, 2'b01, 0, 0));
    gha_tb.u_dbg.arm();
    wait_cycles(30);
    expect_read(REG_DBG_TRIG_STATUS, 32'h303, "triggered, failed, state 3");
    gha_tb.u_dbg.write(REG_DBG_TRIG_STATUS, 32'h0000_0004);
    expect_read(REG_DBG_TRIG_STATUS, 32'h303, "write to STATE ignored");
    gha_tb.u_dbg.write_strobed(REG_DBG_TRIG_STATUS, 32'h300, 4'b1101, slverr);
    expect_read(REG_DBG_TRIG_STATUS, 32'h303, "W1C byte without strobe");
    gha_tb.u_dbg.write(REG_DBG_TRIG_STATUS, 32'h100);
    expect_read(REG_DBG_TRIG_STATUS, 32'h203, "TRIGGERED cleared alone");
    gha_tb.u_dbg.write(REG_DBG_TRIG_STATUS, 32'h200);
    expect_read(REG_DBG_TRIG_STATUS, 32'h003, "FAILED cleared");

    // counter values are read-only and count on
    gha_tb.u_dbg.read(reg_dbg_cnt_val(0), earlier);
    if (earlier < 20) tb_error($sformatf("counter 0 at %0d after 30 cycles of counting", earlier));
    gha_tb.u_dbg.write(reg_dbg_cnt_val(0), 32'h0);
    gha_tb.u_dbg.read(reg_dbg_cnt_val(0), value);
    if (value <= earlier) tb_error($sformatf("counter 0 went from %0d to %0d across a write to it", earlier, value));
    expect_read(reg_dbg_cnt_val(1), 32'h0, "counter 1 not counting");

    // disarming returns the engine to state 0 with counters at 0
    gha_tb.u_dbg.write(REG_DBG_TRIG_CTRL, 32'h0);
    wait_cycles(20);
    expect_read(REG_DBG_TRIG_STATUS, 32'h0, "disarmed");
    expect_read(reg_dbg_cnt_val(0), 32'h0, "disarmed counter 0");

    // other read-only registers ignore writes without an error
    gha_tb.u_dbg.write(REG_DBG_INFO, 32'h0);
    expect_read(REG_DBG_INFO, DBG_INFO_VALUE, "DBG_INFO after a write");
    gha_tb.u_dbg.write(REG_DBG_TRACE_STATUS, 32'hFFFF_FFFF);
    expect_read(REG_DBG_TRACE_STATUS, 32'h0, "trace status after a write");
    for (int w = 0; w < 4; w++) gha_tb.u_dbg.write(reg_dbg_rd_data(w), 32'hFFFF_FFFF);
    check_all_rw("after writes to the read window");

    // the command register is write-only; START runs a capture, STOP ends it
    gha_tb.u_dbg.start_trace(0, 0, 4'h0, 0);
    expect_read(REG_DBG_TRACE_CMD, 32'h0, "command register");
    gha_tb.u_dbg.read(REG_DBG_TRACE_STATUS, value);
    if (value[2:0] !== 3'b001) tb_error($sformatf("trace status %h after START, expected running", value));
    gha_tb.u_dbg.stop_trace();
    wait_cycles(DBG_STOP_LATENCY + 2);
    gha_tb.u_dbg.read(REG_DBG_TRACE_STATUS, value);
    if (value[2:0] !== 3'b100) tb_error($sformatf("trace status %h after STOP, expected done", value));
    expect_read(REG_DBG_TRACE_CMD, 32'h0, "command register after STOP");

    // unmapped offsets: PSLVERR, and nothing changes
    for (int addr = 'h800; addr < 'h1000; addr += 4) begin
      if (dbg_mapped(12'(addr))) continue;
      gha_tb.u_dbg.write_strobed(12'(addr), 32'hFFFF_FFFF, 4'hf, slverr);
      if (!slverr) tb_error($sformatf("write of unmapped debug offset %h answered no PSLVERR", addr));
    end
    check_all_rw("after writes to unmapped offsets");
    expect_read(REG_DBG_TRIG_STATUS, 32'h0, "engine after writes to unmapped offsets");
    expect_read(REG_DBG_INFO, DBG_INFO_VALUE, "DBG_INFO after writes to unmapped offsets");

    gha_tb.u_dbg.clear_program();
    read_line(0, 42'h3_0040);
    finish_test();
  endtask
endmodule
