// AXI error classes with their requester and line
`include "gha_defs.vh"

module gha_tb_test;
  import gha_tb_pkg::*;

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    gha_tb.u_apb.read(addr, value);
    if (value !== expected) tb_error($sformatf("%s: %h read %h, expected %h", what, addr, value, expected));
  endtask

  task automatic expect_capture(string what, logic [3:0] error_class, int requester, line_t line, logic [31:0] count);
    expect_reg(REG_ERR_INFO, {24'h0, 4'(requester), error_class}, {what, ": ERR_INFO"});
    expect_reg(REG_ERR_SET, 32'h0, {what, ": ERR_SET"});
    expect_reg(REG_ERR_ADDR_LO, line[31:0], {what, ": ERR_ADDR_LO"});
    expect_reg(REG_ERR_ADDR_HI, 32'(line[41:32]), {what, ": ERR_ADDR_HI"});
    expect_reg(REG_ERR_COUNT, count, {what, ": ERR_COUNT"});
  endtask

  task automatic clear_log();
    gha_tb.u_apb.write(REG_ERR_STATUS, 32'h103);
    gha_tb.u_apb.write(REG_INT_STATUS, INT_ALL_MASK);
  endtask

  task automatic run();
    line_t line;
    quiet_mesh(4);
    wait_ready();

    // AXI read error on both R beats of requester 2's ReadShared: two events,
    // the first captured with the requester and the line
    clear_log();
    line = 42'h155_0000_2040;
    mem_read_err[line] = `GHA_AXI_RESP_DECERR;
    unchecked[line] = 1'b1;
    read_line(2, line);
    expect_equal("AXI_READ: err", last_done(2, line).err, `GHA_ERR_DATA);
    expect_reg(REG_ERR_STATUS, 32'h3, "AXI_READ: VALID and OVERFLOW");
    expect_capture("AXI_READ", ERRC_AXI_READ, 2, line, 2);
    expect_equal("AXI_READ: irq at reset enables", gha_tb.irq, 1);
    clear_log();

    // AXI write error on requester 1's WriteUniqueFull
    line = 42'h0AA_0000_3080;
    mem_write_err[line] = `GHA_AXI_RESP_SLVERR;
    unchecked[line] = 1'b1;
    do_write_unique(1, line, 1);
    wait_line(1, line);
    wait_memory_quiet(50);
    expect_equal("AXI_WRITE: err", last_done(1, line).err, `GHA_ERR_DATA);
    expect_reg(REG_ERR_STATUS, 32'h1, "AXI_WRITE: VALID");
    expect_capture("AXI_WRITE", ERRC_AXI_WRITE, 1, line, 1);
    expect_equal("AXI_WRITE: irq at reset enables", gha_tb.irq, 1);
    clear_log();

    write_line(2, 42'h155_0000_2040);
    finish_test();
  endtask
endmodule
